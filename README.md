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
  store in two-beat cells of single-port SRAM, linked-list virtual output
  queues per egress, VC and class (and TC on VC1), cut-through with a spare pool so that a
  nullified TLP never takes the space of the next one.
- Producer-consumer ordering with posted stamps and sticky reached bits, RO
  and IDO, broadcasts ordered on every downstream port.
- Grant and accept matching with credits reserved at the grant and header
  credits counted, one read stream per VC per ingress, and an egress buffer
  per port that the crossbar fills at fabric rate.
- Time-aware scheduling per egress: double-buffered slot tables committed at
  a gPTP start time, protected slots for named VC1 ingress ports and TCs, a
  guard band from the egress backlog, weighted round robin for VC0.
- Link-down flush: queued and buffered non-posted requests of a downed port
  are completed with UR, and the port is reported up only once nothing is
  held for it.
- Link power management: idle timers, L1 refused near protected slots, the
  upstream port in L1 only after every downstream port, D3hot, clock gates on
  the receive units.
- Lane and descriptor parity checked at the crossbar input and output and at
  the egress, with EP patching and nullify, containment of the ingress port
  of a header error until the safety island releases it, parity error
  counters per hop and a one-shot parity error injection at each hop.
- The switch's own ERR_COR, ERR_NONFATAL and ERR_FATAL messages by the AER
  reporting rules, error messages from below forwarded by the bridges'
  SERR# enables, INTx collapsed to the upstream port, and PME_TO_Ack
  gathered from the downstream ports after PME_Turn_Off.
- APB4 access to every function's configuration space, AER subset with
  header log, vendor capabilities with the TC-to-VC map, the schedule and the
  power registers. The register header for software is `sw/cps_regs.h`.

The folder `doc/` holds the Caracas-PSW interface specification (with the
register and schedule sections), the microarchitecture notes with the unit
contracts, the design review, the ordering model notes and the test plan.

## Use

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds (waivers in `rtl/lint/waivers.vlt`) |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net, no read past an array's end, no unknown reaching two-state logic |
| `make test BUILD=small` | unit and top-level tests of the small build, seed 1 |
| `make test BUILD=large SEED=11` | the same for the large build, seed 11 |
| `make coverage` | every top-level and unit test of both builds under Verilator, with line, branch and cover point coverage |
| `make vlt-test BUILD=small TESTS="smoke random"` | chosen top-level tests under Verilator from random register values |
| `make formal` | SymbiYosys proofs of ordering, free-list ownership, matching and partner credits at small sizes |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv`, each row on its own copy of the tree |
| `make synth BUILD=small` | synthesis at the slow ASAP7 corner with the SRAM and register-file macros (outside CI) |
| `make synth-check BUILD=small` | port delays and an independent timing of the netlist with OpenSTA (outside CI) |
| `make pnr BUILD=small` | the stock OpenROAD flow from the synthesized netlist, settings in `syn/config.mk` (outside CI) |
| `make model` | Murphi models of the ordering protocol (outside CI, needs rumur) |

The test command of CI is `.ci/run`, which installs its Python packages and
runs `make lint`, `make elab`, `make formal`, both builds' `make test`,
`make coverage` and `make mutants`, and prints the time of each step. The file
lists are `rtl/cps_large.f` and `rtl/cps_small.f`. The team's tool commands and
their versions are kept in `tools/` (see the Tools notes there).

## Checks

| check | what it measures | make target |
| --- | --- | --- |
| lint | Verilator `-Wall` and slang on both builds, every waiver with a reason | `make lint` |
| elaboration | no latch, combinational loop, undriven or multiply driven net in synthesis | `make elab` |
| tests | unit and top-level tests against the reference model, with every checker's assertions | `make test` |
| Verilator runs | the same tests under Verilator, each testbench built once per build | `make coverage`, `make vlt-test` |
| coverage | line and branch coverage of the RTL over all tests of a build (target 90 %), and the test plan's cover points | `make coverage` |
| formal | posted ordering, free-list ownership, one-to-one matching and partner credits, proved at small sizes | `make formal` |
| mutants | the 30 planted faults of the mutant table, each against its test | `make mutants` |

The large build, at about 1.4 million cells, is meant to go through the
router unit by unit from the same `syn/config.mk` and SDC. That flow is not
set up yet, so only the small build has been taken through `make pnr`.

## Measured results

The large figures come from `make test BUILD=large SEED=11`, the small ones
from `make test BUILD=small` (seed 1).

| figure | target | large | small | measured by |
| --- | --- | --- | --- | --- |
| latency, first header beat in to first beat out | at most 14 cycles | 12 cycles | 12 cycles | `make test` (test `latency`) |
| throughput, lowest egress, destinations drawn per TLP | at least 90 % | 90.0 % | 87.7 % (missed) | `make test` (test `throughput`) |
| throughput, lowest egress, destinations in a permutation | for information | 98.9 % | 99.2 % | `make test` (test `throughput`) |
| header-only TLPs of one class taken by one egress | one a cycle | 1.000 a cycle | 1.000 a cycle | `make test` (test `header_flood`) |
| VC1 jitter in protected slots while VC0 saturates every port | at most 8 cycles over 20,000 TLPs | 1 cycle over 20,008 TLPs | 1 cycle over 10,004 TLPs | `make test` (test `schedule`) |
| idle ports reach L1 after the idle time, one port pair loaded | within 32 cycles | 7 cycles | 7 cycles | `make test` (test `power`) |
| data-register enable cycles of idle slices in L1 | none | 0 | 0 | `make test` (test `power`) |

The small build runs 10,000 VC1 TLPs in `schedule` to keep its run short.
The throughput figures vary by a few points from seed to seed and between
builds of the tree that shift the test's random draws. Before today's last
merges the large build measured 90.1 % to 91.0 % at seed 11 and the small
build 85.7 % to 89.3 % over seeds 1 to 6.

Synthesis at the slow corner (1875 ps) misses the clock in both builds. The
synthesis report times the netlist with ideal clocks and wires taken from
fan-out, and its layout estimate adds wires, a clock tree and port buffers
(see `tools/`). OpenSTA times the same netlist with ideal clocks. The small
figures are from today's RTL, after the scheduler's grant loop, the egress
credit charge and the receive credit returns were registered (the RTL before
them measured -1163 ps, -823 ps and -636 ps). The large ones are from the
RTL after the first timing changes but before the parity containment, the
messages and the matching fixes were added, and the large build has not been
synthesized since. Before the timing changes (registers on the candidates,
the grant pick, the guard, the VOQ, the cell free list and the power unit)
the three setup figures were -2166 ps, -1718 ps and -1408 ps (large) and
-1348 ps, -924 ps and -792 ps (small).

| figure | make target | large | small |
| --- | --- | --- | --- |
| worst setup slack, synthesis report | `make synth` | -1625 ps | -1002 ps |
| worst setup slack, synthesis layout estimate | `make synth` | -1182 ps | -665 ps |
| worst setup slack, OpenSTA on the same netlist | `make synth-check` | -976 ps | -512 ps |
| cells | `make synth` | 1,446,209 | 662,978 |
| registers | `make synth` | 281,129 | 141,834 |
| area | `make synth` | 303,272 um² | 121,455 um² |
| macros | `make synth` | 16 fakeram7_256x256, 24 fakeram7_256x32, 16 fakeram7_64x256, 8 fakeram7_64x28, 48 fakeregfile_32x46, 80 fakeregfile_64x64 | 4 fakeram7_256x256, 4 fakeram7_256x32, 4 fakeram7_64x256, 4 fakeram7_64x28, 36 fakeregfile_64x64 |

`make pnr BUILD=small` was last run on an older netlist, from before the
egress buffer and the scheduler were connected, whose layout estimate was
-235 ps. It reached GDS with every net routed and no router DRC or antenna
violation, at -280.5 ps of setup slack and -193.6 ps of hold slack at the
slow corner. Equivalence of the routed netlist and the netlist test have
not been run.

## Known issues

Failing tests are listed in `dv/tests/cases/known_issues.list` and do not
fail `make test`. The list below also holds what is not built or not run.

- Throughput (test `throughput`): with destinations drawn per TLP the
  lowest egress reaches 90.0 % in the large build at seed 11 and 87.7 % in
  the small build at seed 1 (87.9 % at seed 2), against 90 %, over the
  test's window of 20,000 cycles. Over 100,000 cycles, the window that the
  target is defined on, the small build reaches 91.5 % at seed 1. The
  figures move by a few points with the seed and with changes of the tree
  that shift the test's random draws. The link partners wait for ingress
  data credits, mostly VC0 completion data, about a tenth of the time. In
  the small build egress 0 is the lowest at seeds 1 and 2 over 20,000
  cycles but not over 100,000 cycles (91.7 % against 91.5 % at egress 1),
  and its partner offers the least load (89.0 % over 20,000 cycles), so
  the upstream port sees fewer completions. No cause in the switch was
  found.
- Timing: neither build meets 533 MHz at the slow corner (figures above)
  after two attempts. The worst paths run from the grant register through
  the end bound of the grant in flight, the guard's gate and the pick back
  into the grant register. The crossbar stream's accept rules are now
  registered, so its queue count and front, the egress buffer room and the
  slice reset no longer reach the ingress buffer's fetch in one cycle. The
  fetch is still reached from the grant register through the accept and
  the queue pop, at -839 ps in the small build (-1044 ps from the stream's
  queue count before). Taking the grant in flight out of the gate and
  registering the egress credit charge are not built; review findings
  R-T1, R-T2, R-T5 and R-T6 of the design review say what each needs. Hold at the fast
  corner was missed at the ports in the last small layout, where the
  minimum input delay is small against the clock tree's insertion delay.
  The large build has not been laid out, equivalence of a routed netlist
  has not been checked, and the netlist has not run a top-level test.
- One ingress spreading reads over three idle egresses (test `m8_spread`)
  reaches 99.9 % of its link's TLP rate in the small build but 67.7 % in
  the large one. The large build takes the reads at one a cycle, back to
  back, which is all that a TLP stream with one start a beat can carry. A
  read with a three-dword header takes 20 bytes of link time, and a Gen4 x8
  link carries 29.5 bytes a cycle, so 90 % of the large build's link would
  need about 1.3 reads a cycle.
- The flush of every port waits while a link partner that UR completions
  go to holds `tx_ready` low, because the UR records leave in order.
- Only the receive units (`cps_rx`) are behind clock gates. The buffer,
  ordering, crossbar and egress registers load only with valid data but stay
  on the free clock.
- Parity path: a hot reset that falls in the one or two cycles between an
  injection and its report reaching the registers loses that report, and an
  INJECT_PORT that names no port stays armed until it is rewritten. No test
  covers a header error on a TLP of the local source, containment kept
  through a hot reset, counter saturation or an injection rearmed over an
  armed one. The tests that corrupt RAM words (`par_ram`,
  `egress_ram_header`) switch off the ingress buffer checker's lane parity
  assertion for the port while the corrupted TLP is in the switch.
- Messages: the ports that a PME_Turn_Off waits for are sampled when it is
  queued at the upstream port, a few cycles after its pins, and the count
  of PME_TO_Ack owed stops at 3. The reference model leaves a message
  optional when an enable changes within 16 cycles of its error.
- Mutants: the table had 30 rows after the second draw, and `make mutants`
  killed 25 of them, all of which are in CI. Row D1_12 left the table when
  the VC1 queues per TC removed its line, and no row has been drawn in its
  place yet. The rows in the ordering, buffer queue and scheduler files
  (D1_03, D1_13, D1_18, D1_20, D1_24, D1_29) were run again after the
  change and are still killed. Three survivors are proved equivalent
  (`dv/mutants/prove.py`). Two are waived, one because it
  changes only an elaboration check and one because it is a reset value
  that no request can read (reasons in `dv/mutants/waivers.tsv`).
- Coverage (`make coverage`): no full run of either build has finished on
  our loaded machine yet, so the line and branch figures against the 90 %
  target are not measured. Six top-level tests of the small build under
  Verilator (`smoke`, `posted_pass`, `par_cut_through`, `window_rewrite`,
  `l1_slot`, `sched_swap`, all passing) reached 85.1 % of the RTL's line
  points and 82.5 % of its branch points, and hit the cover points
  `swap_straddle`, `posted_pass_starved`, `l1_before_slot` and `contain`.
  `window_rewrite_in_flight` was not hit by `window_rewrite`, nor
  `hdr_err_after_cut` by `par_cut_through`, so either the tests or the
  points' definitions miss the corner case; the other four points need the
  tests not yet run. The other top-level tests, the large build and the
  unit testbenches have not been run under Verilator with coverage (the
  unit testbenches pass Verilator's lint).
- Formal proofs (`make formal`) run at small sizes only: the free list at
  four indices, the ordering VC at two entries and two egresses without
  broadcasts or killed heads, the crossbar matching at two streams, and the
  egress credits without the give-back of nullified TLPs. The ingress
  store's own use of its free lists (the walker of killed TLPs) is checked
  only in simulation. The crossbar's progress bound is not proved, because
  the specification gives no bound yet.
- `make formal` proved `buf_free`, `ord_vc` and `xbar_match` within a few
  minutes each. The credit proof (`tx_credit`) is bounded to 8 cycles and
  took 28 minutes on our loaded machine, close to its 30-minute limit.
- The full `.ci/run` has not finished on our machine, which other jobs kept
  at a load of about 60 on its 8 cores. In the one run we started, `make
  lint` took 927 s, `make elab` 53 s and `make formal` 1124 s with all four
  proofs passed, and the tests and coverage were still running when we
  stopped. Its total time on an idle machine, and on 2 cores, is not
  measured.
- Under Verilator, `$assertoff` ignores its scope, so `par_ram` switches
  off every assertion of the design, not only the corrupted port's buffer
  checker, while a corrupted word is held.
- The reference model cannot tell a lost TLP from one that may have
  overflowed the receive buffer. The testbench's own check of
  CREDITS_ALLOCATED catches such a loss at the end of a test.
