Test plan
=========

The block is checked at two levels. The top-level testbench drives every port
with a behavioural data link layer and link partner, and compares every TLP
that leaves with the transaction-level reference model. The units with the
most state (receive, buffer, ordering, crossbar, schedule tables) also have a
testbench of their own. ``make test BUILD=small|large SEED=n`` runs all of
them, with the top-level design started from a random register state drawn
from ``SEED``.

Invariants
----------

Every top-level test checks these, whatever its stimulus:

- no TLP is lost or duplicated (the model's outstanding list is empty after
  the drain);
- no ordering rule is broken within a TC (the model's ordering table, per
  ingress, egress and VC);
- link-partner credits are never overrun (each link partner checks its own
  limits);
- no parity error leaves as good data (the model accepts a nullified or
  poisoned TLP only where the specification allows one);
- CREDITS_ALLOCATED after the drain equals the advertised credits plus those
  of every TLP received without nullify;
- pin protocol: framing, dword enables and reset values (bound checker of the
  testbench), and every unit's own concurrent assertions.

Top-level tests
---------------

================ ==========================================================
test             stimulus
================ ==========================================================
smoke            one TLP of each type each way
routing          every TLP type and routing mode: address (memory, I/O,
                 64-bit prefetchable), ID, implicit (to the root, broadcast,
                 local, gathered), Type 1 to Type 0, unsupported requests
random           all ports, random mix, random back-pressure, nullify and
                 length errors, random partner credits and credit loops
posted_pass      posted writes pass reads starved of credit, more of them
                 than half the stamp counter's range, then the credit returns
window_rewrite   windows and bus ranges rewritten from the link and from APB
                 with TLPs to the range in flight
nullify          nullify before and after cut-through, and a replay on the
                 credits of a nullified TLP whose space is still held
length_error     early and late eop, before and after cut-through
header_flood     header-only TLPs one per cycle into a full buffer
credit_race      two ingresses racing for the last credit of an egress, one
                 NPH credit with reads granted back to back
broadcast        a broadcast between posted writes to each downstream port
resets           core reset, upstream and downstream link-down and Secondary
                 Bus Reset, each alone in mid-traffic, with an RX beat and an
                 APB access in the first cycle after each
latency          single TLPs with idle queues; fails above 14 cycles
throughput       every port offers 512-byte writes, reads and completions to
                 destinations drawn per TLP; fails below 90 % of the link's
                 TLP capacity at any egress; destinations forming a
                 permutation are measured too, for information
power            ports 0 and 1 send each other the random mix while every
                 other port exchanges one write and then stays idle; fails
                 when an idle port is not in L1 within IDLE_TIME plus 32
                 cycles of its last traffic, or when an idle slice in L1
                 enables a data register
l1_slot          a protected slot on egress 2 naming ingress 3, staged and
                 committed over APB; ports 2 and 3 must drop ``l1_req`` in
                 the fourth cycle after the L1 window reaches each slot and
                 keep it low until the slot ends, port 1 is never refused,
                 and an idle time that runs out inside the window waits
                 for the slot's end (review DR9)
l1_upstream      port 0 requests L1 only while every downstream port is in
                 L1 or down: downstream peer traffic, a downstream link
                 down and back, and a downstream port with L1 disabled
d3hot            random traffic while function 2 enters D3hot and returns
                 to D0; in D3hot only configuration requests, broadcasts
                 and the switch's own completions leave at port 2,
                 ``l1_req`` rises three cycles after its last traffic
                 without L1_ENABLE, and a read or a write for the port
                 leaves its link in L1
pm_resets        a downstream link down, a core reset and a hot reset while
                 every port is in L1, with an RX beat or an APB read of
                 L1_ENABLE in the first cycle after each; L1 stays disabled
                 after the core and the hot reset
================ ==========================================================

Schedule tests
--------------

These tests program slot tables through APB and check every TLP that leaves
an egress with the reference model, which follows the schedule registers and
keeps each egress's tables with their starts. The testbench drives
``ptp_time_ns`` so that its value at rising edge ``k`` is a base plus
``floor(1.875 k)``, and the model takes the same relation. In ``sched_commit``
the base lies 20 us before the low 32 bits wrap.

================== ==========================================================
test               stimulus
================== ==========================================================
schedule           every egress has two 100 ns protected slots in a 500 ns
                   cycle, each naming one ingress and one VC1 TC, and every
                   port offers full VC0 load to random destinations; a VC1
                   TLP is queued 250 ns before every slot; fails above 8
                   cycles of jitter or below 20,000 VC1 TLPs checked in their
                   slots (10,000 in the small build)
sched_swap         eight swaps on one egress under 512-byte VC0 writes, cut
                   alternately 20 to 80 ns into a slot carrying a 512-byte
                   VC1 write and inside a gap carrying VC0
sched_commit       a start across the 32-bit wrap replaced by a later commit,
                   shadow writes refused while pending, a short lead while
                   pending and with a table in force (status, interrupt, old
                   table kept), an entry count of 0, a slot below MIN_SLOT,
                   and a cancel while pending and with nothing pending
sched_cross        the slot's ingress floods another egress with 512-byte VC0
                   writes (review DR5)
sched_slow_ingress 512-byte VC0 writes from an ingress idle in half its
                   cycles, near 60 ns protected slots, with GUARD_WINDOW set to
                   256 ns to cover that pace (review DR8)
sched_lead         commits 2 to 20 ns after the write, one ns short of
                   MIN_LEAD and exactly MIN_LEAD, and a full table whose start
                   comes before its check ends (review DR10)
sched_backlog      two stored 512-byte VC0 writes made eligible by a credit
                   release 19 to 34 cycles before a protected slot, with the
                   egress otherwise idle
wrr                three ingresses saturate one egress with weights 1, 2 and 4,
                   then 0, 3 and 6 with ENABLE set; each byte share must lie
                   within 3 points of its weight's share
sched_regs         an APB write and a configuration write from the link
                   meeting on TABLE_DATA, on TABLE_INDEX against TABLE_DATA
                   and on LINK_RATE, with the APB access swept over 32 cycles;
                   every outcome must be that of one order of the two; and a
                   selection of N, which reads as zero and ignores writes
================== ==========================================================

For every TLP that leaves an egress with ENABLE set, the model checks the
following.

- From the cycle of its first beat to that of its last beat at the TX pins,
  it overlaps no protected slot that does not admit it.
- A VC1 TLP that a protected slot of the table in force names starts in a
  slot that admits it, from 2 ns before the slot's start to 2 ns after its
  end, as the guard band allows.
- It starts no later than the first slot in which every rule of the guard
  band certainly lets it start, judged with 16 ns of margin, 20 beats ahead
  of it and its tail stored 14 cycles after its eop arrived.
- Its jitter is at most 8 cycles. We count it from the latest of the slot's
  first cycle, its first header beat in plus 14 cycles (the latency target)
  and the cycle after the previous TLP on the egress, to its own first beat.
  A start ahead of the slot's first cycle counts as jitter too.

A TLP starts in the cycle in which the TX pins take its first beat. The
register port serves an APB access in the cycle after its setup cycle, so a
commit's write time is ``ptp_time_ns`` in the cycle before the setup cycle.
Status fields are not compared within 3 cycles of a swap, the end of a check
or a rejection, because the specification leaves the cycle of some of them
open.
A configuration write from the link may be served anywhere between its eop
and its completion, so the model keeps every order of it against the APB
accesses in that span and drops the orders that a read rules out.
The power tests share a monitor in each link partner that records every
port's last traffic at the pins (a beat, ``tx_valid`` or a change of the
credit counters) and its ``l1_req`` and L1 changes. In every test it checks
that ``l1_req`` is low while a slice is in reset and in the cycle after, and
two cycles after a beat on the port. The partner enters L1 five cycles after
``l1_req`` rises and leaves it when ``l1_req`` falls, when it has a TLP to
send, or when the switch offers a beat.

We find the data-register enables of a slice (``rx_clock_en``, the ingress
write, both read streams, the egress register and ``tx_valid``) by name
through VPI when the power test starts, so the testbench still builds
against a design that lacks them and the test then fails. The enables of an
idle slice after its own last traffic are counted apart from those once it
is in L1, and only the second count fails the test, because the
specification does not say how long an enable may trail traffic. Every
probe must also see enables on the loaded pair.
Link-down, stall and ordering cases
-----------------------------------

These top-level tests aim at the flush of a port whose link goes down, at
long egress stalls and at the counterexamples of the ordering models. The
link partners can hold a link in Recovery, hold back the start of TLPs on a
port until a chosen cycle, and pace a single TLP by idle cycles before its
first beat and between its beats. Where a test checks a flush, every request
queued to the port is found either on that port before its link went down or
as a UR completion at its requester, never both and never neither, and
nothing queued before the link went down leaves after it comes back. The
port must keep ``tx_valid`` low from a few cycles after its link goes down
until 8 cycles after ``link_state`` leaves 0, and new TLPs are sent to it
only 300 cycles after its return, once it can be reported up.

A TLP that a downstream port received whole before its link went down may
leave whole and good, end nullified or be discarded, however long after the
link went down it reaches its egress. A TLP cut short by the link going down
may only end nullified or be discarded. The model never expects the switch to
complete a non-posted request from the port that went down. A TLP cut through
from a downstream port may end nullified at any egress once that port's link
reset is requested, so the model waits for the link to go down before it
calls such a TLP an error.

The reference model cannot see when a returned port is reported up. It only
knows that the report comes no sooner than 10 cycles after the link leaves the
down state and no later than the first TLP the port sends. So we check that:

- a TLP whose first beat arrives less than 6 cycles after the link came back
  is flushed, as a route lookup within 4 cycles of the report may see either
  state;
- no TLP begins on the port less than 10 cycles after its link came back;
- a TLP routed to the port later may be forwarded or flushed until the port
  sends its first TLP, or until 2,048 cycles after its link came back.

The specification gives no bound on the report, because the switch first
drains whatever it holds for the port. The 2,048 cycles are the testbench's
own bound, several times the 300 cycles after which the link-down tests send
to a returned port. A test that keeps TLPs for a returned port in the switch
for longer must wait for the port's first TLP before it counts on delivery.

=================== ========================================================
test                stimulus
=================== ========================================================
flush_return        writes, reads, I/O and completions from the upstream and
                    a downstream port queued to a port whose egress is
                    stalled or draining slowly; its link goes down for one
                    or about 40 cycles and trains again at once; with the
                    longer down time a read arrives while the link is down
                    and another in the first cycles of L0, and both must be
                    completed with UR; new TLPs follow
flush_stall         reads and writes held in the egress by ``tx_ready`` low,
                    by Recovery, or by a slow drain that stops halfway, when
                    the link goes down
flush_cfg_wait      the upstream partner gives one completion credit, so
                    configuration reads wait in the switch; reads from the
                    upstream and a downstream port queued to a stalled port
                    whose link goes down, then its Secondary Bus Reset; the
                    port must carry new TLPs before the credit returns, and
                    every request must complete after it
flush_accepted      a 512-byte write behind a 512-byte write to a slow port
                    on one ingress stream; its egress goes down and up at
                    16 offsets, and the partner's credits allow one more
                    512-byte write after the link returns
tx_stall            every port loaded; ``tx_ready`` low for 5,000 cycles on
                    one downstream port, then on the upstream port, 6,000
                    cycles on every port, and 3,000 cycles of Recovery on
                    every port; ``rx_ready`` must stay high and every port
                    must carry traffic again within 3,000 cycles
reset_each          each downstream link down alone in mid-traffic, with a
                    TLP on every port and an APB setup phase in the first
                    cycle of the returning slice; the upstream link down in
                    mid-traffic with a beat in each slice's first cycle and
                    the APB access in the upstream slice's first cycle (the
                    core reset alone is in ``resets``)
order_killed_reach  a posted write nullified after cut-through, followed on
                    the same ingress by a read or completion 0 to 7 cycles
                    after its eop, which must leave within 3,000 cycles
order_killed_head   a short nullified posted write arriving 0 to 39 cycles
                    into a 512-byte write from another ingress, with a
                    512-byte write behind it that must leave exactly once
order_bcast_skip    a broadcast, the link of one port down, a second
                    broadcast held at a stalled port, the link back up and
                    a posted write to it
order_bcast_lag     broadcast, posted write, broadcast, posted write, with
                    the first broadcast held at one port for 0 to 15 cycles
                    after the last of them arrives
order_ido_summary   two posted TLPs with different requester IDs, then an
                    IDO read or completion with the ID of the first or the
                    second, while the egress has no posted credit
=================== ========================================================

Error, message and interrupt tests
----------------------------------

The switch chooses when its own messages leave, so the model does not
predict them one by one. It keeps the causes instead: each error that a
function records while the enables allow a message, the collapsed state of
each upstream INTx wire over time, and each PME_Turn_Off wait that has ended.
A message that leaves at port 0 is then checked as follows.

- Its header is exact: 4 dwords, no data, TC0, attributes 0, tag 0, bytes 8
  to 15 zero, the routing of its kind and the requester ID of its function.
- An error message needs an error of its kind and function recorded before
  its first beat and not taken by an earlier message. A burst may send one
  message, and every error must be followed by a message of its kind and
  function by the end of the test.
- The INTx messages of one upstream wire alternate, starting with
  Assert_INTx. Each needs the collapsed wire to have held its new state since
  the cause of the previous one, and the last one sent must match the wire at
  the end of the test.
- A PME_TO_Ack needs a wait that ended before its first beat, and each ended
  wait needs exactly one.

Errors recorded while an enable, mask or severity bit that decides the
message is being written may go either way, and an Assert_INTx received by a
port that may not yet be reported up may be dropped. The tests keep register
writes away from errors, and send to each downstream port first so that the
model sees it reported up. A message still owed counts as a TLP outstanding
at port 0, so the drain waits for it.

The model cannot see when the switch frees a received TLP's space, so it
cannot tell on its own which TLP overflowed the credits. The link partner
that sends a TLP past the switch's CREDITS_ALLOCATED tells the model so, and
that TLP is then a certain Receiver Overflow.

================ ==========================================================
test             stimulus
================ ==========================================================
aer_log          Malformed TLP, Unsupported Request, Unexpected Completion,
                 Receiver Overflow (one write sent past the VC1 header
                 credit while the writes ahead of it wait for an egress
                 with no VC1 credit) and Poisoned TLP Received, advisory and
                 with its severity set, on functions 0 to ``N-1``; a second
                 error while the First Error Pointer is valid, its status
                 bit cleared and a new header logged, a masked error, the
                 correctable status and mask, Device Status and Detected
                 Parity Error; every AER field read after a hot reset and
                 after a core reset
err_msg          errors with each Device Control enable, SERR# Enable and
                 URRE alone, a UR with its severity set, masked errors,
                 errors of functions 1 and 2 with function 0's bridge
                 control and command SERR# enables clear and set, bursts of
                 12 and of 3 spaced errors, and ERR_COR, ERR_NONFATAL and
                 ERR_FATAL received on a downstream port under eight
                 combinations of the SERR# enables of both bridges
intx             each virtual wire of each downstream port asserted and
                 deasserted (the swizzle), two ports on one upstream wire, a
                 link that goes down with wires asserted, INTx received on
                 port 0, 60 random changes with pulses, and wires left
                 asserted at the end
pme_gather       PME_Turn_Off with every partner answering after 1 to 400
                 cycles, with a port down, with a silent port whose link
                 then goes down, with no downstream port up, a second
                 PME_Turn_Off while the switch waits, and PME_TO_Ack sent
                 while the switch does not wait and twice by one port
================ ==========================================================

Unit tests
----------

======= ===================================================================
unit    checks
======= ===================================================================
rx      decode, checks, routing tables, events, credits, against rules
        written in the testbench
buf     random TLPs through both VCs, cut-through and store-and-forward,
        nullify and errors, stream back-pressure, against a queue model
ord     ordering against a reference of the ordering table, with broadcasts
        and killed heads
xbar    grant and accept, back-pressure, parity actions, source reset, and
        the matching's throughput with the real arbiter and egress unit
tas     slot-table commit timing, look-ahead and guard band against a
        reference schedule, one egress with its arbiter against a modelled
        crossbar and link, and weighted round-robin grant shares
pm      idle timing, refusal near a slot on the egress, on a named ingress
        and at a near horizon, the upstream rule, D3hot, port and core
        resets in L1, the registers, and the receive clock enable, checked
        every cycle against rules written in the testbench, and a register
        behind the clock gate model
======= ===================================================================

Verilator runs
--------------

The top-level testbench also runs under Verilator, which will measure line and
branch coverage. ``make vlt-test BUILD=small|large SEED=n TESTS="smoke random"``
builds the testbench once per build in ``build/<build>/vlt`` and runs the
listed tests (all top-level tests if ``TESTS`` is not given). ``VLT_JOBS``
sets the number of compile jobs, which is also the number of pieces the model
is cut into. We compile the model at ``-O1``, which took less than half the
CPU time of Verilator's default for a slightly slower run:

============ ============================ ================================
C++ level    compile CPU time, one job    ``random``, small, seed 1
============ ============================ ================================
``-Os``      7.2 min (small)              3.1 s
``-O1``      3.1 min (small), 6.3 min     3.5 s
             (large)
``-O0``      1.5 min (small)              20.8 s
============ ============================ ================================

The model runs on one thread. With ``--threads 2`` the build took as long and
``random`` ran eight times slower on our shared machine.

Every register and every variable without an initializer starts from a random
value drawn from ``SEED``, and the test itself is seeded with ``SEED`` too, so
a failure is repeated by the same command. Each run's log and result file go
to ``build/<build>/vlt/seed<n>``, and the same summary counts them against the
known-issues list under the names ``vlt.<test>``. CI runs ``smoke`` and
``random`` in both builds, with the two builds compiled at the same time.

These runs leave out the following:

- The unit testbenches, which run in the simulator only.
- Coverage itself, which is not collected yet.
- The first error stops a test, where the simulator counts errors to the end.
- The macro models' unknown read data after a write becomes a random value,
  so an access that reads it is caught only by the scoreboards.
- Verilator accepts the sequence operators ``or``, ``within`` and ``[->n]``
  without checking them. No checker uses them today.

Models
------

``make model`` runs the Murphi models of the ordering protocol and of the
dispatch pipeline (see the ordering model notes). They run outside CI.

Planned
-------

These cases are not yet tests. Each becomes a top-level test when the part
it needs lands.

- Two TCs on VC1 from one ingress to one egress, each with its own slot
  (review R5).
- A cancel in the cycle of the swap (review R6).
- Parity injection at each hop, header and payload, first and later beat; a
  header error after cut-through has begun; containment and release.
- A header corrupted in the egress buffer's register file. The TLP must be
  dropped or nullified and give back exactly the credits it consumed, so the
  partner's limits are neither leaked nor overrun. The test needs the
  register file's instance and word layout, which the microarchitecture
  notes do not give yet.
- L1 refused because the look-ahead's horizon lies within the L1 window.
- A slow ingress cutting through to an egress whose buffer holds exactly
  the stream's remaining beats, with a protected slot just after the guard
  decision (review M1).
- Two downstream ports going down with reads in their egress buffers while
  a UR completion to one of them is pending (review M5).
- A stream that is idle whenever its only egress grants, against two
  streams that alternate between that egress and others (review M7).
- One ingress spreading reads and writes over three idle egresses, its rate
  measured against its link (review M8).
