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
        reference schedule (blocks not yet connected at the top)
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

These cases belong to parts that are not built or not connected yet. Each
becomes a top-level test when its part lands.

- Schedule target: VC1 TLPs depart inside their slots with at most 8 cycles
  of jitter over 20,000 TLPs while VC0 saturates every port.
- A table swap while a maximum-size TLP straddles a slot boundary; a commit
  while another is pending; a commit with too short a lead (review DR10).
- A slot's ingress also sending VC0 to another egress (review DR5), and a VC1
  TLP of another egress holding that ingress's stream (review R4).
- A cut-through TLP from a slowly paced ingress near a protected slot (review
  DR8) and behind a busy ingress stream (review R4).
- Two TCs on VC1 from one ingress to one egress, each with its own slot
  (review R5).
- Staging a new schedule while a commit is pending: refused writes, cancel
  before and after the swap (review R6).
- APB and configuration writes meeting on the shadow table.
- Parity injection at each hop, header and payload, first and later beat; a
  header error after cut-through has begun; containment and release.
- Every AER error with its header log; error messages; INTx collapse;
  PME_Turn_Off and PME_TO_Ack.
- Power target, an L1 request just before a protected slot on the egress and
  on a named ingress (review DR9), upstream L1 after every downstream port,
  D3hot with traffic, resets while in L1. These program L1_ENABLE, IDLE_TIME
  and L1_WINDOW through APB and observe ``l1_req``, ``link_state`` and each
  slice's ``rx_clock_en`` in ``cps_top``.
