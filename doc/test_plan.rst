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
- Every AER error with its header log; error messages; INTx collapse;
  PME_Turn_Off and PME_TO_Ack.
- L1 refused because the look-ahead's horizon lies within the L1 window.
