Test plan
=========

The block is checked at two levels. The top-level testbench drives every port
with a behavioural data link layer and link partner, and compares every TLP
that leaves with the transaction-level reference model. The units with the
most state (receive, buffer, ordering, crossbar, schedule tables, messages)
also have a testbench of their own. ``make test BUILD=small|large SEED=n`` runs all of
them, with the top-level design started from a random register state drawn
from ``SEED``.

Invariants
----------

Every top-level test checks these, whatever its stimulus:

- no TLP is lost or duplicated (the model's outstanding list is empty after
  the drain);
- no ordering rule is broken (the model's ordering table, per ingress,
  egress and arrival VC, on VC1 per TC, with a broadcast from the upstream
  port also ordered with the posted TLPs of every TC on VC1);
- link-partner credits are never overrun (each link partner checks its own
  limits);
- no parity error leaves as good data (the model accepts a nullified or
  poisoned TLP only where the specification allows one);
- CREDITS_ALLOCATED after the drain equals the advertised credits plus those
  of every TLP received without nullify;
- pin protocol: framing, dword enables and reset values, and ``rx_fc_valid``
  only while ``rx_ready`` is high, falling with it, with ``rx_ready`` falling
  only in a slice or core reset (bound checker of the testbench), and every
  unit's own concurrent assertions.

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
header_flood     header-only TLPs one per cycle into a full buffer; then every
                 other port floods egress 1, whose partner gives unlimited
                 header credit, with reads, then messages, then completions
                 without data; fails in any cycle without a TLP at its pins
                 once it has held 8 TLPs a port for 16 cycles, and reports
                 the rate of each class
credit_race      two ingresses racing for the last credit of an egress, one
                 NPH credit with reads granted back to back
broadcast        a broadcast between posted writes to each downstream port
bcast_vc1        a VC1 broadcast of TC4 between VC1 posted writes of TC5 and
                 TC6 to each downstream port, with one egress held back in
                 two of the four rounds
resets           core reset, upstream and downstream link-down and Secondary
                 Bus Reset, each alone in mid-traffic, with an RX beat and an
                 APB access in the first cycle after each
latency          single TLPs with idle queues; fails above 14 cycles
throughput       every port offers 512-byte writes, reads and completions,
                 all on TC0, to destinations drawn per TLP, two of each
                 class always waiting, with a 600 ns credit loop at every
                 link; once every partner has waited for credit and 10,000
                 cycles have passed, fails below 90 % of the link's TLP
                 capacity at any egress over 100,000 cycles; then, for
                 information, 20,000 cycles each of destinations forming a
                 permutation and of the TC mix with no loop at the ingress
                 (see Throughput)
power            ports 0 and 1 send each other the random mix while every
                 other port exchanges one write and then stays idle; fails
                 when an idle port is not in L1 within IDLE_TIME plus 32
                 cycles of its last traffic, or when an idle slice in L1
                 enables a data register
l1_slot          a protected slot on egress 2 naming ingress 3, staged and
                 committed over APB; ports 2 and 3 must drop ``l1_req`` in
                 the fifth cycle after the L1 window reaches each slot and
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
cfg_strobes      APB writes to the TC/VC map one byte lane at a time, then
                 random traffic on the map, and writes to every function's
                 AER mask and severity with full, partial and empty byte
                 enables, each register read back after every write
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
sched_swap_commit  egress 1 has a 2-entry table active and a 3-entry table
                   pending, with MIN_LEAD 200 ns; a COMMIT with a start 400
                   ns ahead is served in the swap cycle, which the test
                   checks at ``pready``; STATUS must then show PENDING and
                   ACTIVE with active count 3 and shadow count 2, and after
                   the new start ACTIVE with the other bank and active count
                   2; VC1 writes in the slots of all three tables are checked
                   by the model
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
sched_tc_slots     egress 0 has a TC7 slot and a TC6 slot 250 ns apart, both
                   for port 4 (port 2 in the small build), which sends a TC7
                   write and then a TC6 write just after the TC7 slot ends;
                   the TC6 write must start in the TC6 slot that opens next,
                   within 8 cycles of jitter (review R5), 8 rounds
sched_tc_guard     egress 3 has a 60 ns slot for ingress 1 with TCs 5 and 6,
                   followed at once by a slot for port 2, and a 150 ns TC6
                   slot later; a 512-byte TC6 write and a short TC5 write
                   arrive in the gap before the short slot, the TC5 write
                   must start in it within 8 cycles of jitter and the TC6
                   write in its own slot, and no TLP may overlap a slot that
                   does not admit it (review DR17), 8 rounds
sched_guard_stored egress 2 has GUARD_WINDOW 1000 ns, a 2000 ns slot for
                   ingress 3 and TC 7 and a 400 ns shared slot; in the
                   protected slot port 0 sends a 4-byte VC1 write G and port 1
                   a 4-byte VC0 write H to port 2, while port 0's stored
                   512-byte VC1 write V to port 3 gets its credit so that it
                   is accepted 20 to 40 ns before the slot ends; G must start
                   before H and both after the slot and before the next one,
                   8 rounds after one that measures the credit-to-pins lag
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

``sched_tc_slots`` and ``sched_tc_guard`` expect VC1 queues kept per TC, with
the oldest eligible TC head offered and a head that the guard band refuses
giving way to the next, as the architecture now has them. The rules for
software in the specification still say that a waiting VC1 TLP holds every
later VC1 TLP of its ingress, class and egress, so both tests check ahead of
the specification until its text follows.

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
that ``l1_req`` is low while ``rx_fc_valid`` is low and in its first cycle,
and two cycles after a beat on the port. The partner enters L1 five cycles
after ``l1_req`` rises and leaves it when ``l1_req`` falls, when it has a TLP
to send, or when the switch offers a beat.

We find the data-register enables of a slice (``rx_clock_en``, the ingress
write, both read streams, the egress register, ``tx_valid`` and the load
enables of both store VCs of the ordering unit) by name
through VPI when the power test starts, so the testbench still builds
against a design that lacks them and the test then fails. The enables of an
idle slice after its own last traffic are counted apart from those once it
is in L1, and only the second count fails the test, because the
specification does not say how long an enable may trail traffic. Every
probe must also see enables on the loaded pair.
Link-down, stall and ordering cases
-----------------------------------

These top-level tests aim at the flush of a port whose link goes down, at long
egress stalls and at the counterexamples of the ordering models. The link
partners can hold a link in Recovery, hold back the start of TLPs on a port
until a chosen cycle, and pace a single TLP by idle cycles before its first
beat and between its beats. A partner can also return to L0 in the cycle after
it is released, so that its link is down for a single cycle. Where a test
checks a flush, every request queued to the port is found either on that port
before its link went down or as a UR completion at its requester, never both
and never neither, and nothing queued before the link went down leaves after it
comes back. The port must keep ``tx_valid`` low from a few cycles after its
link goes down until 8 cycles after ``link_state`` leaves 0, and the flush
tests send new TLPs to it only 300 cycles after its return.

Each link partner tells the model of every change of ``link_rst_req`` and
``link_state`` as the switch samples them, and of every TLP begun on
``tx_*`` that its link going down cut short. A port's slice goes down in the
first cycle in which ``link_rst_req`` is high or ``link_state`` is 0, and
from that cycle the model checks:

- a TLP queued to the port that has not begun on it is flushed, so a posted
  TLP or a completion is discarded and a request is completed with UR at
  its requester;
- a TLP begun on the port by that cycle may still end there good, end
  nullified in that cycle or later, or be cut by the link going down, and a
  request that ends so gets no UR completion;
- a TLP that begins on the port after that cycle, a nullified end before
  it and the cut of a TLP begun after it are errors.

A TLP cut through may end on its egress before its own receipt has been
reported. The model then keeps the nullified or cut end until the receipt
comes, checks it as above, and flags it at the end of the test if no such
TLP was received. A nullified TLP that no record explains is judged only
once the model has heard of the cycle after its last beat, because the
reset that explains it may be reported later in the same cycle.

A TLP that a downstream port received whole before its slice went down may
leave whole and good, end nullified or be discarded, however long after it
reaches its egress. A TLP cut short by the slice reset, which its link
partner reports as nullified, may only end nullified or be discarded. The
model never expects the switch to complete a non-posted request from the
port that went down.

The upstream link going down is a hot reset. Nothing more may leave at the
upstream port, and the switch completes no request, because every slice is
reset. A TLP expected at a downstream port may still end there, good or
nullified, or be cut, but only if it began by the cycle in which that
port's own ``link_rst_req`` rose. Such a TLP needs no receipt, as its
source's slice was reset too.

The model's self-test (result ``model``) holds, for each of these rules and
for the broadcast order on VC1, a case that must be accepted and one that
must be flagged.

A port advertises credits only while it is reported up, so a returned port
is reported up in the first cycle of its ``rx_fc_valid``, which each link
partner tells the model. The partners send nothing on a port while its
``rx_fc_valid`` is low, after a link flap too. The model checks that:

- a TLP routed to the port before the report is flushed, and one routed
  after it is forwarded, except that a TLP whose first beat arrives within 4
  cycles of the report may go either way;
- no TLP begins on the port less than 10 cycles after its link came back,
  nor before its report.

The reset tests (``resets``, ``reset_each``, ``pm_resets``) check each return
at the pins. ``rx_ready`` must be high from the cycle after the one in which
``link_state`` leaves 0, and ``rx_fc_valid`` must rise exactly 10 cycles
after that cycle when the switch holds nothing for the port, which holds
after a core reset, a hot reset and a link down with the traffic stopped. In
mid-traffic it may rise later, never sooner. The partner's first TLP,
offered in the first cycle of ``rx_fc_valid``, must be taken in that cycle.
The specification gives no bound on the report in mid-traffic, because the
switch first drains whatever it holds for the port.

The specification gives no bound either on the UR completions of a flush to
a port whose partner takes TLPs, and says only that another partner holding
``tx_ready`` low must not delay them. ``flush_isolate`` uses the testbench's
1,000 cycles (``FLUSH_UR_BOUND``) from the link going down.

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
cpl_after_link_up   every other port keeps two writes of 1 to 128 dwords to
                    port 3 (7 in the large build) waiting for 1,500 cycles;
                    the port's link goes down for 30 cycles and the writes
                    stop; the port's partner sends a read that routes
                    upstream in its first cycle of ``rx_fc_valid``, and port
                    0's partner completes it once it has left there, no
                    sooner than 200 cycles after the link came back; the
                    completion must leave on the port and nothing queued
                    before the link went down may leave after it; the same
                    read without the link flap comes first, and a write to
                    the port 6,000 cycles after its return must arrive
ur_after_link_up    the same with the read sent to slot 0 of the upstream
                    memory window, which no downstream window claims, so the
                    switch's own UR completion must leave on the port
link_flap_random    random traffic on every port while each downstream link
                    goes down 10 times for 10 to 50 cycles, 150 to 900 cycles
                    apart; the model checks every TLP against the flush
                    rules and every port must have ``rx_fc_valid`` high
                    within 2,048 cycles once its partner is idle
bcast_all_down      every downstream link down while port 0 sends, back to
                    back, vendor broadcasts with and without data on TC0 and
                    on TC4 (VC1), a PME_Turn_Off, messages that end in the
                    switch and an unsupported write, between posted writes
                    to every port; the PME_TO_Ack must leave while the
                    links stay down and port 0's credits must return; the
                    links come back one at a time with the same mix after
                    each return, then the mix runs with every other number
                    of ports up; 16 back-to-back broadcasts around the
                    report of a returning port, alone, beside a port that
                    is up and beside a stalled one; a link down halfway
                    through a burst held at its stalled port. Every return
                    with nothing held must be reported up exactly 10 cycles
                    after the link, also under a burst. No copy taken more
                    than 4 cycles before a port's report and no write sent
                    while it was down may leave there, the later copies
                    must, and each VC keeps its order of writes and
                    broadcasts at every port that is up
bcast_flap_random   each downstream link goes down 30 times for 1 to 40
                    cycles, 20 to 400 cycles after its previous report,
                    while port 0 sends broadcasts of every TC with 0 to 16
                    dwords and writes to the ports reported up, 0 to 40
                    cycles apart; the model decides where each copy goes;
                    every return must be reported up after 10 to 2,048
                    cycles, and once the stream stops every port must be
                    up and a last broadcast must reach every downstream
                    port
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
flush_isolate       port 1's partner holds ``tx_ready`` low and gives no
                    completion credit while port 2, whose partner gives no
                    NPH credit, goes down with eight reads from port 1 and
                    then four from port 3 queued to it; port 3's UR
                    completions must all arrive within 1,000 cycles of the
                    link going down, 3 rounds
flush_backlog       port 2 is down and port 1's partner reads from it for
                    6,000 cycles with ``tx_ready`` low; the switch may take
                    no more reads than port 1's NPH credits and its
                    partner's completion credits, no completion may be
                    lost and no credit overrun, and after port 2's link
                    returns a write from port 3 must reach it within 2,048
                    cycles while port 1 still holds ``tx_ready`` low (review
                    DR20)
flush_tag_reuse     port 1's read waits at port 2, whose partner holds
                    ``tx_ready`` low, when port 1's link goes down for 1, 2
                    or 20 cycles. Port 1 must be reported up 10 cycles after
                    its link returns, and in that cycle its partner sends a
                    read with the same tag, to port 2 (100 cycles or none
                    before port 2's link goes down) or upstream (completed
                    by port 0's partner after port 2 went down). Exactly one
                    completion with the tag may reach port 1, the new read's
                    UR or the root's, 9 rounds
bcast_link_return   port 0's partner sends broadcast vendor-defined messages
                    with 16, 32 or 64 idle cycles between them while each
                    downstream link in turn goes down for 30 cycles, timed
                    so that a broadcast arrives 3 cycles after
                    ``link_state`` leaves 0. ``rx_fc_valid`` must rise
                    exactly 10 cycles after that. No broadcast that arrives
                    more than 4 cycles after the slice went down and more
                    than 4 before the report may leave on the port, every
                    broadcast that arrives more than 4 cycles after the
                    report must, and so must a posted write from a peer
                    sent after the report
bcast_stalled_flap  a broadcast from port 0 every 17 cycles, the first held
                    at port 1, whose partner withholds VC0 posted credit or
                    holds ``tx_ready`` low, while port 2's link goes down
                    for 30 cycles; port 2 must be reported up 10 cycles
                    after its return, no broadcast whose first beat came
                    more than 4 cycles before it went down may leave there
                    after the return, none routed while it was not
                    reported up may reach it, each one more than 4 cycles
                    after its report must reach it once, and every other
                    port takes them in order; TC0 and TC4 (VC1), port 1
                    released 300 cycles after the return, then TC0 with
                    the release 1,000 cycles after it
=================== ========================================================

Egress buffer and matching cases
--------------------------------

These tests corrupt a header in the egress buffer and aim at the open review
findings of the matching. ``egress_ram_header`` flips bits of the egress
buffer's register file by name through VPI, with the instance path and word
layout of the microarchitecture notes, and tells the model that the TLP may
be dropped or nullified but must not leave good. A test fails when a word it
needs is missing, so it cannot pass without corrupting anything. The idle
times of ``m1_slow_cut`` are reported for information, as the specification
gives no figure for them.

================== ==========================================================
test               stimulus
================== ==========================================================
egress_ram_header  eight reads and then a write wait in the buffer of egress
                   1 behind ``tx_ready`` low, and the write's Length is
                   flipped in the register file without its lane parity
                   (128 to 384, 96 to 32 and 128 to 1024 dwords); the write
                   must not leave good, the partner's data credit then allows
                   exactly two 512-byte writes from another port, which must
                   leave within 3,000 cycles, and a third must wait for the
                   partner's credit (review DR15)
m1_slow_cut        port 1 sends a 512-byte write to egress 3, which another
                   port saturates, then a 512-byte write to idle port 2 with
                   an idle cycle after every beat, started 0 to 31 cycles
                   later; 200 rounds report the longest idle time of egress
                   3 while a TLP for it has been received whole, and 200 more
                   run with a 60 ns protected slot every 500 ns on egress 3
                   and GUARD_WINDOW at 256 ns (review M1)
m5_flush_ur        every other port sends port 1 as many reads as its header
                   credits allow, and port 1's partner a Type 0
                   configuration read, while port 1's ``tx_ready`` is low;
                   port 1 goes down for 40 cycles; then 24 one-dword reads
                   from port 0 and a configuration read from port 2's
                   partner wait at port 2 in the same way, port 0's
                   ``tx_ready`` goes low while port 1 keeps writing to it,
                   port 2 goes down for 40 cycles and port 0's ``tx_ready``
                   returns 200 cycles later; every read must be completed
                   with UR and port 0 must carry a TLP within 3,000 cycles,
                   and a write to port 2 must leave within 2,048 cycles of
                   its return; four more rounds take port 3 down 0 to 15
                   cycles after port 2, with four reads of its own to port 2
                   (review M5)
m7_idle_stream     port 1 sends only to egress 3, one 128-byte write at a
                   time, while two other ports flood egress 3 with 512-byte
                   writes and then alternate between egress 3 and another
                   port; each write must leave within 32 maximum-size TLPs of
                   the egress link's time after its first beat; then port 1
                   offers continuously and must get at least 30.3 % of egress
                   3's bytes over 20,000 cycles, with no wait of 3,000 cycles
                   (review M7)
m8_spread          port 0 alone sends 64-byte writes in turn to ports 1 to 3,
                   then to port 1 only, then one-dword reads in turn, 20,000
                   cycles each; the egresses together must carry 90 % of
                   what port 0's pins can offer, which is the link rate or,
                   for a TLP with less link time than its beats, one TLP a
                   beat (the reads in the large build, 67.7 % of the link)
                   (review M8)
================== ==========================================================

Throughput and matching cases
-----------------------------

The link partners pace their TLPs at the Gen4 link rate (29.53 bytes a cycle
at x8, 14.77 at x4) and count the 8 bytes of STP token and LCRC that every
TLP carries at 16 GT/s. ``throughput`` counts the same 8 bytes in what each
egress carried and divides by the link rate over its window, so a figure of
100 % is a link that never idles.

A partner transmits by the ordering rules of a PCI Express transmitter. Its
TLPs wait in arrival order, and it starts the first one that the switch's
credits allow and that may pass every TLP ahead of it on its VC:

- a posted request or a completion passes a non-posted request;
- a posted request passes a completion;
- only a posted request or a completion with RO passes a posted request;
- TLPs of one class keep their order.

Under full load two TLPs of each class wait at every partner, so a class held
by the switch's credits never leaves the link idle. The scoreboard checks the
switch against the specification's ordering table, in the order in which the
TLPs crossed the RX pins, and that table allows every pass above.

``throughput`` checks full random load on VC0. Every TLP is on TC0, and
every link has a 600 ns credit loop (320 cycles): each ingress partner sees
CREDITS_ALLOCATED 320 cycles after it changes, and each egress partner
returns a TLP's credits 320 cycles after its last beat. The egress partners
advertise 1,024 credits of each data type, more than an egress link carries
in one loop, so the egress side of the loop never holds a TLP. The test loads
every port for at least 10,000 cycles and until the first TLP of every
partner has waited for the switch's credit. It then measures 100,000 cycles,
about 5,500 maximum TLPs of link time per egress in the large build. Every
cycle of the window in which an egress link is up and takes beats but no
beat is offered is counted against one cause. The causes are judged from the
pins and the model's waiting TLPs, so they are approximate: the model knows a
TLP from its eop at the ingress, and an ingress stream counts as busy while
one of its TLPs is on the pins of another egress.

======================= ======================================================
cause                   the egress is idle and
======================= ======================================================
nothing queued          no TLP for it has been received whole
held                    every TLP received for it waits for the partner's
                        credit, or behind an earlier TLP of its ingress and VC
                        that it may not pass
streams busy            the TLPs that could go come only from ingress streams
                        that are sending to another egress
matched, not delivering it is inside a TLP, or a TLP could go from a free
                        stream
======================= ======================================================

Two figures for information follow in the same run, each over 20,000
cycles. The first keeps the load and the loop and sends to destinations that
form a permutation, redrawn every 2,000 cycles, so every egress is offered a
whole link at all times. The second draws each TLP's TC as the random mix
does (TC0 60 % of the time, else any of the eight), which puts about a fifth
of the TLPs on VC1 under the testbench's map, and its ingress partners see
CREDITS_ALLOCATED at once. It starts 5,000 cycles after the change.

The table gives each egress's share of the link carried and its idle
cycles by cause, in percent of the 100,000-cycle window, for seed 1 of each
build. No TLP was held by the egress partners' credits, and the oldest
waiting TLP of a stream is never held by ordering, so the held column is
empty under this load. The egresses lack traffic rather than link time. An
ingress held on average about 160 of its 784 VC0 data credits in the large
build and about 30 of 332 in the small one, while the rest were on their way
back through the loop, and the partners offered 83 to 84 % of their links in
the large build and 71 to 72 % in the small one.

======= ======= ======== ====== =============== ===== ============= ========
build   egress  carried  idle   nothing queued  held  streams busy  matched
======= ======= ======== ====== =============== ===== ============= ========
large   0       83.5     16.21  1.64            0.00  8.32          6.26
large   1       86.4     13.29  1.18            0.00  6.14          5.96
large   2       84.0     15.74  2.13            0.00  7.50          6.11
large   3       83.3     16.46  1.94            0.00  7.96          6.56
large   4       83.7     16.00  1.58            0.00  8.11          6.31
large   5       82.1     17.56  2.30            0.00  8.68          6.58
large   6       82.6     17.07  2.28            0.00  8.16          6.63
large   7       83.8     15.87  1.68            0.00  7.94          6.25
small   0       71.1     29.87  18.71           0.00  6.30          4.86
small   1       73.1     27.86  17.72           0.00  5.88          4.25
small   2       70.5     30.47  20.06           0.00  5.79          4.61
small   3       70.5     30.54  18.83           0.00  6.46          5.25
======= ======= ======== ====== =============== ===== ============= ========

The figures of ``throughput`` over seeds 1 to 3, and the seed of ``make
test`` for the large build, were as follows, each from ``make
build/BUILD/results/top.throughput.result BUILD=BUILD SEED=n``. The lowest
egress of the checked load moves by up to three points from seed to seed
over 100,000 cycles.

======= ====== ======================= ======= ============ ============
build   seed   VC0, 600 ns loop        average permutation  TC mix, no
               (lowest, egress)                 (lowest)     ingress loop
                                                             (lowest)
======= ====== ======================= ======= ============ ============
large   1      82.1 %, 5               83.7 %  99.3 %       93.0 %
large   2      81.4 %, 6               83.7 %  99.4 %       89.5 %
large   3      82.5 %, 1               83.6 %  99.4 %       92.1 %
large   11     81.8 %, 3               83.6 %  99.4 %       90.6 %
small   1      70.5 %, 3               71.3 %  80.7 %       90.1 %
small   2      67.9 %, 1               71.2 %  80.7 %       89.6 %
small   3      70.2 %, 0               71.6 %  80.7 %       92.9 %
======= ====== ======================= ======= ============ ============

================== ==========================================================
test               stimulus
================== ==========================================================
dr16_stream_busy   egress 3 (2 in the small build) has a 100 ns protected
                   slot every 2 us naming ingress 6 (0) and TC6; ingress 1
                   holds a 512-byte write to egress 5 (3) and then a one-dword
                   read to egress 3 (2), each behind its partner's credit; the
                   write's credit is given 4 to 67 cycles before a slot and
                   the read's one cycle later, so the read becomes eligible
                   while its stream sends the write; the slot's VC1 write,
                   queued 250 ns ahead, must start within 8 cycles of the
                   slot's first cycle, and the model checks that the read
                   overlaps no slot (review DR16)
bounded_wait       ingress 1 sends one-dword reads to three egresses (2 to 4,
                   or 0, 2 and 3 in the small build), three at a time, while
                   every other port keeps those egresses loaded with 512-byte
                   writes; the crossbar's grants are probed, and each read
                   that its stream declines must be accepted within 9,216
                   cycles (5,120 small) of the first decline. A read whose
                   egress leaves more than 108 cycles (60 small) between
                   grants, or that waits while an accepted TLP of its stream
                   stays over 296 cycles (392 small), is outside the bound's
                   assumptions and only noted, and the test fails when no
                   declined read is held to the bound. The time from the
                   read's first beat in to its last beat out is printed
                   against 32 maximum TLPs of the egress link's time (576
                   cycles large, 1,152 small) as a STAT only
credit_one_nph     port 1's partner advertises one NPH credit and port 2's
                   the 32 data credits of one 512-byte write on both VCs;
                   every other port sends them writes, reads and completions,
                   two of each class waiting; each of the two egresses must
                   carry every class in each of eight 4,000-cycle intervals,
                   and no partner credit is overrun
overflow_b2b       a VC1 read from port 1 held for egress 3, whose partner
                   gives no VC1 NPH credit, leaves port 1 one VC1 NPH credit;
                   two one-dword VC1 reads then begin on consecutive cycles;
                   the second is a Receiver Overflow, must not leave, and sets
                   bit 17 of function 1's uncorrectable status, as the model
                   predicts on the read; the held read leaves once its credit
                   is given
================== ==========================================================

Parity error tests
------------------

The testbench makes parity errors in two ways. It arms the injection register
for one TLP, or it inverts one stored bit of a TLP held in an ingress head
store, an ingress data store cell or the egress buffer, through the RAM
models' word arrays, without fixing the lane's parity. In both cases it tells
the model which TLP is hit, at which hop and in which beat, before the TLP can
reach that hop. The model then expects the outcome of the Parity and errors
section: a header error drops the TLP or ends it with ``tx_nullify`` and
contains its ingress port, a first-beat payload error forwards it with EP
(the corrupted dword is not compared), and a later-beat error ends it with
``tx_nullify``. It also predicts the Uncorrectable Internal Error in function
0, FAULT, INJECT_ARM and the hop's counter, with a window from the TLP's
arrival until the outcome shows.

A hot reset keeps the model's open changes of the sticky and safety
registers. An injected TLP that a hot reset meets may have been found or
not, so the model leaves the hop's counters open until an APB write clears
them, and ``par_hot_reset`` checks that the injection register, the counter,
CONTAIN and FAULT show one of the three outcomes that the specification
allows:

- The error was found. The counter went up by one, CONTAIN holds the ingress
  port, FAULT is set and INJECT_ARM is clear.
- The TLP never reached the hop. Nothing is counted or contained, FAULT is
  clear and INJECT_ARM is still set.
- The injection was made and the reset discarded the TLP before the check.
  INJECT_ARM is clear and nothing is counted, contained or faulted.

Any other mix fails, as does a ``fault`` pin that disagrees with FAULT or a
count at another hop.

While a port is contained the model expects none of its TLPs to leave and no
completion for them. The TLPs it sent before the containment may leave, end
nullified or be discarded, and so may those whose first beat arrives from the
setup cycle of the releasing APB write to 4 cycles after its ``pready``. The
testbench gives the model both cycles of every APB write, because the setup
cycle lies 3 or 4 cycles before ``pready``. The model counts the credits of
every TLP that the containment may discard as given back, whether it leaves
or not, because a discarded TLP returns its credits. A corrupted TLP that leaves whole,
good and without EP (or with EP after a header or later-beat error) fails
every test, not only these.

Every assertion in the corrupted port's ingress buffer is switched off from
the corruption of a stored ingress word until the TLP has gone, because the
buffer checker asserts good lane parity at the stream output, which is the
error under test. The RAM words are reached through VPI in both simulators.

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
- A PME_TO_Ack needs a wait that ended before its first beat and owed an
  answer, and each such wait needs exactly one.

An error recorded while a write of an enable, mask or severity bit that
decides its message may have been served, from the eop of its cause to the
latest cycle the model gives its recording, may send the message or not.
An Assert_INTx received within 4 cycles of its port's report may be
dropped. The ports a PME_Turn_Off waits for are those reported up in the
cycle of its last beat, and a port whose report is within 4 cycles of it may
be waited for or not. The tests keep register writes away from errors. A
message still owed counts as a TLP outstanding at port 0, so the drain waits
for it.

An answer is owed until port 0's posted header credit for it is consumed,
and a wait that ends while N - 1 are owed gets none. The testbench cannot see
the consumption, so the model bounds it from what it can see:

- It is no earlier than the end of the wait and no later than the first
  cycle in which the answer is offered on ``tx_*``, since an offered answer
  waits only for ``tx_ready``. Port 0's link partner tells the model of every
  TLP offered for the first time.
- No more answers can hold consumed credit than the room that the partner
  leaves at the pins, which is its VC0 posted header CREDIT_LIMIT less the
  headers begun there and not nullified. The partner tells the model of every
  change of that room.
- The switch may end a wait up to 256 cycles after the cycle the model
  gives it, the latency bound of the local sink.

The model walks the waits in order and keeps every count of answers given and
owed that these bounds allow. A PME_TO_Ack fails when no such path has an
answer for it, and the test fails at the end when every path owes more
answers than were sent. When the bounds pin the consumption the count is
exact.

The model cannot see when the switch frees a received TLP's space, so it
cannot tell on its own which TLP overflowed the credits. The link partner
that sends a TLP past the switch's CREDITS_ALLOCATED tells the model so, and
that TLP is then a certain Receiver Overflow.

================== ==========================================================
test               stimulus
================== ==========================================================
par_inject         an injection armed at each hop (crossbar input, crossbar
                   output, egress port) and of each kind (header, first-beat
                   payload, later-beat payload), on two ports each, with
                   back-pressure in half of the cases; outcome at the pins,
                   INJECT_ARM, counters, status, First Error Pointer and
                   header log in function 0, FAULT, ``fault`` and ``irq``;
                   after a header error the contained port's TLPs and a read
                   are discarded while another port's reach the same egress,
                   and its traffic flows after the release; hop and kind 3,
                   and a counter write that clears both counters
par_cut_through    a 512-byte write from an ingress idle in three cycles of
                   four, with a header error injected at the crossbar output
                   and then at the egress port after its first beat left the
                   ingress; then twelve 512-byte writes from two ports to an
                   egress whose partner gives credit for two
par_contain        random traffic on every port with back-pressure; a header
                   error contains port ``N-1`` and then port 1, their traffic
                   runs on for 3,000 cycles, a configuration write of CONTAIN
                   from the link must leave it set, and after the release the
                   port's traffic flows for 3,000 cycles
par_ram            a stored bit inverted in a later beat (data store cell),
                   a first-beat payload lane and a header lane (head store)
                   of a TLP held behind two others at an egress without
                   credit, and in a later beat, a first-beat payload lane and
                   a header lane of a TLP held in the egress buffer behind a
                   TLP that its partner does not take
aer_internal       internal errors made by first-beat injections: masked by
                   default (status and Device Status set, FAULT set, no First
                   Error Pointer, header log or UNCORR), FAULT held until an
                   APB write clears it and not cleared from the link, ``irq``
                   only with INT_ENABLE, First Error Pointer and header log
                   once unmasked and held while the status bit is set, and
                   Non-Fatal Error Detected with severity 0
aer_log            Malformed TLP, Unsupported Request, Unexpected Completion,
                   Receiver Overflow (one write sent past the VC1 header
                   credit while the writes ahead of it wait for an egress
                   with no VC1 credit) and Poisoned TLP Received, advisory and
                   with its severity set, on functions 0 to ``N-1``; a second
                   error while the First Error Pointer is valid, its status
                   bit cleared and a new header logged, a masked error, the
                   correctable status and mask, Device Status and Detected
                   Parity Error; every AER field read after a hot reset and
                   after a core reset
err_msg            errors with each Device Control enable, SERR# Enable and
                   URRE alone, a UR with its severity set, masked errors,
                   errors of functions 1 and 2 with function 0's bridge
                   control and command SERR# enables clear and set, bursts of
                   12 and of 3 spaced errors, and ERR_COR, ERR_NONFATAL and
                   ERR_FATAL received on a downstream port under eight
                   combinations of the SERR# enables of both bridges
intx               each virtual wire of each downstream port asserted and
                   deasserted (the swizzle), two ports on one upstream wire, a
                   link that goes down with wires asserted, INTx received on
                   port 0, 60 random changes with pulses, and wires left
                   asserted at the end
pme_gather         PME_Turn_Off with every partner answering after 1 to 400
                   cycles, with a port down, with a silent port whose link
                   then goes down, with no downstream port up, a second
                   PME_Turn_Off while the switch waits, and PME_TO_Ack sent
                   while the switch does not wait and twice by one port
par_local          a header error injected at the crossbar output on the UR
                   completion of a read that port 1 sent to its own window,
                   held on port 1's completion credit until the model knows
                   it; the completion is dropped, counted and logged in
                   function 0 with FAULT, and CONTAIN stays 0
par_hot_reset      a header error contains port 1, then a hot reset, after
                   which CONTAIN, the counter and FAULT still hold and port
                   1's TLPs are discarded until the release; then a one-beat
                   TLP with an injected header error and a hot reset 0 to 15
                   cycles after its first beat, where INJECT_ARM, the
                   counter, the CONTAIN bit and FAULT must show the error
                   found, the injection still armed or the injection spent
                   with nothing found; at least one error must be found
par_count          256 first-beat payload injections at egress 1 in a row,
                   the counter checked every 64; ``+PAR_COUNT=65540`` runs
                   to the 0xFFFF saturation, about 1.6 million cycles, which
                   CI does not run
par_rearm          an injection at the crossbar input of port 1 replaced by
                   one at egress 2 before any TLP passes; a TLP from port 1
                   leaves good and the one to egress 2 leaves poisoned
par_refused        an armed injection, then a write naming port 5 (hop 3 in
                   the large build); INJECT_ARM reads 0 and INJECT_REFUSED 1,
                   every port sends to every other with nothing injected, a
                   write with INJECT_ARM low keeps INJECT_REFUSED and one that
                   arms clears it
pme_sample         port 3's link returns and a PME_Turn_Off's last beat is
                   taken 4 or 3 cycles before port 3 is reported up (10
                   cycles after its link leaves the down state), so only
                   the answering ports are waited for, or 3 or 4 cycles
                   after, so the silent port 3 is waited for until its link
                   goes down; and a silent port that goes down 2 cycles
                   after the last beat
pme_owed           every downstream link down and no posted credit from port
                   0's partner; N PME_Turn_Off each end their wait at once,
                   and once 2N credits arrive exactly N - 1 PME_TO_Ack leave;
                   N more PME_Turn_Off, each answered before the next, leave
                   room for one answer; then with ``tx_ready`` of port 0 low one
                   PME_Turn_Off whose answer is offered on ``tx_*``, and N
                   more behind it, so that once ``tx_ready`` returns and 2N
                   credits arrive exactly N PME_TO_Ack leave
pme_turn_off_edge  PME_Turn_Off with its beat from 6 cycles before to 6
                   cycles after a report rises (the last port's link
                   returns, its answer held until the others have
                   answered) and after one falls (silent port 1 goes
                   down); the ports waited for are exactly those whose
                   ``rx_fc_valid`` is high in the beat's cycle, one
                   PME_TO_Ack must reach port 0, after the last of them
                   has answered or gone down, and a waited-for port that
                   cannot answer is taken down; the returning port gets a
                   copy only within 4 cycles of its report or after it;
                   then no downstream port up (answered within 256
                   cycles) and port 1 alone with its answer held
================== ==========================================================

Received TLP and VC mapping cases
---------------------------------

These tests send a few TLPs that the receive checks, the VC map or the
switch's own completions act on. A link partner counts every TLP on the VC
that its TC maps to at its own link, so its credit check holds the switch to
that VC at the egress, whatever VC the TLP arrived on. It counts a TLP with
prefixes by the TLP behind them, as does the model. The model keeps the
ordering table per arrival VC, also for a TLP that leaves on the other VC.

================== ==========================================================
test               stimulus
================== ==========================================================
vc_link_map        VC1 enabled on every port but port 1, TC6 and TC7 on VC1,
                   and ports 2 and 3 give VC0 PH 8, VC1 PH 32 and 256 of
                   every data type, returned 1 to 8 cycles after each TLP;
                   port 1 sends 20 one-dword TC7 writes to port 2 and port 0
                   then a TC0 write, and all 21 must leave; 34 TC6 and TC7
                   writes and completions from ports with VC1 must reach port
                   1, whose partner gives no VC1 credit; with port 3's
                   credits held, 30 TC7 writes from port 0 and 8 TC7 and 4
                   TC0 writes from port 1 must use exactly its 32 VC1 header
                   credits, and all 42 leave once the credits return. TC_VC1
                   is then written with bit 0 set and must read back with bit
                   0 clear over APB and from the link, and 12 TC0 writes from
                   port 0 to port 3 must use exactly its 8 VC0 header credits
cfg_poisoned_write a poisoned CfgWr0 from port 0 of 0x77 to Cache Line Size
                   (0x00C) of function 0, then a poisoned Type 1 write to
                   function ``N-1``; each must be completed with UR and leave
                   the register unchanged over APB and from the link, with
                   Poisoned TLP Received, the advisory bit and Detected
                   Parity Error in function 0 and every AER field as the
                   model predicts
prefix_credits     on port 0 and port ``N-1``, a 2-dword write behind an
                   end-end prefix, a local prefix and three prefixes, and a
                   TC7 write behind an end-end prefix; each is malformed, and
                   CREDITS_ALLOCATED must equal the partner's count and the
                   model's after each; then 12 prefixed 512-byte writes, and
                   8 plain ones that must leave within 6,000 cycles
ur_zero_length     one-dword reads with no byte enabled from port 0 to three
                   addresses that no window claims (3- and 4-dword headers)
                   and from port ``N-1`` to its own window; each UR completion
                   must have byte count 1 and lower address bits 1:0 of 00b,
                   and reads with first byte enable 1000 and 0100 give 11b and
                   10b
bcast_link_vc      VC1 disabled on port 0 and every even port, TC5 alone
                   mapped to VC1, and every downstream partner holds 2 header
                   and 2 data credits on the VC of TC5 at its link. Three TC5
                   broadcasts from port 0 and then a TC0 write to each port
                   must leave exactly two copies and no write at every port.
                   Once the credits return all four leave in order, and port
                   0's CREDITS_ALLOCATED matches its partner's count and the
                   model's
ur_link_vc         two TC7 reads from port ``N-1`` to its own window and to
                   slot 0 of the upstream window, then two configuration
                   reads from port 1, then two configuration reads of
                   function 0 from port 0. Each partner holds one completion
                   header credit on the VC of the TC at its link and the
                   default on the other, so exactly one completion of each
                   pair may leave until the credit returns. The TC7 UR
                   completions must leave on VC1 and the TC0 ones on VC0
================== ==========================================================

Unit tests
----------

======== ===================================================================
unit     checks
======== ===================================================================
rx       decode, checks, routing tables, events, credits, against rules
         written in the testbench, and TLPs offered before the port is
         reported up, which must be Receiver Overflows that take no credit
buf      random TLPs through both VCs, cut-through and store-and-forward,
         nullify and errors, stream back-pressure, against a queue model
         with the VC1 queues per TC. Broadcasts with partial and empty
         target sets, a port going down behind a held broadcast head, random
         port changes under broadcasts, and the self pop hold under
         back-to-back accepts on both VCs
ord      ordering against a reference of the ordering table (within a TC on
         VC1), with broadcasts of random target sets (an empty one retired
         unsent), killed heads, self pop holds, and VC1 admission and guard
         band refusals drawn at random. Egress credits are counted per link VC,
         with VC0 heads of every TC at an egress with VC1 enabled and one
         without, and a head eligible without the credits of its link VC is
         an error. A VC1 offer that changes without a pop
         while eligible, or offers a TC not admitted, is an error. Directed:
         a TC6 slot opens with an older TC7 write queued and the TC6 write
         leaves in it, and an older 512-byte TC6 write held by the guard band
         lets a TC5 write of the same slot leave
xbar     grant and accept, back-pressure, parity actions with their counts
         and containments, injections at both crossbar hops, source reset, and
         the matching's throughput with the real arbiter and egress unit.
         Every accept of a stream that waits for its egress (VC0, and VC1
         in the large build) is checked against the matching rule. The
         stream holds at most one earlier TLP, which has started and was
         stored at its grant. The egress's matched beats cover the stream's
         unread beats, unless the egress has nothing matched and its buffer
         free and the stream has at most eight beats left. The egress has at
         most eight beats more to pass than the stream has to read, unless
         the stream has a candidate for no other egress. The testbench sees
         both counts late, so each is bounded on the side that lets the rule
         pass. After the random run and a reset, every idle egress grants
         one stream at once (round robin), and a stream is offered a second
         TLP while it reads an eight-beat one
xbar_tx  the crossbar with the egress units, finite partner credits
         returned on the link VC of each TLP's TC with VC1 disabled on one
         port, a link that goes down and faults on the last hop, with the
         egress units' reports, counts and containments
tas      slot-table commit timing, look-ahead and guard band against a
         reference schedule, one egress with its arbiter against a modelled
         crossbar and link, bursts of four stored VC0 writes to an idle
         egress before a protected slot, a partner with one NPH credit, the
         data credits of one maximum write, or those of one write on VC1 that
         TC7 writes from the VC0 store share with VC1-store writes, and
         weighted round-robin grant shares
pm       idle timing, refusal near a slot on the egress, on a named ingress
         and at a near horizon, the upstream rule, D3hot, port and core
         resets in L1, the registers, and the receive clock enable, checked
         every cycle against rules written in the testbench, and a register
         behind the clock gate model
cfg_msg  the message unit under random errors, INTx, PME_TO_Ack, port
         changes, SERR# changes and back-pressure, and directed cases for the
         INTx swizzle, an undone change and the restarted gather, against a
         reference of owed messages, wire states and answers
cfg_func the ERR_COR, ERR_NONFATAL and ERR_FATAL that two functions send
         for random events under random mask, severity, Device Control and
         SERR# settings, against the specification's table
======== ===================================================================

Verilator runs
--------------

Every top-level test and every unit test also runs under Verilator, which
measures coverage. Each testbench is built once per build in
``build/<build>/vlt``, with line, branch and user coverage, and every test
runs from that binary. ``make coverage`` builds and runs all of them in both
builds with the CI seeds (1 small, 11 large). ``make vlt-test BUILD=small|large
SEED=n TESTS="smoke random"`` runs chosen top-level tests (all if ``TESTS`` is
not given), and ``make vlt-unit`` the unit tests. ``VLT_JOBS`` sets the compile
jobs of the top-level testbench.

Each model is compiled file by file and in parallel. The large build's
top-level model is about 230 MB of C++, most of it the design with its
coverage counters, and the design's files are compiled at ``-O1``, which
takes a quarter of the time of Verilator's own ``-Os``. The test module
becomes one function of about 30 MB, because Verilator inlines every task
call, so that file is compiled at ``-O0``. The model runs on one thread,
because ``--threads 2`` built as slowly and ran eight times slower on our
shared machine.

Every register and every variable without an initializer starts from a random
value drawn from ``SEED``, and the test itself is seeded with ``SEED`` too, so
a failure is repeated by the same command. Each run's log, result and
coverage data go to ``build/<build>/vlt/seed<n>``, and the same summary counts
them against the known-issues list under the names ``vlt.<test>`` and
``vlt.unit.<test>``.

The power test and the RAM corruption tests (``par_ram``,
``egress_ram_header``) find design signals by name through VPI. The
testbench's ``dv/tb/public.vlt`` marks exactly those signals public in the
Verilator build (the word arrays of the RAM models, the first-cell table of
the ingress store and the data-register enables of the power test), so the
same calls work in both simulators and every top-level test runs in both.

These runs differ from the simulator's in the following:

- The first error stops a test, where the simulator counts errors to the end.
- The macro models' unknown read data after a write becomes a random value,
  so an access that reads it is caught only by the scoreboards.
- Verilator accepts the sequence operators ``or``, ``within`` and ``[->n]``
  without checking them. No checker uses them.
- Verilator ignores the scope of ``$assertoff``, so while ``par_ram`` holds a
  corrupted word in an ingress store, every assertion of the design is off,
  not only those of that port's buffer.

Coverage
--------

``make coverage`` merges the data of every Verilator run of a build with
``verilator_coverage`` and writes ``build/<build>/coverage/report.txt``, with
each RTL file's line and branch points and the hits of every cover point, and
``missed.txt`` with the lines of the points never reached. Verilator counts a
line point for each block of statements, including each case item, and a
branch point for each arm of an ``if``. Only files under ``rtl/`` count. The
target is 90 % of the line points and 90 % of the branch points in each
build.

The points of the files in ``dv/coverage/exclusions.tsv`` are left out, each
with its reason there. These are the checkers and their bind files, the
simulation models of the SRAM and register-file macros and the behavioural
model of the clock gate. No line of the synthesized RTL is excluded.

The target fails when a run that passed left no data, when the merged data
is missing or cannot be read, when a run fails that the known-issues list
does not name for the build, when a figure is below 90 % or a cover point is
never hit and the list has no ``coverage`` or ``cover.<point>`` entry for the
build, or when a listed figure or cover point is met or hit.

The cover points are bins of one covergroup (``dv/tb/tb_cover.sv``), sampled
on every clock edge out of reset from the design's own signals. The first
five are the corner cases of the specification. Verilator's
``get_coverage()`` returns 0, so the hits are read from the coverage data.
The ``cover property`` statements of the checkers are reported beside them
for information.

============================ ===================================================
cover point                  event
============================ ===================================================
``swap_straddle``            a slot table swap on an egress while its pins are
                             inside a TLP of 128 dwords of payload
``posted_pass_starved``      a posted TLP dequeued while the non-posted head to
                             the same egress has no older posted TLP left and
                             waits for header credit
``window_rewrite_in_flight`` a write to a bridge's bus numbers, I/O, memory or
                             prefetchable window while its egress buffer holds
                             beats
``l1_before_slot``           a port whose idle time has run out with L1 enabled,
                             held out of L1 by a protected slot
``hdr_err_after_cut``        a header parity error at the crossbar input on a
                             TLP granted before it was stored
``nullify_after_cut``        an ingress TLP nullified after it was linked for
                             cut-through
``bcast_copy``               a broadcast copy dequeued
``contain``                  an ingress port contained after a header error
``flush_ur``                 a UR completion requested for a flushed request
``egress_full``              the crossbar holding a beat because an egress
                             buffer is full
============================ ===================================================

Known-issues list
-----------------

A run that fails, a coverage target that is missed and a cover point that is
never hit can be listed in ``dv/tests/cases/known_issues.list``, one entry a
line, for the build in which it was seen. An entry holds three fields
separated by spaces: the name, the build (``small``, ``large``, or ``both``
when both builds showed it) and the reason, which runs to the end of the
line. Lines that start with ``#`` are comments, and a name may be listed
once for each build.

======================= ===================================================
name                    entry
======================= ===================================================
``top.<test>``          a top-level test in the simulator
``unit.<test>``         a unit test in the simulator
``vlt.<test>``          a top-level test under Verilator
``vlt.unit.<test>``     a unit test under Verilator
``netlist.<test>``      a run of the synthesized netlist
``cover.<point>``       a cover point that the build's Verilator runs never hit
``coverage``            line or branch coverage of the build below 90 %
======================= ===================================================

The summary of ``make test``, ``make vlt-test``, ``make netlist-test`` and
``make coverage`` and the coverage report take the build and read only its
entries. A listed failure or miss does not fail the target. A listed run
that passes, a listed cover point that is hit, a listed figure that meets
its target, a listed cover point that does not exist and an entry that
cannot be read fail it, so that the list cannot go stale.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``, one folder
of results each in ``build/formal``. Every harness resets the unit in its
first cycle, leaves every other input free except for the rules stated
below, and proves the assertions of the bound checkers or the ones written
beside them, at small sizes set through parameters. Only a proof that sby
ends with PASS counts. A failed or undecided proof, or one that passes its
30-minute limit, fails the target.

================ =============== ==================================================== ======================= ========================
harness          unit            property                                             size                    engine and result
================ =============== ==================================================== ======================= ========================
``buf_free``     cps_buf_free    every index is on the free list or held by one user  4 indices, 2 returns,   abc pdr, unbounded
                                 (``cps_buf_free_checker``)                           rewind
``ord_vc``       cps_ord_vc      no request or completion is eligible or dispatched   2 entries, 2 egresses,  abc pdr, unbounded
                                 ahead of an older posted TLP of its TC that it may   no broadcasts
                                 not pass (``cps_ord_pass_checker``)
``xbar_match``   cps_xbar_stream each stream accepts at most one egress, only one     2 streams, small build  abc pdr, unbounded
                                 that granted it, and each egress is accepted by at
                                 most one stream
``tx_credit``    cps_tx_credit   credits sent and not returned never exceed what the  2 pending TLPs          smtbmc, bounded,
                                 partner advertised at link up                                                6 cycles
``ord_tc``       cps_ord_tc      no TLP is offered or dispatched ahead of an older    4 entries, 2 egresses,  abc pdr, unbounded
                                 TLP of its TC that it may not pass: one of its own   2 TCs, 2 IDs, no
                                 class, or a posted one unless RO or IDO allows it    broadcasts
                                 (``cps_ord_tc_checker``), and the checker's other
                                 assertions
``ord_tc_bcast`` cps_ord_tc      the same, and no TLP to a downstream port passes a   2 entries, 2 egresses,  abc pdr, unbounded
                                 broadcast queued before it, nor a broadcast copy a   2 TCs, 2 IDs, 2
                                 posted TLP queued before it                          broadcasts
``xbar_wait``    cps_xbar_stream a declined head is accepted within the bound while   1 stream, 3 egresses,   abc pdr, unbounded
                                 its egress grants it at least once in every          DUE_AGE 1, HOLD_CYCLES
                                 GRANT_GAP cycles and a held queue opens within       6, grant gap 2, drain 2
                                 DRAIN_CYCLES (``cps_xbar_wait_checker``)             (bound 23)
================ =============== ==================================================== ======================= ========================

The whole target took 2 minutes 42 seconds of wall time with four jobs on
our 8-core machine, under a load of about 40 from other work. The longest
proofs start first: ``xbar_match`` took 160 seconds, ``ord_tc_bcast`` 130,
``ord_tc`` 87, ``ord_vc`` 45, ``xbar_wait`` 43, and ``buf_free`` and
``tx_credit`` under 15 each.

The harnesses keep to the units' contracts:

- ``buf_free``: a user pops only while the pick is valid, gives back only
  indices it holds and each at most once a cycle, never marks and rewinds in
  one cycle, and rewinds only while none of the indices popped since the
  mark has come back. The pop of a rewind cycle is kept. The checker asserts
  these rules in simulation, where the ingress store is the user.
- ``ord_vc``: a queue model stands in for the VOQ, each queue in enqueue
  order, and dequeues a head only after it has been eligible. Killed heads and
  broadcasts are left out. Since the VC1 queues are kept per TC, this harness
  covers the VC0 unit only.
- ``ord_tc``: a queue model per egress, class and TC stands in for the VC1
  VOQs, with heads, descriptors and kill marks shown from the cycle after
  the enqueue, pop or nullify, as the buffer shows them. A TLP is sent only
  after the unit has offered it, and a killed head is popped unsent once its
  mark shows. Credits, admission and refusals are free. The checker keeps
  its own record of the TLPs that each entry may not pass, taken from the
  ordering table of the specification: the older ones of its egress, TC and
  class, and the older posted ones of its egress and TC unless it is a
  completion with RO, or it carries IDO and no posted TLP ahead of it has
  its ID. A TLP killed before it is sent leaves the record. For broadcasts
  it counts, for each entry, the broadcasts queued before it that have not
  retired. In ``ord_tc_bcast`` a queue of two broadcasts, each copied to
  every downstream port, sends a copy only after the unit has offered it,
  and a broadcast takes a head entry as any TLP does. Killed broadcasts are
  left out. At 8 entries without broadcasts PDR had not finished after 15
  minutes, and at 4 entries with broadcasts after 10.
- ``xbar_match``: each egress's grant names one stream, as ``cps_xbar`` wires
  them, and the source reset is known a cycle ahead. Since the accept rules
  are registered, the property no longer holds in every state, so k-induction
  fails on unreachable states and PDR proves it instead.
- ``tx_credit``: one accept a cycle, only where the registered report covers
  it after the credits of the accept of the last cycle, and no give-back of
  nullified TLPs. The design charges an accept a cycle after it, so the
  scheduler reserves those credits until the report shows them. The partner
  returns only credits of TLPs it was sent. The harness also asserts that the
  design's counters and report agree with its partner model, counting the
  charge still in the register. With the charge register, the seventh cycle
  alone took over two and a half minutes, so the proof is bounded to 6 cycles
  from reset. That covers the link coming up and three charged accepts after
  the two cycles in which accepts are not charged, enough to overrun a partner
  that advertised one header credit. K-induction at depth 3 did not finish
  within 4 minutes.

- ``xbar_wait``: one ``cps_xbar_stream`` with the lines of
  ``cps_xbar_wait_checker`` for each of three egresses, the same lines that
  ``cps_xbar_checker`` binds for every stream and egress in simulation. The
  grants of the three egresses are free, so they stand for every egress
  arbiter. An egress grants only an eligible head, the head stays eligible
  while it waits, since the bound is stated for a TLP that may leave, and
  the buffer streams only TLPs that the crossbar accepted. The egress state,
  the stream's beats, the input register's takes and cuts and the source
  reset are free. Other streams do not enter, because each egress's grant
  names one stream. The ages are scaled down to keep the proof short, and
  the drain is the checker's formula, ``HOLD_CYCLES - 2 * GRANT_GAP``.

The bound proved is the checker's ``K * (DUE_AGE + HOLD_CYCLES)`` for ``K``
waiting egresses. The proof first found the stream ending a turn in the
cycle in which its age reached ``DUE_AGE + HOLD_CYCLES``, so that each turn
lasted one cycle longer than the formula gives (with three egresses a wait
of 23 cycles where the formula gives 21). The turn now ends one cycle
earlier, and the proof fails on the old line.

The proof also changed the checker in three places, each a rule it had
applied later than the specification states it. A grant gap now counts as
broken when the egress has not granted in GRANT_GAP cycles, where the
checker had let GRANT_GAP + 1 pass. A wait is exempt from the cycle in
which a rule fails, not from the cycle after. A source reset ends a wait
without checking it, since no accept can follow in that cycle.

Mutation testing
----------------

We check the tests by planting one-line faults in the RTL. ``dv/mutants/draw.py``
draws the lines with ``shuf`` from a seed made of the draw's number, taking
the units in turn, with half of each draw in control logic. The table
``dv/mutants/mutants.tsv`` holds every row's file and line, the old and the
new text, the test that must catch it, its build and the result of its last
run. A draw is committed before any of its rows is run. A row leaves the
table only if it does not build or its line is gone, and a later draw only
adds rows, under ids of its own (``D2_01`` onwards for the second).

``make mutants`` applies each row to its own copy of the tree and runs its
test there with the build's CI seed (1 small, 11 large). A row is killed when
that test fails on the copy and passes on the unchanged tree.
``dv/mutants/ci.list`` names the units and rows that CI runs. A unit's rows
join it once the unit's own tests pass, and CI fails when one of them
survives.

A row that survives gets a new test, or a proof that it is equivalent to the
design (``dv/mutants/prove.py``, with a miter under sby or with eqy), or a
waiver with its reason in ``dv/mutants/waivers.tsv``. At most two rows may be
waived, and ``make mutants`` refuses a third.

The scheduler and crossbar rewrites removed the lines of D1_13, D1_20 and
D1_28, and the VC1 queues per TC removed that of D1_12, so those rows left
the table. The third draw (``D3_01`` to ``D3_04``, two in control logic)
brought it back to 30 rows. ``make mutants`` on this tree kills 26 rows
(D3_02 by ``flush_stall``, D3_04 by ``sched_tc_guard`` and D3_01 by
``sched_guard_stored``, which the tests drawn for them do not catch), and
every killed row is in CI. D1_09, once proved equivalent, is now killed by
``unit.rx``, where the mutant logs a TLP that overruns its credits as
malformed instead of as a Receiver Overflow. Four survive. Two are waived and two are proved equivalent:

====== ================== ====================================================
row    outcome            reason
====== ================== ====================================================
D1_27  proved equivalent  PDR on the mutant copy of ``cps_buf_stream``, small
                          build: the sequencer and the TLP free, the only
                          readers of a slot's release flag, read it only
                          after a pop has written it since the last reset
D2_03  proved equivalent  eqy on every single-port RAM of each build, as the
                          line serves only RAMs deeper than one macro row,
                          which neither build has
D1_08  waived             the line only changes an elaboration check that
                          both builds pass either way
D1_30  waived             a reset value of the routing copy that no request
                          can read
====== ================== ====================================================

The D1_27 proof no longer compares the two copies, whose data
paths kept PDR from finishing. It shows on the mutant alone that no read of
a release flag comes before a write since reset, so the flag's reset value
never reaches an output or another register.

D3_01 changes when a TLP is granted, not whether the schedule holds. The
scheduler's copy of each read stream then takes every TLP the stream holds
as not stored at its grant, so while the stream holds any TLP the guard band
gives each candidate of that ingress and VC a stream term of at least
``W = floor(GUARD_WINDOW * LINK_RATE / 256)``. A candidate that fits before
the next protected slot by the specified terms, but not with ``W``, waits
until the stream is empty, and a TLP of another ingress can take its place.
The case below shows this at the pins. It is the test
``sched_guard_stored``, which runs the same ports and sizes in both builds:

- Setup: VC1 enabled on ports 0, 2 and 3, with TC 1 mapped to VC1. Egress
  2 runs a schedule with ENABLE set, GUARD_WINDOW of 1000 ns (``W`` is 7,875
  bytes small and 15,750 large at the reset LINK_RATE) and a table of two
  entries: a protected slot of 2000 ns naming ingress 3 and TC 7, which no
  TLP uses, then a shared slot of 400 ns.
- Stimulus: during a protected slot of egress 2, port 0 sends a 4-byte VC1
  TC1 memory write G to port 2 and port 1 sends a 4-byte VC0 memory write H
  to port 2. Both wait for the slot to end. Port 0 has also sent a 512-byte
  VC1 TC1 memory write V to port 3, which waits fully stored because port
  3's partner shows no VC1 posted data credit. The partner then raises that
  credit so that V is accepted 20 to 40 ns before the protected slot ends.
  V's beats (33 small, 17 large) are then still leaving port 0's VC1 read
  stream when the guard time first passes the slot's end.
- Required: at port 2's TX pins G starts before H, and both start before the
  next protected slot. In the shared slot VC1 goes before VC0, and G may be
  granted as soon as no slot covers the guard time. Its term ``A`` is the
  stream term, at most 67 beats (1,072 bytes) small and 34 beats (1,088
  bytes) large with V stored at its grant, and G needs that plus 24 bytes
  against 3,118 bytes small and 6,237 large of link time to the next slot.
  H, granted behind G, waits for it at the egress.
- The mutant holds G until V has left the stream, because it needs ``W``
  before the next slot, so H is granted first and starts first.

The accept itself is not seen at the pins. It lies within the six cycles
before V's first beat at port 3, so the test measures the lag from the
credit to that beat in a first round, then places the beat 23 to 27 ns
before the slot's end, and fails a round whose beat does not bound the
accept inside the 20 to 40 ns. The unchanged tree passes in both builds
(G about 37 ns after the slot's end small and 7 ns large, H one cycle
later). With D3_01 applied to a copy and the row run against this test, H
starts 2 ns after the slot's end and G 9 to 43 ns, so every round after
the first fails in both builds. The mutant table runs the row against
this test.

The order of G and H rests on the specification's rule that unnamed VC1
TLPs go before VC0 in shared time. The specification does not say whether
an egress may grant VC0 while the stream of its VC1 candidate declines the
grant, and it promises no start within the first shared slot, only the
bounded wait. What the schedule itself requires is that neither G nor H has
a beat in either protected slot, which the test and the model both check.

Row D1_05 (crossbar stream) is killed by the round-robin case of the
crossbar unit test. D1_21 (AER severity) is killed by ``cfg_func``, which passes on the
unchanged tree, so it runs that test instead of ``cfg_strobes``. D1_25 sits on
the write mask of the 64-word register file. After the RAM wrappers grew, the
nearest copy of its text was the 32-word file's mask, and the row was run
there in the large build. It now names its drawn line again, is killed by
``unit.buf`` in both builds, and runs in the small build like the other rows.

Models
------

``make model`` runs the Murphi models of the ordering protocol and of the
dispatch pipeline (see the ordering model notes). They run outside CI.

Planned
-------

These cases are not yet tests. Each becomes a top-level test when the part
it needs lands.

- A cancel in the cycle of the swap (review R6).
- Parity injection at each hop, header and payload, first and later beat; a
  header error after cut-through has begun; containment and release.
- Every AER error with its header log; error messages; INTx collapse;
  PME_Turn_Off and PME_TO_Ack. The two ``cfg`` unit tests cover the
  message unit and the reporting rules, but nothing checks these messages at
  the pins yet.
- A header corrupted in the egress buffer's register file. The TLP must be
  dropped or nullified and give back exactly the credits it consumed, so the
  partner's limits are neither leaked nor overrun. The test needs the
  register file's instance and word layout, which the microarchitecture
  notes do not give yet.
- L1 refused because the look-ahead's horizon lies within the L1 window.
- Reads from a port whose partner holds ``tx_ready`` low and from a second
  port, all taken into the egress buffer of a third port before its link
  goes down. With at most four reads of the stalled port ahead of them in
  that buffer, the second port's UR completions must arrive while the
  stalled port's wait. With more, they may wait, as the specification
  allows for up to 16 TLPs.
- A lane parity error in the header of a request in an ingress buffer's UR
  set. No UR completion may leave for it, and its credits must return.
- A flushed egress in the ``buf`` unit test: non-posted heads of the egress
  move to the UR set once stored, are handed over one at a time and return
  their credits only after the handover, while posted TLPs and completions
  to the egress are still offered.
