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
======= ===================================================================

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
- A header corrupted in the egress buffer's register file. The TLP must be
  dropped or nullified and give back exactly the credits it consumed, so the
  partner's limits are neither leaked nor overrun. The test needs the
  register file's instance and word layout, which the microarchitecture
  notes do not give yet.
- Every AER error with its header log; error messages; INTx collapse;
  PME_Turn_Off and PME_TO_Ack.
- Power target, an L1 request just before a protected slot on the egress and
  on a named ingress (review DR9), upstream L1 after every downstream port,
  D3hot with traffic, resets while in L1.
