Design review
=============

The architecture was reviewed before any design work by reviewers who had no
part in it. Each of them worked concrete cases through the plan, one kind of
fault each: ordinary operation, limits, errors and mode changes, and the
budgets. A second review of the plan added the cases R1 to R6. Each row below
is a case that held against the plan, the fix that went into it, and the test
or run that covers it. Tests are named as in the test plan; model runs are
those of ``make model``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - An egress with one NPH credit grants read A, and grants read B against
       the same credit in the next cycle, before A's accept has consumed it.
       Both leave and the partner's credit is overrun. Waiting for each
       accept instead halves the grant rate.
     - high
     - Credits are checked at the grant against what the egress reports less
       the grant still in flight, and consumed at the accept.
     - ``credit_race``; pipeline model
   * - DR2
     - With descriptors in the head store, every dispatch needed a second read
       for the successor's descriptor, and two single-port banks left an
       arriving TLP nowhere to go. A TLP is lost or header-only throughput
       halves.
     - high
     - Head store in 1R1W register files, descriptors and VOQ links in flops.
     - ``header_flood``
   * - DR3
     - P1, NP1 (stamp 1), P2. P1 leaves, NP1 lacks credit and P2 passes it. An
       equality test on the stamp then never holds again and NP1 hangs.
     - high
     - Modular "reached or passed" test, made sticky per queued entry (see R1).
     - ``posted_pass``; message model
   * - DR4
     - A broadcast copy made by the local port is unordered with the posted
       writes around it on the upstream port, so posted passes posted.
     - high
     - Broadcasts stay in one upstream ingress entry, ordered against each
       downstream port's posted traffic in both directions.
     - ``broadcast``; message model
   * - DR5
     - One ingress read stream shared by both VCs holds a VC1 TLP for its slot
       behind an 18-cycle VC0 write to another egress.
     - high
     - One read stream per VC per ingress. Simultaneous protected slots must
       not name the same ingress and TC.
     - ``sched_cross``
   * - DR6
     - A cut-through TLP is freed and its credits returned before its eop
       arrives with nullify. The partner replays it on the same credits and a
       later legal TLP overflows the buffer.
     - high
     - Credits return only once the eop has arrived without nullify.
     - ``nullify``
   * - DR7
     - A write whose eop comes early leaves a cut-through reader waiting for a
       beat that never comes. One whose eop comes late writes cells that no
       credit paid for.
     - high
     - The receive path counts dwords against Length, stops writing there and
       ends the TLP in error. The reader ends it nullified.
     - ``length_error``
   * - DR8
     - The guard band timed a TLP at the egress rate from the grant, so a
       cut-through TLP from a slower ingress, or one behind a long TLP on the
       wire, ends inside the protected slot.
     - high
     - The allowance counts from the egress backlog's end and the pipeline.
       Near a protected slot only fully stored TLPs start.
     - ``sched_slow_ingress``
   * - DR9
     - The idle timer expires just outside the exit latency of a slot, and a
       slot on another egress naming the port as ingress is not considered.
     - high
     - L1 is refused or left when such a slot starts within entry plus exit
       time.
     - ``l1_slot``; power management unit test
   * - DR10
     - A commit whose start is a few nanoseconds after the write opens a
       protected slot behind a long VC0 write already started.
     - medium
     - Commits with less than a minimum lead are rejected with a status bit.
     - ``sched_lead``, ``sched_commit``
   * - DR11
     - The latency table wrote beat 0 before its descriptor, parity and header
       rewrite existed, with no write mask to add them later.
     - low
     - Head store written once everything is final. First beat out by T+12.
     - ``latency``
   * - DR12
     - Two stored 512-byte VC0 writes become eligible 26 cycles before a
       protected slot with the egress buffer empty. The first is granted
       against a backlog of zero and, while it is still being accepted, so
       is the second, which then ends inside the slot.
     - high
     - The guard band's backlog counts the egress buffer and every TLP
       matched or granted and not yet declined, added at the grant.
     - ``sched_backlog``; schedule unit test (egress case)
   * - DR13
     - Reads wait in a stalled egress buffer when the link goes down. They
       are emptied with the buffer and never completed.
     - high
     - Every non-posted request that the egress discards while its port is
       down becomes a UR record in entries of its own in the local sink.
     - ``flush_stall``, ``flush_cfg_wait``
   * - DR14
     - A 512-byte write accepted behind another TLP leaves after its egress
       went down and came back, uncounted against the partner's new limits.
     - high
     - A port is reported up only once nothing is queued or unfinished for
       it. The egress sinks while the port is not reported up, and no credit
       give-back crosses a link-up.
     - ``flush_accepted``, ``flush_return``
   * - DR15
     - A buffered write's Length flips in the egress buffer RAM. The last-hop
       check drops it and gives back credits computed from the corrupt
       header.
     - medium
     - Give-back comes from a record of what the accept consumed, kept in
       flops beside the buffer.
     - ``egress_ram_header``; the egress checker compares every give-back
       with its record in every test

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A read starved of credit, passed by more posted writes than half the
       stamp counter's range, reads as "not yet reached" again and stays
       blocked after the credit arrives.
     - high
     - A sticky reached bit per queued NP and Cpl entry, set when the
       dispatch counter equals its stamp.
     - ``posted_pass``; message model
   * - R2
     - A nullified cut-through TLP still holds its head entry and cells while
       the partner reuses its credits at once, so the next legal TLP finds no
       space and is discarded as an overflow.
     - high
     - Spare head entries and cells per VC that are never advertised. A TLP
       starts before its eop only while a spare is free.
     - ``nullify``
   * - R3
     - An upstream link drop or a core reset clears the consumed and allocated
       counters of downstream links that stay up, so the switch either stops
       sending or overruns the partner.
     - high
     - ``link_rst_req`` per port, raised by a core reset, an upstream hot
       reset and Secondary Bus Reset, and held until the link reports down.
     - ``resets``, ``reset_each``
   * - R4
     - The guard band ignores a busy ingress read stream, so a TLP reaches the
       egress late and overruns a protected slot.
     - high
     - The ingress stream's busy time is part of the guard band's start time.
     - ``sched_cross``, ``sched_slow_ingress``
   * - R5
     - Two TCs share one VC1 queue, so a TLP of one TC waits behind another TC
       while its own slot passes.
     - high
     - VC1 queues and their posted order kept per TC. Each egress's schedule
       gives the ordering units its admission per ingress and TC and its
       guard band refusals, each (egress, class) offers its oldest eligible
       TC head, a held head gives way to the next, and an offer that changes
       without a pop is masked for a cycle.
     - unit ``ord`` (slot and refusal cases), ``schedule``
   * - R6
     - Staging a new schedule while a commit is pending swaps in a table that
       is partly old and partly new.
     - medium
     - Shadow writes are refused while a commit is pending, and a cancel write
       withdraws the commit.
     - ``sched_commit``

Review of the matching and flush as built
-----------------------------------------

The crossbar as built takes a grant at a stream only from an egress that
will be free within ``STREAM_WAIT`` beats of the stream, where the plan let a
stream take any egress with buffer room, because the plan's rule measured
lower throughput. This change and the link-down flush were reviewed by one
reviewer who had no part in them, from the requirements and the changed
notes only. Rows marked open are in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - The egress's wait for a stream is counted in beats, not link time. A
       stream cutting through from a slow ingress finishes later than the
       egress buffer lasts, so the link idles about 12 cycles that the guard
       band's backlog counted as busy, and a VC0 TLP behind it can run into
       a protected slot.
     - high
     - Fixed. A stream accepts behind its current TLP only when that TLP
       was whole in the ingress buffer at its grant. The guard band already
       counts a TLP that was not, so it needs no change.
     - ``m1_slow_cut``; ``sched_slow_ingress`` passes with its pacing
   * - M2
     - A source slice reset by ``link_rst_req`` alone leaves a cut-through
       TLP of that source unended at its egress.
     - high
     - The crossbar takes every source's slice reset and ends a started TLP
       of that source with an abort beat, and an accepted one not yet
       started as a lone abort beat, so no fix was needed in the design. The
       reviewer did not have that contract.
     - ``reset_each``, ``resets``; not swept over every beat
   * - M3
     - A port is never reported up while TLPs to it keep arriving, because
       each keeps the queues non-empty.
     - high
     - No fault. A TLP routed to a port that is not reported up is discarded
       or completed at the route stage and never queued.
     - ``flush_return``
   * - M4
     - The credit gate does not subtract the grant in flight, so two grants
       on consecutive cycles share the last header credit.
     - medium
     - No fault in the design. The arbiter subtracts the grant in flight
       from the header count and the data credits. The notes now say so.
     - ``credit_race``, ``header_flood``
   * - M5
     - A downed egress waits at its input to hand a flushed read to full UR
       record entries, which drain only through the local source, whose one
       unstarted TLP is queued at that egress behind the read.
     - medium
     - Fixed. Every accepted TLP enters the egress buffer, also at a down
       port, and requests are handed over only at its output, so the
       crossbar is never held there. A UR record whose port is not reported
       up is popped without an offer.
     - ``m5_flush_ur``
   * - M6
     - Raw and reported link state are not told apart, so a short link flap
       leaves buffered TLPs neither sent nor sunk, or a queued write waits
       for credits a new partner never gives.
     - medium
     - No fault in the design. The egress sinks on the reported state and
       restarts CREDITS_CONSUMED at report-up.
     - ``flush_return``, ``flush_accepted``, ``tx_stall``
   * - M7
     - A stream that is idle whenever its only egress grants declines each
       grant while that egress is more than ``STREAM_WAIT`` beats from free,
       and others take the window, so it can starve.
     - medium
     - Fixed for a stream with one destination. A stream that has no
       eligible head for any other egress takes its egress's grant however
       far that egress is from free. A stream with heads for several
       egresses can still lose one egress to others at every turn, because
       the bit that would bound this lowered throughput (R-M7-1).
     - ``m7_idle_stream`` for a stream with one destination; ``wrr``
       covers saturating streams only
   * - M8
     - A stream whose next egress is idle may only accept once its own queue
       is empty, so one ingress spreading TLPs over idle egresses pays the
       accept-to-mux latency per TLP.
     - medium
     - Fixed. A stream whose started TLP has at most ``STREAM_WAIT``
       beats left accepts ahead into an egress that has nothing matched and
       its whole buffer free. A stream also accepts behind a one-beat front
       that was stored at its grant, so one-beat TLPs go at one a cycle,
       back to back with longer ones.
     - ``m8_spread`` measures the rate; ``throughput`` loads every ingress;
       unit ``xbar`` (one-beat TLPs back to back)

Review of the fixes for M1, M5, M7 and M8
-----------------------------------------

The plan for these fixes was reviewed by one reviewer who had no part in it,
from the requirements, the architecture and this review. We built the plan
with the findings below folded in.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-M5-1
     - A record to a port that is up but takes no TLPs, with its function in
       D3hot and its link in L1, heads the record queue for good. The
       records behind it never leave, and the down port is never reported
       up again.
     - medium
     - No fault in the design. The switch sends its own completions
       whatever the power state of the port, so that egress grants the
       record, and the offer counts as traffic there, so its link leaves L1.
       A record to a port whose partner holds ``tx_ready`` low does hold the
       records behind it until that TX moves, as the notes now say.
     - not covered at the pins
   * - R-M5-2
     - A record whose port drops while a grant of it is in flight is popped
       by the down rule, and the accept of that grant then pops the next
       record, whose requester never gets its completion.
     - medium
     - Fixed. A record whose port is not reported up is no longer offered,
       and it is popped without an accept only when no offer of it from
       the two cycles before can still be granted or accepted. The
       configuration checker asserts both.
     - assertions in every test; no pin-level sweep around the grant
   * - R-M5-3
     - A UR completion crosses its requester's own link reset when the
       request waits in a down egress's buffer while the requester's link
       goes down and retrains.
     - low
     - Fixed. A request whose ingress link went down is never handed over,
       from the buffer or the output register. A handover waiting on
       ``ur_req`` and a record both keep their requester's port from being
       reported up, and a record for a port not reported up is popped
       without a completion. The interface specification states the
       outcome.
     - not covered at the pins
   * - R-M5-4
     - A flushed read whose header is corrupted in the egress buffer makes
       a UR record, so a completion goes to the wrong requester or tag.
     - low
     - No change needed. The handover is made from the output register,
       after the last-hop check. A header error drops the TLP before it
       reaches that register and a later error nullifies it, so neither
       makes a record.
     - not covered at the pins
   * - R-M7-1
     - The planned ``passed`` bit is active under saturation, so a stream
       waits for an egress on every second timeliness decline and takes
       fewer grants from others.
     - medium
     - Fixed by ageing instead of counting declines, which cost 6 to 9
       points of ``throughput``. A stream ages one declined egress at a
       time in round robin. After 512 cycles that egress is due: it goes
       first and the stream takes no other egress until it is served. The
       specification states the resulting bound (9,216 cycles large, 5,120
       small), and the crossbar checker asserts it.
     - ``bounded_wait``; unit ``xbar`` (an egress whose grants always meet
       another's); ``throughput``

Review of the timing plan
-------------------------

The plan to pipeline the design for the slow corner was reviewed by one
reviewer who had no part in it, from the requirements, the architecture and
the plan only. Parts of the plan that were not built in this change are
marked open, with what they need when they are built.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-T1
     - With the grant in flight taken out of the gate and the winner's end
       registered relative to the base, the third of four back-to-back
       stored VC0 writes to an idle egress is judged against a bound that
       misses the grant of two cycles before, so the fourth ends about one
       link time inside a protected slot.
     - high
     - The grant in flight is out of the gate's bound. The egress bound is
       registered from the backlog of its cycle plus the grant accepted in
       it, so the grant of two cycles before is always in it. The arbiter
       registers the winner's start on its stream with the grant, and the
       gate compares the candidate's bytes plus the flight's link time with
       the allowance less the bound and less that start. The checker asserts
       that the bound covers the egress buffer as ``cps_tx`` counts it and
       every grant not declined.
     - ``tas`` unit test (bursts of four stored VC0 writes before a slot),
       ``schedule``, ``sched_backlog``
   * - R-T2
     - A per-stream budget precomputed from the stream's registers misses a
       grant accepted by another egress in the cycle before, so a stored
       write queued behind it ends inside the slot.
     - high
     - The per-stream term is the stream's registered busy time plus the
       beats of every grant that an egress shows to that stream in the cycle,
       since the crossbar may accept one of them in it. A shown grant whose
       tail is not stored counts the window.
     - ``sched_cross``, ``schedule``, ``tas`` unit test
   * - R-T3
     - A registered candidate descriptor outlives a head removed without a
       grant (killed, flushed or contained), so a grant reserves credits and
       link time for one TLP and the stream sends another.
     - high
     - Every head removal in the buffer is a pop reported on the queue
       interface (an accept, a killed head's own pop or a broadcast's last
       copy), and every pop clears the next eligibility. A flushed egress
       still drains its queues through grants, and containment does not
       remove heads in these units yet. The descriptor is therefore
       registered with the eligibility and no accept-side compare is added.
       The checker asserts that an eligible candidate shows its live head's
       descriptor, so a later removal path that skips the pop report fails.
     - ``ord`` unit test, ``order_killed_head``, ``random``, ``resets``
   * - R-T4
     - A registered cell free separates a cut-through read's free from the
       nullify settle, so a cell's credit is returned that the TLP never
       consumed.
     - high
     - Credits come back per TLP at its free, once its end is known, not per
       cell, and a rewind involves no stream free. Only the cell free is
       registered. The credits still return in the free cycle, and the
       receive unit's two credit registers keep them from the pins until the
       cell is on the list. The spare of a cut-through TLP is counted a
       cycle later, with its cell. The checker asserts that a cell in the
       register is on no list and that no cell is taken from an empty list.
     - ``buf`` unit test (worst packing, spares a cycle after the free),
       ``nullify``, ``header_flood``, ``credit_race``
   * - R-T5
     - A fixed hold-back of two grants in the credit pool hangs an egress
       whose partner advertises one NPH or one maximum write of data.
     - medium
     - The charge is registered in ``cps_tx``. The arbiter reserves the
       grant in flight and each accept until its charge shows in the report,
       and releases it in that cycle, with no fixed hold-back. The checker
       asserts that what is reserved fits the report.
     - ``tas`` unit test (one NPH credit, the data credits of one maximum
       write), ``xbar_tx``, ``credit_race``
   * - R-T6
     - A registered receive consume lets the overflow check take a second
       header-only TLP against one header credit.
     - medium
     - Does not arise, because the receive consume is not registered. Only
       the buffer's returns are registered at the receive unit's boundary,
       which delays no credit and leaves the overflow check as it was. If
       the consume is registered later, the check must add the consume
       still held in the register.
     - ``credit_race``
   * - R-T7
     - The plan ages the crossbar's heuristics and adds a cycle to every
       decline, and wins no throughput back.
     - high
     - The crossbar stream and the accept register were not changed, and
       the changes made here leave every decision cycle-exact or
       conservative. Throughput is unchanged: 90.1 % large and 87.5 % small
       against 90 %, and the small build's miss stays a known issue.
     - ``throughput`` (large seed 11, small seed 1)
   * - R-T8
     - The lead check, the guard and the L1 refusal see the time or a
       committed table a cycle or more later than the specification's
       figures allow.
     - low
     - The power unit keeps its leave bound an absolute time compared with
       the current time, and its start comparison is made a cycle ahead
       with the same result. The pin register's cycle is in 2 ns more of L1
       margin. The guard's products were split inside their stages, so no
       stage was added to the look-ahead or the guard. The lead check was
       not split and still uses the specification's write time, so
       MIN_LEAD stays as specified.
     - ``pm`` unit test, ``l1_slot``, ``sched_lead``, ``sched_commit``

Review of the closure plan
--------------------------

The plan for closure (cell bookkeeping out of flop arrays, VC1 queues per
TC, one-beat TLPs at one a cycle, a bound on every wait in the matching,
flush isolation, the steady-state throughput figure and the clock gate
cell) was reviewed by one reviewer who had no part in it, from the
requirements and the changed plan. The plan as reviewed also moved the
descriptors and VOQ links into register files, and DR18 showed what that
costs, so they stay in flops.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR16
     - Ingress 1's VC0 stream starts a 17-beat write to egress 5. A cycle
       later egress 3, idle, grants a stored one-beat read from ingress 1
       as clear of a protected slot 11 cycles ahead. The stream takes it
       while still sending, the read leaves about 20 cycles later, and the
       slot's VC1 TLP leaves about 10 cycles late.
     - high
     - No change. The guard band already starts a candidate at the latest
       of the egress backlog's end, the time its ingress stream is free and
       now plus the pipeline (R4).
     - ``dr16_stream_busy``
   * - DR17
     - Egress 3's slot admits ingress 1 with TCs 5 and 6. Its TC6 head is
       an older 512-byte write that the guard band refuses, and an offer of
       only the oldest admitted head keeps the TC5 write that fits out of
       its slot. An offer that changes at a slot boundary without a
       dispatch keeps the registered eligibility of the head before it.
     - high
     - Eligibility per TC head covers ordering, credits and admission per
       ingress and TC. The offer is the oldest eligible head and gives way
       to the next after a guard-band refusal, a changed offer is masked
       for a cycle, and the grant carries the TC whose queue the accept
       pops.
     - ``sched_tc_guard``, ``sched_tc_slots``, unit ``ord`` (refusal case and
       the check of the masked cycle)
   * - DR18
     - With descriptors and next links in a 1R1W register file, a
       two-entry VOQ that gains and loses a TLP in one cycle reads
       ``next[tail]`` as the enqueue writes it and takes the old value, so
       a freed entry is sent or a TLP is lost. The read after each pop also
       holds one VOQ to a TLP every three or four cycles.
     - high
     - Descriptors and VOQ next links stay in flops (64 entries on VC0).
       Only the 256-entry cell bookkeeping leaves the flop arrays.
     - ``header_flood`` (one header-only TLP a cycle per class), unit ``buf``
   * - DR19
     - A free chain in a register file holds one cell. The writer takes it
       and reads its link while the stream splices a finished TLP onto it
       in the same cycle, so the free head goes stale and the spliced cells
       leak. A flush discard and a stream end in one cycle need two splices
       against one write port. Every lost splice leaves fewer cells than
       the credits count, until a legal TLP overflows the store.
     - high
     - No bookkeeping array has more than one write port. The free head entries
       and cells are bitmaps with a registered pick of the lowest free index,
       so any number of frees can land in one cycle, and the links stay a flop
       array with one write port and no reset. The register-file hazards do not
       arise.
     - unit ``buf`` (last free cell taken as a TLP is freed, three frees in one
       cycle, cell conservation every cycle), the buffer checker's ownership
       shadow, proof ``buf_free``
   * - DR20
     - Port 4 goes down while port 2's partner reads from it and holds
       ``tx_ready`` low. Every flushed read becomes a UR record for port 2
       and returns its NPH credit, so the partner sends more and the
       records overflow. The flush then stops on port 4's queue and port 4
       is never reported up.
     - medium
     - A flushed request leaves the down port's queue for the UR set of its
       own ingress and keeps its head entry and NPH credit there until its
       requester port has a free record in the local sink. The sink keeps
       the records per requester port, and the local source offers each
       port's records at that port's egress. A request already in the down
       port's egress buffer still goes through ``cps_tx``, in buffer order.
     - ``flush_backlog``, ``flush_isolate``

Review of the link VC and link-up changes
-----------------------------------------

Two changes to the plan were reviewed by one reviewer who had no part in
them, from the requirements, the architecture and the changed plan. The
first puts every TLP on the link VC of its TC at its egress port, where the
plan had kept the VC that a TLP arrived on. The second lets a port take
TLPs only once it is reported up, so that the completions of what it
receives are never flushed. We built both with the findings below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-A1
     - TC7 maps to VC1, and port 3 has VC1 disabled. Port 3 queues a TC7
       write W1 and then TC0 writes and a completion for port 1, whose
       VC1 credits port 2's VC1 writes keep taking, since the scheduler
       serves VC1 stores first. W1 waits for VC1 credits at the head of
       port 3's VC0 queue, and the TC0 TLPs behind it wait with it while
       port 1's VC0 credits are free.
     - high
     - Not fixed. Queues and posted counters split by link VC would end
       the wait, at twice the VC0 queues and ordering counters. The
       interface specification states the wait and asks for VC1 on every
       port that carries TCs mapped to VC1. Listed as a known issue.
     - ``vc_link_map`` (VC1 credits of a VC0 store, no contention case)
   * - R-A2
     - A vendor-defined broadcast with TC5 from port 0, which has VC1
       disabled, goes to port 1 with VC1 and port 2 without. One link VC
       bit in the descriptor is wrong for one of the copies, and credits
       leak again.
     - medium
     - The link VC is derived at each egress from the TC, for every copy,
       and is not carried in the descriptor.
     - ``bcast_link_vc``
   * - R-A3
     - Software maps TC0 to VC1. Configuration completions, the switch's
       messages and TC0 broadcasts are charged to VC1, while the partner
       counts TC0 on VC0.
     - low
     - No fault in the design. TC_VC1 bit 0 reads 0 and ignores writes.
     - ``vc_link_map`` (TC_VC1 written with bit 0 set, then TC0 writes held
       on VC0 credits)
   * - R-A4
     - A TC7 request is completed by the switch with UR. The local port has
       no VC1 enable, so its link VC is undefined, and its TLPs have no
       store VC for the scheduler.
     - low
     - The local port counts as a port without VC1 for its store, and the
       scheduler serves its TLPs as VC0 traffic. Its completions leave on
       the link VC of their TC at the port they go to.
     - ``ur_link_vc``
   * - R-B1
     - The data link layer needs the receiver's credits to initialise flow
       control, while the switch raises ``rx_fc_valid`` only with the up
       report, 10 cycles after ``link_state`` leaves 0. A core reset
       with links up re-advertises credits that the partner does not
       restart.
     - high
     - The interface specification states the data link layer's side:
       ``link_state`` leaves 0 when flow control initialisation starts,
       InitFC waits for ``rx_fc_valid``, and ``rx_fc_valid`` falls only
       with the slice reset, which a core reset brings through
       ``link_rst_req``.
     - ``resets``, ``reset_each``, ``pm_resets`` (``rx_fc_valid`` exactly
       10 cycles after ``link_state`` leaves 0, and a TLP taken in its
       first cycle)
   * - R-B2
     - A read from port p waits in port q's egress buffer when p's link
       bounces for a cycle or two and p is reported up again. q then goes
       down, and its flush sends the read's UR completion to p's new link,
       where a new read with the same tag completes with UR.
     - high
     - Fixed. Requests in an egress buffer from a port that is not
       reported up are marked so that a flush drops them without a
       completion, for the whole time until the port is reported up, not
       only while its link is down.
     - ``flush_tag_reuse``
   * - R-B3
     - A port's drained run restarts with every TLP queued for it, so a
       steady stream routed to a port that is not reported up would keep
       it from coming up.
     - high
     - No fault for unicast TLPs, which are discarded or completed with UR
       at the route stage and never queued for such a port. Broadcasts
       queued a copy for every downstream port whatever its report, and
       now go only to the ports reported up in their route stage (see the
       review of the broadcast target change below).
     - ``bcast_link_return``

Review of the broadcast target change
-------------------------------------

The copies of a broadcast went to every downstream port, and a copy for a
port that was not reported up counted as held for it until its egress had
sunk it. A broadcast every 17 cycles or more often so kept a returning port
from ever being reported up. The changed plan takes each broadcast's
targets from the ports reported up in its route stage, keeps them per head
entry of the upstream port's buffer, loads the head's pending copies from
them and lets the buffer pop a broadcast with no target itself. One
reviewer who had no part in it checked it against the requirements, and we
built it with the fixes below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-C1
     - Port 2 withholds posted credits, so broadcast B0 waits there with
       B1, which targets port 1, linked behind it. Port 1's link goes
       down for 30 cycles. Either B1 does not count as held for port 1,
       which is then reported up and later gets B1's copy on its new
       link, or it counts for every port while the list is not empty,
       which brings the hang back whenever an egress is backlogged.
     - high
     - Fixed. A port's bit is cleared in every stored target set, and in
       the target set of a broadcast being received, in every cycle in
       which it is not reported up. The head's pending copy is still sunk
       at the egress, since a grant for it may be on its way, and holds
       the report until it has gone.
     - ``bcast_stalled_flap``, ``unit.buf``
   * - R-C2
     - A PME_Turn_Off whose route stage falls after a port's report rose,
       while its last beat at the pins came before it. The port gets a
       copy and is not waited for, so the PME_TO_Ack may go upstream while
       the copy is on its way.
     - low
     - No change. The interface specification waits for the ports
       reported up when the last beat is at the pins and lets a TLP within
       4 cycles of a change of report be routed either way. The port's
       own PME_TO_Ack then ends in the switch.
     - ``pme_turn_off_edge``
   * - R-C3
     - A broadcast with no target waits at the head of its list for a
       cycle without an accepted pop on its VC, as a killed head does. A
       steady run of one-beat TLPs from port 0 accepted one a cycle holds
       it, and every broadcast behind it, for as long as the run lasts.
     - low
     - Fixed for every self-pop. One that has waited 8 cycles behind
       accepted pops raises a hold to the ordering unit, which then
       offers nothing new on that VC until the pop has gone.
     - ``unit.buf``, ``unit.ord``
   * - R-C4
     - The planned test with every downstream port down checks an order
       that cannot break, since every posted TLP from port 0 is discarded
       at its route stage then.
     - low
     - The test keeps one port up and brings another back after the
       broadcasts' route stages, and checks the order of what reaches
       each.
     - ``bcast_all_down``
   * - R-C5
     - Broadcasts every 17 cycles put one exactly on the report of a port
       whose link came back, inside the window in which either outcome is
       allowed, so a fixed expectation for it is wrong.
     - low
     - The tests expect copies only of broadcasts outside the window and
       leave the rest to the reference model.
     - ``bcast_link_return``, ``bcast_flap_random``
   * - R-C6
     - The target registers would sit in every port's buffer, while only
       the upstream port receives broadcasts.
     - low
     - Built for the upstream port only.
     - ``make lint``, ``make elab``

Review of the self pop timing change
------------------------------------

The broadcast target change put the pop of a broadcast with no target and
the pop hold on the worst path of the small build, from the ingress store's
entry state through the killed head search into the offer of the VC1
ordering unit. The changed plan decides that pop a cycle ahead from
registered state and lets it mask the search, names the popped list in the
search itself, and clears the held eligibility in the ordering units as the
reset does. A second change keeps the dequeue report out of the VC1
ordering unit's search for the oldest eligible TC head. Each change was
checked against the requirements by one reviewer who had no part in it,
and we built them with the fixes below (R-D1 to R-D3 for the first, R-D4
to R-D6 for the second).

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-D1
     - With the drop ahead of every killed head, a killed head on port 0's
       VC0 waits behind accepts until the hold rises. A port goes down and
       leaves the broadcast head and several behind it with no target.
       Each drop takes the first free cycle and the walker after it, so the
       killed head waits for every one of them, past the hold's bound, and
       with broadcasts arriving it waits without a bound.
     - medium
     - Fixed. The drop is registered only when no killed head or flushed
       request waited in the cycle before. It can take only the cycle in
       which such a head first becomes a candidate, so that head waits for
       at most one broadcast's walk.
     - No test of its own yet. The checker bounds the wait under the pop
       hold in every test.
   * - R-D2
     - The plan said that a killed head meeting a drop waits one more cycle.
       It also waits for the walker to free the broadcast's cells, so a
       credit return timed from that claim would be early.
     - low
     - The microarchitecture notes give the wait as one broadcast's walk.
       The interface specification gives no cycle for a credit return, so
       it is unchanged.
     - No test of its own yet.
   * - R-D3
     - A synchronous reset while a broadcast with no target is droppable
       would leave the registered decision set, so an empty list would be
       popped after the reset and its cells freed twice.
     - low
     - No change. The decision register is reset with the lists. The
       plan as reviewed did not show its reset.
     - No test of its own yet.
   * - R-D4
     - On VC1, X is the eligible offer of egress 1's non-posted class and
       is granted. In the same cycle the buffer pops a killed head of
       another TC queue of that class, and an older entry Y becomes ready.
       The pop moved the offer to Y at once, so the accept of X in the next
       cycle read Y's stored bit. This was so before the change as well.
     - medium
     - Fixed. An eligible offer stays for the cycle after it was eligible
       whatever was popped, and a pop still clears its eligibility. The
       checker asserts both.
     - ``unit.ord``
   * - R-D5
     - A killed or flushed head that is the eligible offer is granted and
       popped by the buffer itself in the same cycle, so its accept would
       pop a freed entry.
     - low
     - No change. A killed head or flushed request is popped only after it
       has shown killed for two cycles, which the offer has seen, so no
       grant of it can still be answered.
     - ``unit.buf``
   * - R-D6
     - A guard band refusal marks an entry that is popped in the same
       cycle, and the mark stays on the freed entry.
     - low
     - No change. The mark is cleared when the entry is queued again.
     - No test of its own. ``unit.ord`` refuses and reuses entries.
