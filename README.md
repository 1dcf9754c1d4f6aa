# Caracas-PSW

Caracas-PSW is a PCI Express 4.0 switch core for automotive zonal computers.
It has one x8 upstream port and seven downstream ports (x4 and three in the
small build), a 256-bit cut-through fabric (128 bits small), two virtual
channels, and even parity on every 32-bit lane that travels with each TLP from
ingress to egress. The core sits between the transaction-layer interfaces of
its ports and the data link layers.

```
 port p DLL --> cps_rx[p] --> cps_buf[p] --+                          +--> cps_tx[e] --> port e DLL
               decode, route,  head store   |  cps_ord[p]: order,      |   last-hop parity,
               parity, credits data store   +-> credits    cps_tas[e]: +-> EP patch, credits
                               VOQs         |              grant       |
                                            +------> cps_xbar ---------+
               cps_cfg: bridges, AER, vendor capability, APB <--> local port on the crossbar
               cps_rst: core, hot and port resets, link reset requests
```

## Features

- Eight virtual PCI-PCI bridges with address, ID and implicit routing, Type 1
  to Type 0 conversion, malformed and unsupported-request checks.
- Per-port ingress buffers per VC: head store in 1R1W register files, data
  store in two-beat cells of single-port SRAM, linked-list virtual output
  queues per egress, VC and class, cut-through with a spare pool so that a
  nullified TLP never takes the space of the next one.
- Producer-consumer ordering with posted stamps and sticky reached bits, RO
  and IDO, broadcasts ordered on every downstream port.
- Grant and accept matching with credits reserved at the grant, one read
  stream per VC per ingress, VC1 strict priority over weighted round robin.
- Lane and descriptor parity checked at the crossbar input and output and at
  the egress, with EP patching and nullify.
- APB4 access to every function's configuration space, AER subset with
  header log, vendor capability with the TC-to-VC map.

The folder `doc/` holds the Caracas-PSW interface specification, the
microarchitecture notes with the unit contracts, the design review, the
ordering model notes and the test plan.

## Use

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds (waivers in `rtl/lint/waivers.vlt`) |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make test BUILD=small` | unit and top-level tests of the small build, seed 1 |
| `make test BUILD=large SEED=11` | the same for the large build, seed 11 |
| `make model` | Murphi models of the ordering protocol (outside CI, needs rumur) |

The test command of CI is `.ci/run`, which installs its Python packages and
runs `make lint`, `make elab`, `make test BUILD=small` and
`make test BUILD=large SEED=11`. The file lists are `rtl/cps_large.f` and
`rtl/cps_small.f`. The team's tool commands are kept in `tools/` (see
the Tools notes there).

Layout and timing (`make synth`, `make pnr`) are not set up yet, so neither
build has been through synthesis or the router.

## Measured results

The large figures come from `make test BUILD=large SEED=11`, the small ones
from `make test BUILD=small` (seed 1).

| figure | target | large | small | measured by |
| --- | --- | --- | --- | --- |
| latency, first header beat in to first beat out | at most 14 cycles | 11 cycles | 11 cycles | `make test` (test `latency`) |
| throughput, lowest egress, destinations drawn per TLP | at least 90 % | 86.8 % (missed) | 78.7 % (missed) | `make test` (test `throughput`) |
| throughput, lowest egress, destinations in a permutation | for information | 95.8 % | 98.4 % | `make test` (test `throughput`) |
| schedule jitter | at most 8 cycles | not measured | not measured | |
| power | idle slices reach L1 in time | not measured | not measured | |

## Known issues

Failing tests are listed in `dv/tests/cases/known_issues.list` and do not
fail `make test`. The list below also holds what is not built or not run.

- Resets (test `resets` fails in both builds). TLPs queued to a downstream
  port whose link comes back before its queues have drained are sent instead
  of flushed. A flushed non-posted request can wait for completion space in
  the local source behind the same egress, which deadlocks the switch after
  some link-down sequences.
- Throughput (test `throughput` fails in both builds). With destinations
  drawn for each TLP the lowest egress reaches 86.8 % (large) and 78.7 %
  (small) of its link's TLP capacity, against the 90 % target. With
  destinations in a permutation every egress exceeds 95 %. The grant and
  accept matching loses cycles when several egresses want one ingress stream.
- Header credits are reported to the egress arbiter as one bit, so
  header-only TLPs of one class go to one egress at most every other cycle.
- The time-aware schedule (slot tables, commit, look-ahead, guard band) is
  built and passes its unit test, but is not connected in `cps_top`. VC1 has
  strict priority over VC0, the weights of the round robin are equal, and the
  schedule target is not measured. VC1 queues are not yet split by TC.
- Power management is built and passes its unit test, but no top-level test
  enables L1 yet, so the power target is not measured. Only the receive
  slices (`cps_rx`) are behind clock gates, and the buffer, ordering,
  crossbar and egress registers stay on the free clock. The power registers
  at 0x200 are not yet linked from the vendor capability.
- Parity errors are detected at every hop and acted on, but there is no
  injection control, no containment of the ingress port, and the egress
  unit's own detections are not reported as events. No test injects a parity
  error yet.
- The switch's own error messages, INTx collapse, PME_TO_Ack gathering and
  the action on PME_Turn_Off are not built. These messages are consumed.
- Synthesis, timing, layout and equivalence have not been run. `make elab`
  warns about reads past the end of arrays whose size is not a power of two.
- Coverage, formal proofs and mutants are not set up. The top-level
  testbench also builds under Verilator, but there is no make target for it
  yet, and with random register start values there the buffer's checker
  (`a_spare_bound`) fires at the first clock edge, before the reset has
  been sampled.
- The reference model cannot tell a lost TLP from one that may have
  overflowed the receive buffer. The testbench's own check of
  CREDITS_ALLOCATED catches such a loss at the end of a test.
