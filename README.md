# Caracas-PSW

Caracas-PSW is a PCI Express 4.0 switch core for automotive zonal computers.
It has one x8 upstream port and seven downstream ports (x4 and three in the
small build), a 256-bit cut-through fabric (128 bits small), two virtual
channels with time-slot schedules on VC1, and even parity on every 32-bit lane
that travels with each TLP from ingress to egress. The core sits between the
transaction-layer interfaces of its ports and the data link layers.

```
 port p DLL --> cps_rx[p] --> cps_buf[p] --+                              +--> cps_tx[e] --> port e DLL
               decode, route,  head store   |  cps_ord[p]: order, credits  |   egress buffer,
               parity, credits data store   +-> cps_tas[e]: slot table,    +-> last-hop parity,
                               VOQs         |   guard band, WRR, grant     |   EP patch, credits
                                            +------> cps_xbar -------------+
               cps_cfg: bridges, AER, vendor capability, APB <--> local port on the crossbar
               cps_pm: idle timers, L1 request, slot refusal, D3hot, receive clock gates
               cps_rst: core, hot and port resets, link reset requests, port up report
```

## Features

- Eight virtual PCI-PCI bridges with address, ID and implicit routing, Type 1
  to Type 0 conversion, malformed and unsupported-request checks.
- Per-port ingress buffers per VC: head store in 1R1W register files, data
  store in two-beat cells of single-port SRAM, free head entries and cells
  kept in bitmaps with a registered pick, linked-list virtual output queues
  per egress, VC and class, and on VC1 also per TC, cut-through with a spare
  pool so that a nullified TLP never takes the space of the next one.
- Producer-consumer ordering with posted stamps and sticky reached bits, RO
  and IDO, broadcasts sent to the downstream ports reported up and ordered
  on each, and posted order kept per TC on VC1.
- Grant and accept matching with credits reserved at the grant and header
  credits counted, one read stream per VC per ingress that takes one-beat
  TLPs at one a cycle, a stated bound on the wait of every eligible head,
  and an egress buffer per port that the crossbar fills at fabric rate.
- Time-aware scheduling per egress: double-buffered slot tables committed at
  a gPTP start time, protected slots for named VC1 ingress ports and TCs,
  an admit mask per ingress and TC for the ordering units, a guard band from
  the egress backlog, weighted round robin for VC0.
- Link-down flush: queued and buffered non-posted requests of a downed port
  are completed with UR, queued ones from a UR set in their own ingress
  buffer and records kept per requester port, so a partner that holds its
  completions back delays only its own, and the port is reported up only
  once nothing is held for it.
- Link power management: idle timers, L1 refused near protected slots, the
  upstream port in L1 only after every downstream port, D3hot, integrated
  clock gates on the receive units.
- Lane and descriptor parity checked at the crossbar input and output and at
  the egress, with EP patching and nullify, containment of the ingress port
  of a header error until the safety island releases it, parity error
  counters per hop kept through a hot reset, and a one-shot parity error
  injection at each hop that refuses a port it cannot name.
- The switch's own ERR_COR, ERR_NONFATAL and ERR_FATAL messages by the AER
  reporting rules, error messages from below forwarded by the bridges'
  SERR# enables, INTx collapsed to the upstream port, and PME_TO_Ack
  gathered from the ports that were up when PME_Turn_Off arrived.
- APB4 access to every function's configuration space, AER subset with
  header log, vendor capabilities with the TC-to-VC map, the schedule and the
  power registers. The register header for software is `sw/cps_regs.h`.

The folder `doc/` holds the Caracas-PSW interface specification (with the
register and schedule sections), the microarchitecture notes with the unit
contracts, the design review, the ordering model notes and the test plan.

## Release 1.0

This tree is release 1.0. Every feature of the requirements is built and
wired into `cps_top`, and `make test` passes every unit and top-level test
of each build (small at seed 1, large at seed 11) but `throughput`, which
misses its target. Known issues also lists two limits of the design: a
TLP received on VC0 whose TC maps to VC1 holds the TLPs behind it in its
queue while an egress's VC1 credits are in use, and a one-beat request held
behind a parity error report while its port returns can have its UR
completion sent to the port's new link. The second was found by reading the
design and is not tested. The release does not meet these
sign-off figures, each listed with its best figure under Known issues:

| figure | target | best figure | make target |
| --- | --- | --- | --- |
| clock at the slow corner | 533 MHz (1875 ps) | -183.6 ps worst setup slack, small build (OpenSTA); -1316 ps in the synthesis report of the large build's worst unit | `make synth-check`, `make synth` |
| unit layouts | no negative setup slack at either corner | every unit misses at the slow corner, by 20.2 to 699.8 ps in the small build and 114.5 to 1039.9 ps in the large one | `make pnr` |
| throughput, full random VC0 load, 600 ns credit loop | at least 90 % at the lowest egress | 81.8 % large, 70.5 % small | `make test` (test `throughput`) |
| line and branch coverage, large build | 90 % each | 91.6 % of lines, 88.8 % of branches | `make coverage` |

The known-issues list holds `throughput` in both builds, in the simulator
and under Verilator, the large build's branch coverage, the cover point
`egress_full` in both builds and `window_rewrite_in_flight` in the large
build (see Known issues).

## Use

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds (waivers in `rtl/lint/waivers.vlt`) |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net, no read past an array's end, no unknown reaching two-state logic |
| `make test BUILD=small` | unit and top-level tests of the small build, seed 1 |
| `make test BUILD=large SEED=11` | the same for the large build, seed 11 |
| `make formal` | SymbiYosys proofs at small sizes (see Checks) |
| `make coverage` | every top-level and unit test of both builds under Verilator, with line, branch and cover point coverage |
| `make vlt-test BUILD=small TESTS="smoke random"` | chosen top-level tests under Verilator from random register values |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, each row on its own copy of the tree |
| `make synth BUILD=small` | synthesis at the slow ASAP7 corner with the SRAM and register-file macros (outside CI) |
| `make synth-check BUILD=small` | port delays and an independent timing of the netlist with OpenSTA; `UNIT=name` takes one unit's netlist (outside CI) |
| `make synth-units BUILD=small` | cells, registers and macros of each unit in the whole build's netlist (outside CI) |
| `make pnr BUILD=small` | every unit through synthesis, the stock OpenROAD flow and the equivalence check; `UNIT=name` takes one unit (outside CI) |
| `make equivalence BUILD=small UNIT=name` | the routed netlist of a unit proved equal to its RTL (outside CI) |
| `make netlist-test BUILD=small` | the synthesized netlist runs `smoke`, and leaves reset with every control output known (outside CI) |
| `make model` | Murphi models of the ordering protocol (outside CI, needs rumur) |

The test command of CI is `.ci/run`. It installs its Python packages and
then runs four lanes at once:
`make coverage` of the large build, `make coverage` of the small build,
`make mutants`, and `make lint`, `make elab`, `make formal` and both builds'
`make test` one after another. Every step runs even when another has failed.
Each step writes its log to `build/ci/` and its time and exit status to
`build/ci-steps.txt`, and a failed step fails the run. On a clean clone of
this tree with an empty home folder, on an 8-core machine that also ran
other simulations, lint, elab, formal, mutants and both builds' `make test`
passed within 15 minutes, and after 68 minutes the two coverage lanes had
run every test under Verilator, each passing but the listed `throughput`,
and were still merging their coverage. Their line and branch figures in
Known issues are from the previous tree. The file lists are
`rtl/cps_large.f` and `rtl/cps_small.f`. The team's tool commands and their
versions are kept in `tools/` (see the Tools notes there).

## Checks

| check | what it measures | make target |
| --- | --- | --- |
| lint | Verilator `-Wall` and slang on both builds, every waiver with a reason | `make lint` |
| elaboration | no latch, combinational loop, undriven or multiply driven net in synthesis | `make elab` |
| tests | unit and top-level tests against the reference model, with every checker's assertions | `make test` |
| Verilator runs | every top-level and unit test under Verilator, each testbench built once per build | `make coverage` |
| coverage | line and branch coverage of the RTL over all tests of a build (target 90 %), and the test plan's cover points | `make coverage` |
| formal | free-list ownership (4 indices, unbounded), posted ordering of a VC0 ordering unit (2 entries, 2 egresses, unbounded), order within a TC of the VC1 ordering unit (4 entries, 2 egresses, 2 TCs, unbounded) and against broadcasts (2 entries, 2 broadcasts, unbounded), one stream per egress and one egress per stream (2 streams, unbounded), bounded wait at a crossbar stream (3 egresses, scaled ages, the specified formula, unbounded), partner credits never overrun (bounded, 6 cycles) | `make formal` |
| mutants | 30 one-line faults of the mutant table, each against its test, and equivalence proofs of the survivors that have one | `make mutants`, `dv/mutants/prove.py` |

Exclusions from coverage are listed with their reasons in
`dv/coverage/exclusions.tsv`. Each proved property is also a concurrent
assertion in its unit's bound checker.

## Measured results

The figures below come from this tree, the large ones from
`make test BUILD=large SEED=11` and the small ones from `make test BUILD=small`
(seed 1).

| figure | target | large | small | measured by |
| --- | --- | --- | --- | --- |
| latency, first header beat in to first beat out | at most 14 cycles | 12 cycles | 12 cycles | `make test` (test `latency`) |
| throughput, lowest egress, every TLP on TC0, destinations drawn per TLP, 600 ns credit loop, 100,000 cycles after the queues fill | at least 90 % | 81.8 % (egress 3), 83.6 % on average | 70.5 % (egress 3), 71.3 % on average | `make test` (test `throughput`) |
| the same at seeds 1, 2 and 3 | at least 90 % | 82.1 %, 81.4 %, 82.5 % | 70.5 %, 67.9 %, 70.2 % | `make build/BUILD/results/top.throughput.result BUILD=BUILD SEED=n` |
| throughput, lowest egress, every TLP on TC0, destinations in a permutation, 600 ns credit loop, 20,000 cycles | for information | 99.4 % | 80.7 % | `make test` (test `throughput`) |
| throughput, lowest egress, TC0 60 % and else any TC, destinations drawn per TLP, CREDITS_ALLOCATED seen at once at the ingress, 20,000 cycles | for information | 90.6 % | 90.1 % | `make test` (test `throughput`) |
| header-only TLPs of one class taken by one egress | one a cycle | 1.000 a cycle | 1.000 a cycle | `make test` (test `header_flood`) |
| one-dword reads from one ingress spread over three idle egresses | at least 90 % of what the ingress pins can carry | 99.9 % (67.7 % of the link) | 99.9 % | `make test` (test `m8_spread`) |
| longest wait of a declined head until its accept | at most 9,216 cycles large, 5,120 small | 268 cycles | 250 cycles | `make test` (test `bounded_wait`) |
| VC1 jitter in protected slots while VC0 saturates every port | at most 8 cycles over 20,000 TLPs | 1 cycle over 20,008 TLPs | 1 cycle over 10,004 TLPs | `make test` (test `schedule`) |
| idle ports reach L1 after the idle time, one port pair loaded | within 32 cycles | 7 cycles | 7 cycles | `make test` (test `power`) |
| data-register enable cycles of idle slices in L1 (receive clock gate, store writes, read streams, egress beats, ordering-unit loads) | none | 0 | 0 | `make test` (test `power`) |

The throughput test keeps two TLPs of every class waiting at every link
partner, which sends them by the ordering rules of a transmitter and paces
its link with 8 bytes of framing a TLP. The checked figure is for full
random load on VC0. Every TLP is on TC0, and every link has a 600 ns credit
loop, in which each ingress partner sees CREDITS_ALLOCATED 320 cycles after
it changes and each egress partner returns a TLP's credits 320 cycles after
its last beat. The window of 100,000 cycles starts once every partner has
waited for credit and at least 10,000 cycles have passed. The two rows for
information follow in the same run. The TC mix puts about a fifth of the
TLPs on VC1 under the testbench's TC-to-VC map, and the egress partners keep
their 320-cycle loop in it.

Both builds miss the target under the loop, and `throughput` fails in
both. The egresses lack traffic rather than link time. An ingress holds on
average about 160 of its 784 VC0 data credits in the large build and 30 of
332 in the small one, the rest are on their way back through the loop, and
the partners offer 83 to 84 % of their links in the large build and 71 to
72 % in the small one. No TLP waited for an egress partner's credit. The
lowest egress moves by up to 3 points between seeds at this window.

The small build runs 10,000 VC1 TLPs in `schedule` to keep its
run short. A one-dword read takes a whole 256-bit beat but only 20 bytes of
a Gen4 x8 link, whose 29.5 bytes a cycle one TLP a beat cannot fill, so
`m8_spread` measures against what the ingress pins can carry.

## Synthesis and layout

Synthesis runs at the slow ASAP7 corner (1875 ps) with the SRAM and
register-file macros, and misses the clock. The synthesis report times the
netlist with ideal clocks and wires taken from fan-out, and its layout
estimate adds wires, a clock tree and port buffers (see `tools/`). OpenSTA
times the same netlist with ideal clocks and no wires. The small build's
figures below are of the RTL of this tree, synthesized whole with two
threads in 4.5 minutes and 4.4 GB on a lightly loaded machine, with the
port constraints of Port constraints.

The whole large build held 7.2 GB after 18 minutes, still before mapping,
and we ended it there to keep within the 8 GB that we allow a run on the
shared machine. Its figures therefore come from its units, each synthesized
alone as in the layout flow (see Layout) in at most 1.2 GB.

| figure | make target | small |
| --- | --- | --- |
| worst setup slack, synthesis report | `make synth` | -603.5 ps |
| worst setup slack, synthesis layout estimate | `make synth` | -389 ps |
| worst setup slack, OpenSTA on the same netlist | `make synth-check` | -183.6 ps |
| worst hold slack, OpenSTA on the same netlist | `make synth-check` | 8.1 ps |
| cells | `make synth` | 748,020 |
| registers | `make synth` | 142,146 |
| area | `make synth` | 130,594 um² |
| macros | `make synth` | 4 fakeram7_256x256, 4 fakeram7_256x32, 4 fakeram7_64x256, 4 fakeram7_64x28, 36 fakeregfile_64x64 |

### Units of the small build

The table splits the whole small netlist by unit. Registers and macros keep
their instance names. The flattened gates have none, so each gate counts
with the unit of the nearest register or macro that it feeds, and a gate
that feeds only outputs counts with the top. The per-port units are summed
over the four ports.

| instance | cells | registers | macros | make target |
| --- | --- | --- | --- | --- |
| `u_rx` (4) | 25,911 | 5,823 | 0 | `make synth-units` |
| `u_buf` (4) | 363,932 | 76,145 | 28 | `make synth-units` |
| `u_ord` (4) | 112,794 | 10,437 | 0 | `make synth-units` |
| `u_tx` (4) | 39,913 | 9,658 | 24 | `make synth-units` |
| `u_tas` (4, `cps_tas_egress`) | 129,417 | 26,009 | 0 | `make synth-units` |
| `u_xbar` | 36,892 | 6,187 | 0 | `make synth-units` |
| `u_cfg` | 23,454 | 5,875 | 0 | `make synth-units` |
| `u_rst` | 776 | 29 | 0 | `make synth-units` |
| `u_pm` | 4,873 | 975 | 0 | `make synth-units` |
| `u_sched_common` | 5,392 | 792 | 0 | `make synth-units` |
| `u_local_tas` | 964 | 62 | 0 | `make synth-units` |
| top (return registers, clock gates, glue) | 5,482 | 320 | 0 | `make synth-units` |
| total | 749,800 | 142,312 | 52 | `make synth` |

### Units of the large build

Each unit below was synthesized alone from the RTL of this tree with
`make synth BUILD=large UNIT=<module>`, with the port constraints of Port
constraints. A per-port unit is built for port 0, and its total is that
figure times the eight ports. Port 0 is the upstream port, and the
downstream ports were not built alone. A unit alone keeps logic that the
top would remove across its ports, so the totals run above a whole build
(the last whole large build had 1,691,968 cells and 288,402 registers on
older RTL). The top's own logic is in no unit. OpenSTA ran only on the
`cps_buf` and `cps_ord` netlists (`make synth-check BUILD=large UNIT=<module>`),
at -908.8 ps and -441.9 ps of setup slack, with -15.5 ps and 15.2 ps of
hold slack.

| module (instance) | cells | registers | instances | total cells | total registers | WNS, synthesis report |
| --- | --- | --- | --- | --- | --- | --- |
| `cps_rx` (`u_rx`) | 12,370 | 2,028 | 8 | 98,960 | 16,224 | -197 ps |
| `cps_buf` (`u_buf`) | 116,936 | 22,322 | 8 | 935,488 | 178,576 | -1316 ps |
| `cps_ord` (`u_ord`) | 67,061 | 6,387 | 8 | 536,488 | 51,096 | -673 ps |
| `cps_tx` (`u_tx`) | 12,890 | 3,078 | 8 | 103,120 | 24,624 | -174 ps |
| `cps_tas_egress` (`u_tas`) | 26,759 | 2,759 | 8 | 214,072 | 22,072 | -743 ps |
| `cps_xbar` (`u_xbar`) | 113,705 | 15,397 | 1 | 113,705 | 15,397 | -873 ps |
| `cps_cfg` (`u_cfg`) | 45,458 | 9,776 | 1 | 45,458 | 9,776 | -498 ps |
| `cps_rst` (`u_rst`) | 246 | 57 | 1 | 246 | 57 | -98 ps |
| `cps_pm` (`u_pm`) | 9,143 | 1,854 | 1 | 9,143 | 1,854 | -280 ps |
| `cps_tas_common` (`u_sched_common`) | 17,688 | 1,977 | 1 | 17,688 | 1,977 | -813 ps |
| `cps_tas` (`u_local_tas`) | 4,273 | 93 | 1 | 4,273 | 93 | -69 ps |
| sum of the units | | | | 2,078,641 | 321,746 | |

The macros of the units add up to those of a whole large build: 16
fakeram7_256x256, 24 fakeram7_256x32, 16 fakeram7_64x256, 8 fakeram7_64x28,
48 fakeregfile_32x46 and 80 fakeregfile_64x64.

### Worst paths of the small build

The ten register groups below have the worst setup slack in the synthesis
report (`make synth BUILD=small`, one path for each group, gathered over
the port instances). OpenSTA puts the worst path of the same netlist at
-183.6 ps (`make synth-check BUILD=small`).
The synthesis report keeps the local scheduler (`u_local_tas`) apart from
the egress schedulers (`g_sched[]`).

| slack | from | to |
| --- | --- | --- |
| -603.5 ps | `g_sched[].u_tas.u_tas.gnt.gnt_beats` | `g_sched[].u_tas.u_tas.gnt.gnt_stored` |
| -580.9 ps | `g_port[].u_buf.g_vc[].u_vc.u_store.entry_status` | `g_port[].u_buf.g_vc[].u_vc.u_store.walk_cell` |
| -579.7 ps | `g_port[].u_buf.g_vc[].u_vc.u_store.entry_status` | `g_port[].u_buf.g_vc[].u_vc.u_store.walk_credits` |
| -574.9 ps | `g_port[].u_buf.g_vc[].u_vc.u_store.entry_status` | `g_port[].u_buf.g_vc[].u_vc.u_voq.list_second` |
| -555.8 ps | `g_port[].u_buf.g_vc[].u_vc.u_store.entry_status` | `g_port[].u_buf.g_vc[].u_vc.u_store.walk_left` |
| -553.5 ps | `g_port[].u_buf.g_vc[].u_vc.u_store.entry_status` | `g_port[].u_ord.u_vc1.wait_for` |
| -550.7 ps | `u_xbar.g_stream[].u_stream.track_age` | `g_port[].u_buf.g_vc[].u_vc.u_stream.slot_fetched` |
| -546.8 ps | `g_port[].u_buf.g_vc[].u_vc.u_store.entry_ended` | `g_port[].u_buf.g_vc[].u_vc.u_voq.list_second` |
| -539.0 ps | `g_sched[].u_tas.u_tas.gnt.gnt_src` | `g_port[].u_buf.g_vc[].u_vc.u_stream.slot_fetched` |
| -531.3 ps | `u_xbar.g_stream[].u_stream.track_age` | `g_port[].u_buf.g_vc[].u_vc.u_stream.tag_beat` |

### Clock gates

The clock gate wrapper `cps_clock_gate` is the platform's integrated clock
gate in synthesis and a latch with an AND gate in simulation and lint. The
small netlist holds one such cell for each of the four receive slices, and
the synthesis report checks its enable against the rising clock. The
enable meets that check with 522.1 ps to spare (`make synth`), and its
latest input is `rx_valid` at the pins. OpenSTA was not asked for this
check on this netlist. The buffer's credit
returns reach the gate through a register on the free clock
(`g_port[p].return_hdr_q` and `return_data_q` in `cps_top`), so no path from
the crossbar ends at the gate.

### Port constraints

Every port has a maximum and a minimum delay in `syn/cps_top.sdc`, counted
from the core clock's arrival at one of our own registers (the first by
name). The link layers, the safety island and the gPTP counter hang off the
chip's clock tree as the switch does, so their registers see the edge when
ours do, at the fast corner as at the slow one, and the core clock's
uncertainty of 50 ps covers the skew between the two leaves. With ideal
clocks, as in synthesis, the reference is the clock itself.

The ports were timed before against a virtual clock with a fixed source
latency of 200 ps, the latest leaf at the slow corner. At the fast corner
the leaves are reached after about 100 ps (98 ps for the reference leaf of
an earlier `cps_rx` layout against 183 ps at the slow corner, timed by
hand), so the neighbour's edge came about 100 ps late there and outputs
missed hold: `cps_ord` by 30.1 ps and `cps_cfg` by 8.9 ps on the older RTL
(`make pnr`). Timed by hand with the old SDC, the routed `cps_ord` of this
tree misses by 16.8 ps at its `cand.desc` outputs, where `make pnr` counting
from the reference leaf gave +16.9 ps.

A port's budget depends on what it faces. A unit's port faces the chip's
pins when every instance of the unit connects it to ports of `cps_top` alone
and, for an output, nothing else in the top reads that pin. It faces other
units when it connects to an interface or a signal of the core, to a
constant or to nothing (its default then holds), and when the top also reads
the pin that it drives (`tx_valid` and `tx_eop` of `cps_tx` feed the egress
scheduler and power management). For each run of `make synth`,
`make synth-check` and `make pnr`, `syn/port_sides.py` reads both lists from
`rtl/top/cps_top.sv`. It stops the run when a unit's port is not connected
in the top and has no default, or when the top connects a port that the unit
does not have, and the SDC stops synthesis, the flow and OpenSTA on a port
in neither list. Every port of the whole build faces the pins.
`syn/port_sides.py <module>` prints the side of each port.

The chip's neighbours keep 40 % of the period on their side of a pin. Two
units share one cycle, so the driver's output delay and the receiver's
input delay add up to the period. Each side then keeps 887.5 ps of logic,
1,775 ps together against the 1,825 ps that a cycle gives after the
uncertainty, and the 50 ps left over is for the wire between the units and
the top's glue. The minimum delays pair up in the same way. The receiver
takes its input to change no earlier than 50 ps after the edge, and the
driver's hold check, with the uncertainty, asks exactly that of its output.

| ports | maximum delay | minimum delay | reason |
| --- | --- | --- | --- |
| inputs from the pins | 750 ps | 50 ps | the neighbour's logic takes 40 % of the period, and its fastest register and a short wire take 50 ps |
| outputs to the pins | 750 ps | 50 ps | the same on the receiving side |
| inputs from other units | 937.5 ps | 50 ps | half of the period, and the driver's output does not change before 50 ps |
| outputs to other units | 937.5 ps | 0 ps | the other half, and hold then asks for 50 ps after the edge |

Every port also has a drive or a load that stands for a neighbour on the
die. Synthesis, the flow and OpenSTA read them from the same SDC, and their
reports show them on the port paths (see `tools/` for those of synthesis).
`make synth-check` writes the worst paths of each side in full to
`port_paths.rpt`, and `make pnr` writes them for each corner to
`6_port_paths.rpt`, with the budget, the input slew and the output load.

| ports | drive or load | reason |
| --- | --- | --- |
| inputs but `clk` | `BUFx2_ASAP7_75t_R` | a platform buffer of ordinary strength |
| outputs | 4 fF | about four gate inputs of 0.6 fF and 10 um of wire at 0.17 fF/um |

Hold repair of the flow covers what is left at each corner, with a margin of
20 ps (`HOLD_SLACK_MARGIN`), because it times global-route estimates and the
sign-off figures come from the extracted routes.

A path that crosses a unit from an input to an output in one cycle has no
room under these budgets. Between two other units it keeps -50 ps, and from
or to a pin 137.5 ps. At the top it runs from a register of one unit through
this one to a register of another in one cycle, and only the assembled path
can say whether it fits. We kept budgets rather than timing the assembled
paths, because that needs every unit laid out and the whole netlist timed at
once, which OpenSTA did not finish for the large units alone.
`make synth-check` lists the paths from inputs to outputs in
`through_paths.rpt`, and `make pnr` in `6_through_paths.rpt`. The table
gives those that miss in the small build's netlists of this tree
(`make synth BUILD=small UNIT=<module>` and
`make synth-check BUILD=small UNIT=<module>`, slow corner, ideal clocks and
no wires). `cps_ord` and `cps_tas` have none, and those of `cps_rx` meet.

| unit | outputs | inputs that reach them in the same cycle | worst setup slack |
| --- | --- | --- | --- |
| `cps_rst` | `slice_rst_next_n` | `sec_bus_reset`, `link_state`, `rst_n` | -94.7 ps |
| `cps_pm` | `rdata` | `acc`, `acc_valid`, `port_up` | -246.0 ps |
| `cps_pm` | `rx_clock_en` | `port_up`, `rx_wake` | -145.1 ps |
| `cps_tas_common` | `stream_busy` | `granted`, `granted_src`, `granted_vc`, `granted_beats` | -637.5 ps |
| `cps_tas_common` | `stream_late` | `granted`, `granted_src`, `granted_vc`, `granted_stored` | -291.2 ps |
| `cps_tx` | `tx_valid`, `tx_eop` | `link_up` | -117.2 ps |
| `cps_cfg` | `ur_req[].ready` | `ur_req[].valid`, `ur_req[].port`, `ur_flush[].valid`, `pcie_rst_n` | -240.8 ps |
| `cps_cfg` | `local_queued` | `ur_req[].valid`, `ur_req[].port`, `ur_flush[].valid` | -187.6 ps |
| `cps_tas_egress` | `adm.refuse` | `cand[].desc`, `cand[].stored`, `route.vc1_en`, `stream_busy`, `stream_late`, `cfg` | -608.4 ps |
| `cps_tas_egress` | `report` | `now_ns`, `table_cmd` | -464.8 ps |
| `cps_tas_egress` | `adm.admit` | `cfg`, `route.vc1_en` | -288.8 ps |
| `cps_xbar` | `gnt[].may_grant` | `gnt[].gnt_valid`, `gnt[].gnt_beats`, `beat_room`, `tlp_room` | -538.2 ps |
| `cps_xbar` | `acc[].*`, `egr[].acc_*`, `gnt[].gnt_acc` | `gnt[].gnt_*` | -514.8 ps |
| `cps_xbar` | `tx_event_ack` | `tx_event_valid` | -512.4 ps |
| `cps_xbar` | `strm[].ready` | `src_rst_n`, `egr[].ready` | -434.7 ps |
| `cps_buf` | `ing.ret_data`, `ing.ret_hdr` | `ing.wr_*`, `ing.end_*`, `strm[].ready` | -526.5 ps |
| `cps_buf` | `voq.deq_*` | `acc.*` | -533.0 ps |
| `cps_buf` | `voq.enq_*` | `ing.wr_*`, `ing.end_*` | -413.3 ps |

The credit returns of `cps_buf` (`ing.ret_data` and `ing.ret_hdr`) end in a
register of the top, so their real room is what the receive slice leaves
of the cycle, not 937.5 ps. Some inputs from units are registered at the
driver (the resets of `cps_rst`, for one) and could take a smaller budget.
The symmetric split charges them 937.5 ps all the same.

### Layout

Both builds are far past what the flow takes whole here (the whole small
build did not get through global placement in 13 minutes), so `make pnr`
takes every unit in turn through `make synth`, `make pnr` and
`make equivalence` with `UNIT` set, from the same file list, `syn/config.mk`
and SDC, in `build/<build>/units/<unit>`. A unit's ports take the budgets
of the side they face (see Port constraints), and a per-port unit is built
for port 0. `syn/pnr_check.py` reads the flow's reports and exits with 2 if
a report or a section of one is missing or cannot be read, and with 1 on
negative setup or hold slack at either corner, a router DRC violation or an
unrouted net. It also gives the worst setup slack of the paths from inputs
to outputs apart from that of all other paths.

The layouts below are of the RTL of this tree, with the port constraints
above, each from `make synth`, `make pnr` and `make equivalence` with
`UNIT` set, one or two at a time on two threads each. The layout check and
the figures are those of `make pnr` (`syn/pnr_check.py`) after the routes
are extracted, at the slow (WC) and fast (BC) corners, with the setup slack
of paths from inputs to outputs given apart from that of all other paths
("none" where a unit has no such path). The equivalence column is the
verdict of `make equivalence` on the routed netlist. Cells count the
standard cells without fillers and taps, hold buffers included. `cps_buf`
and `cps_xbar` were laid out whole. `cps_buf` and `cps_ord` of both builds
were laid out again on the RTL of this tree, and the RTL of the other units
has not changed since their layouts.

| build | unit | layout check | WC setup / hold WNS (ps) | BC setup / hold WNS (ps) | WC setup WNS, inputs to outputs / other paths (ps) | BC setup WNS, inputs to outputs / other paths (ps) | DRC | unrouted | cells (layout) | equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| small | `cps_buf` | setup -638.4 ps at WC, setup -346.7 ps at BC | -638.4 / 36.8 | -346.7 / 3.0 | -638.4 / -560.0 | -346.7 / 130.9 | 0 | 0 | 132,346 | equivalent |
| small | `cps_cfg` | setup -316.6 ps at WC, setup -186.2 ps at BC | -316.6 / 48.1 | -186.2 / 13.5 | -316.6 / 12.1 | -186.2 / 442.3 | 0 | 0 | 44,899 | equivalent |
| small | `cps_ord` | setup -330.4 ps at WC | -330.4 / 29.1 | 272.3 / 12.1 | none / -330.4 | none / 272.3 | 0 | 0 | 54,684 | equivalent |
| small | `cps_pm` | setup -300.2 ps at WC, setup -175.4 ps at BC | -300.2 / 45.3 | -175.4 / 16.7 | -300.2 / 18.8 | -175.4 / 460.3 | 0 | 0 | 7,467 | equivalent |
| small | `cps_rst` | setup -143.2 ps at WC, setup -94.0 ps at BC | -143.2 / 46.9 | -94.0 / 19.0 | -143.2 / 569.5 | -94.0 / 737.7 | 0 | 0 | 218 | equivalent |
| small | `cps_rx` | setup -83.6 ps at WC | -83.6 / 42.2 | 41.0 / 15.7 | -55.2 / -83.6 | 41.0 / 421.8 | 0 | 0 | 11,819 | equivalent |
| small | `cps_tas` | setup -20.2 ps at WC | -20.2 / 50.9 | 440.9 / 19.8 | none / -20.2 | none / 440.9 | 0 | 0 | 3,364 | equivalent |
| small | `cps_tas_common` | setup -699.8 ps at WC, setup -369.9 ps at BC | -699.8 / 47.8 | -369.9 / 18.8 | -699.8 / 105.3 | -369.9 / 504.5 | 0 | 0 | 8,253 | equivalent |
| small | `cps_tas_egress` | setup -625.7 ps at WC, setup -338.9 ps at BC | -625.7 / 33.2 | -338.9 / 2.4 | -625.7 / -542.1 | -338.9 / 190.3 | 0 | 0 | 50,537 | equivalent |
| small | `cps_tx` | setup -167.6 ps at WC, setup -108.2 ps at BC | -167.6 / 42.0 | -108.2 / 18.1 | -167.6 / 9.4 | -108.2 / 465.7 | 0 | 0 | 16,838 | equivalent |
| small | `cps_xbar` | setup -612.8 ps at WC, setup -329.7 ps at BC | -612.8 / 30.9 | -329.7 / 2.8 | -612.8 / -426.7 | -329.7 / 241.1 | 0 | 0 | 60,276 | equivalent |
| large | `cps_buf` | setup -730.1 ps at WC, setup -388.8 ps at BC | -730.1 / 30.7 | -388.8 / 2.4 | -730.1 / -694.2 | -388.8 / 102.5 | 0 | 0 | 164,083 | equivalent |
| large | `cps_cfg` | setup -505.9 ps at WC, setup -272.6 ps at BC | -505.9 / 41.7 | -272.6 / 6.4 | -505.9 / -336.0 | -272.6 / 208.7 | 0 | 0 | 77,309 | equivalent |
| large | `cps_ord` | setup -489.4 ps at WC | -489.4 / 37.9 | 175.7 / 11.5 | none / -489.4 | none / 175.7 | 0 | 0 | 94,070 | equivalent |
| large | `cps_pm` | setup -317.0 ps at WC, setup -185.5 ps at BC | -317.0 / 43.7 | -185.5 / 17.7 | -317.0 / 24.4 | -185.5 / 470.7 | 0 | 0 | 13,721 | equivalent |
| large | `cps_rst` | setup -145.7 ps at WC, setup -95.0 ps at BC | -145.7 / 11.9 | -95.0 / 5.7 | -145.7 / 606.1 | -95.0 / 754.6 | 0 | 0 | 416 | equivalent |
| large | `cps_rx` | setup -114.5 ps at WC | -114.5 / 38.1 | 39.6 / 13.9 | -49.3 / -114.5 | 39.6 / 405.9 | 0 | 0 | 19,311 | equivalent |
| large | `cps_tas` | setup -319.6 ps at WC | -319.6 / 98.1 | 268.0 / 20.3 | none / -319.6 | none / 268.0 | 0 | 0 | 10,326 | equivalent |
| large | `cps_tas_common` | setup -811.8 ps at WC, setup -425.8 ps at BC | -811.8 / 48.0 | -425.8 / 18.5 | -811.8 / 50.3 | -425.8 / 481.3 | 0 | 0 | 20,833 | equivalent |
| large | `cps_tas_egress` | setup -648.1 ps at WC, setup -350.3 ps at BC | -648.1 / 23.3 | -350.3 / 0.4 | -648.1 / -593.8 | -350.3 / 175.8 | 0 | 0 | 33,845 | equivalent |
| large | `cps_tx` | setup -167.8 ps at WC, setup -110.0 ps at BC | -167.8 / 46.1 | -110.0 / 17.0 | -167.8 / 2.0 | -110.0 / 453.2 | 0 | 0 | 21,042 | equivalent |
| large | `cps_xbar` | setup -1039.9 ps at WC, setup -618.1 ps at BC | -1039.9 / 17.9 | -618.1 / 1.2 | -1039.9 / -909.3 | -618.1 / -87.5 | 0 | 0 | 181,471 | equivalent |

Every unit in the table meets hold at both corners, has no router DRC
violation or unrouted net, and is proved equal to its RTL. Every unit
misses setup at the slow corner, and most at the fast corner too.

- Paths from an input to an output set the worst slack of most units. They
  have no room under the port budgets (see Port constraints), and only the
  assembled paths, which were not timed, can tell whether they fit.
- Among the other paths, most misses start at inputs from other units,
  which now arrive 937.5 ps into the cycle. They are the worst paths of the
  whole build cut at a unit boundary: the accept's TC into the stream's
  fetch in `cps_buf` (-560.0 ps small), the scheduler configuration into the
  guard band in `cps_tas_egress` (-542.1 ps), the grants into the stream's wait
  state in `cps_xbar` (-426.7 ps), the VOQ's TC descriptors into the VC1
  ordering unit's offer in `cps_ord` (-330.4 ps small, -489.4 ps large),
  the bridge windows into route stage 1 in `cps_rx` (-83.6 ps small,
  -114.5 ps large), and the egress credit report into the grant in `cps_tas`
  (-20.2 ps small, -319.6 ps large) and in the large `cps_tas_egress`
  (-593.8 ps) and in `cps_cfg` the UR requests into
  the per-port records (-336.0 ps large).

The large `cps_tas_egress` and `cps_xbar` first
stopped at pin placement, since their 33,167 and 40,738 pins need more edge
than their cells give, and now take utilizations of 0.6 and 1.5
(`syn/config.mk`), as the large `cps_cfg` and `cps_tas` take lower
utilizations for the same reason. The large `cps_xbar` and `cps_buf` took
12 and 5 minutes of layout on two threads. The worst other path of the
large `cps_xbar` runs from an egress's queue head to a stream's ready
output, and that of the large `cps_buf` from the ingress store's entry
state to the VOQ dequeue outputs (-694.2 ps), both to outputs that face
other units.

`make netlist-test BUILD=small` on the `make synth BUILD=small` netlist of
this tree (748,020 cells) passed `smoke` and `reset`, in which every control
output is known in each of the 64 cycles after a reset from unknown register
and memory contents. The netlist runs the testbench without its cover
points, which sample inner RTL signals that a flat netlist does not have.
The whole small netlist ran out of memory in the equivalence checker after
40 minutes on older RTL and was not tried again.

## Known issues

Failing runs, missed coverage targets and cover points that are never hit
are listed by build in `dv/tests/cases/known_issues.list` (see the test
plan), and do not fail their make targets, while a listed entry that passes
does. The list below also holds what is not built or not run.

- Timing: the small build misses 533 MHz at the slow corner by 603.5 ps
  in the synthesis report, 389 ps in its layout estimate and 183.6 ps in
  OpenSTA (figures and paths in Synthesis and layout). The worst paths run
  from an egress scheduler's grant into its own stored bit, from the
  ingress store's entry status into the walker and the VOQ lists, and from
  the crossbar stream's state and the grants into the ingress buffer's fetch.
  Cutting the stream's wait state from the fetch needs a third queue slot
  in the stream, the buffer and the scheduler's copy of the queue. The
  large build was synthesized by unit only. Its worst unit is `cps_buf`
  (-1316 ps in the synthesis report), then `cps_xbar`, `cps_tas_common`,
  `cps_tas_egress` and `cps_ord`. The whole large build held 7.2 GB in
  synthesis before mapping and was ended there, to stay within 8 GB.
  OpenSTA was run on the large `cps_buf` and `cps_ord` only. Before the
  layout, the large and small `cps_buf` netlists miss hold by 15.5 and
  22.7 ps in OpenSTA, from an ingress write input into a head-store
  register file. `make synth-check` does not fail on hold, and the routed
  layouts meet it.
- Clock gates: only the receive units (`cps_rx`) are behind clock gates.
  The data registers of the buffer, crossbar and egress load only with
  valid beats, and the ordering unit's credit copies and candidates only
  while its store VC holds or receives a TLP, but all stay on the free
  clock. Counters, the buffer's free-cell maps, freed-cell index and fetch
  tags, the crossbar streams' wait age and the egress credit reports still
  load in every cycle.
- Layout: only units are laid out (see Synthesis and layout). Every laid-out
  unit meets hold at both corners, has no router DRC violation or unrouted
  net, and is proved equal to its RTL, and every one misses setup at the
  slow corner. Paths that cross a unit from an input to an output have no
  room under the port budgets, and the assembled paths that would decide
  them were not timed.
  The whole small netlist ran out of memory in the equivalence checker.
- Area: the cell bookkeeping is rebuilt as free bitmaps with one write port
  for the links and no reset value per slot, which took the small build from
  655,740 to 620,768 cells on its own. The VC1 queues and ordering per TC
  then added state (about 3,700 list flops per port on VC1 in the large
  build), and the small build now has 749,800 cells. The first estimate that
  two thirds of the gates sat in the cell bookkeeping was a count printed
  early in synthesis, not a measurement of the netlist.
- Link-down flush: requests that were already in the down port's egress
  buffer are handed over in that buffer's order, so once the four UR records
  of a stalled requester port are full, the requests behind it in the same
  buffer wait too (up to 16 TLPs), and the down port is reported up only
  after they have gone. A request routed to a port that is not reported up
  is completed as an unsupported request through the register port and
  shares the completion space of configuration requests. No test checks
  the isolation of either case yet (see the test plan's planned cases). The
  UR set hands its requests over one at a time, about six cycles each. Its
  logic went through synthesis and layout only inside the small build's
  `cps_buf` and `cps_cfg` units (see Layout).
- Virtual channels: a TLP received on VC0 whose TC maps to VC1 waits at the
  head of its VC0 queue for the VC1 credits of an egress with VC1 enabled,
  and the TLPs of its ingress port and class queued behind it for that
  egress wait with it. VC1-store traffic, which the scheduler serves first,
  can hold those credits for long. Queues and posted counters split by link
  VC would end the wait, at twice the VC0 queues and ordering counters. The
  interface specification states the wait and asks for VC1 to be enabled on
  every port that carries TCs mapped to VC1.
- Review: the cases R-D1 to R-D3 of the design review (broadcasts with no
  target beside killed heads and resets) have no test of their own yet.
  The checker's bound on the pop hold runs in every test.
- Link return: a one-beat request from a port whose link bounces can sit
  in the crossbar's output register behind a parity error report for the
  whole time the port is not reported up, and then reach an egress buffer
  unmarked, so a later flush of that egress would send its UR completion to
  the port's new link. This was found by reading the design and is not
  tested.
- Received TLPs: the interface specification does not say which dwords the
  Header Log of a TLP with prefixes holds, and no test checks it. A poisoned configuration read of a switch
  function is performed, since it carries no data.
- Shared modules: the round-robin picks of `cps_tas`, `cps_xbar` and
  `cps_cfg` come from `cps_rr_arbiter`, and the flop queues of
  `cps_tx_buffer`, `cps_cfg_sink` and `cps_cfg_source` from `cps_fifo`.
  Each converted module was proved cycle for cycle equal to its hand-written
  version with Yosys at both builds' sizes, by equivalence induction with
  the state matched by name and each old pointer mapped onto the arbiter's
  mask (`cps_xbar_event` by a property-directed proof of a miter), except
  `cps_xbar_stream`. There the induction fails on a state that cannot be
  reached (a tracked egress that is not one-hot), and the property-directed
  proof had not closed after about four minutes of solver time, so the
  stream rests on `unit.xbar` and the top-level tests. The per-port UR records and
  the two UR hand-over picks of `cps_cfg_sink`, added with the flush
  isolation, use the same modules and have no such proof. The local source's
  choice between its two heads when they share a slot is a toggle, not a
  pick, and stays as it is.
- Reference model: the link partners tell the model of every change of
  `link_rst_req` and `link_state` and of every TLP that a link going down
  cuts, and the model checks the reset, link-down and hot reset rules from
  the cycle in which a slice goes down (see the test plan). Where the
  specification leaves the outcome free (the Resets section of the
  interface specification), the model accepts each allowed outcome. A nullified end that waits for its TLP's receipt is
  dropped by a core reset. The model cannot tell a lost TLP from one that
  may have overflowed the receive buffer; the testbench's own check of
  CREDITS_ALLOCATED catches such a loss at the end of a test.
- Throughput: under full random VC0 load with a 600 ns credit loop the
  lowest egress reaches 81.8 % in the large build and 70.5 % in the small
  one against the 90 % target (`make test`, test `throughput`, listed in
  both builds). The ingress partners hold most of the advertised VC0 data
  credits in the loop (376 PD and CplD credits cover 382 ns of a Gen4 x8
  link, 150 cover 305 ns of x4), so they can offer only 83 to 84 % and 71
  to 72 % of their links. Meeting the target under the loop needs more
  advertised data credits than the data stores give under worst-case
  packing. The lowest egress moves by up to 3 points between seeds over the
  100,000-cycle window, and a spread under one point needs a window several
  times longer, which we left out to keep the run short.
- `bounded_wait` checks the specified bound at the top. That it fails on a
  design without the bound was shown only in the crossbar unit test
  (an egress whose grants always meet another's), not at the top.
- `par_count` counts 256 injections in CI. The count to saturation at
  0xFFFF was run once by hand in the small build (`+PAR_COUNT=65540`).
- Under Verilator, `$assertoff` ignores its scope, so `par_ram` switches off
  every assertion of the design, not only the corrupted port's buffer
  checker, while a corrupted word is held.
- Formal proofs run at small sizes only (see Checks). `make formal` took 2
  minutes 42 seconds with four jobs under a load of about 40. The VC1 ordering unit
  is proved at 4 entries without broadcasts and at 2 entries with them. At
  8 entries without broadcasts PDR had not finished after 15 minutes, and
  at 4 entries with broadcasts after 10. Its proof pops a broadcast unsent
  only when the broadcast has no target, as the buffer does. The credit proof is bounded to 6 cycles.
- Verilator: `make coverage` ran every top-level and unit test of both
  builds under Verilator (small at seed 1, large at seed 11), and every run
  of this tree passes but `throughput`. Lines and branches reach 91.9 %
  and 90.9 % in the small build, and 91.6 % and 88.8 % in the large one, whose
  branch coverage misses the 90 % target. The cover point `egress_full` is
  hit in neither build, so no test fills an egress buffer to its limit, and
  `window_rewrite_in_flight` is hit in the small build only.
- Mutants: the table has 30 rows after the third draw (rows whose lines the
  rewrites removed left it, and four were drawn in their place). `make
  mutants` on this tree kills 26, and every killed row is in CI. Four
  survive. D1_08 and D1_30 are waived (reasons in `dv/mutants/waivers.tsv`),
  and D1_27 and D2_03 are proved equivalent (`dv/mutants/prove.py`). D1_09,
  proved equivalent before, is now killed by `unit.rx`. D1_27 is decided by
  a PDR proof on the mutant that no slot's release flag is read before it
  is written. D3_01 changes only when a TLP is granted, never whether the
  schedule holds, and the top-level test `sched_guard_stored`, written for
  it, kills it. D1_05 and D1_19 were drawn in the crossbar stream's own
  pick functions, which the shared arbiter `cps_rr_arbiter` has replaced, so
  they now change the matching constants of the arbiter, and `unit.xbar`
  kills both.