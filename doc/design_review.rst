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
     - not built yet: scheduler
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
     - not built yet: scheduler
   * - DR9
     - The idle timer expires just outside the exit latency of a slot, and a
       slot on another egress naming the port as ingress is not considered.
     - high
     - L1 is refused or left when such a slot starts within entry plus exit
       time.
     - unit test ``pm``; top-level test planned
   * - DR10
     - A commit whose start is a few nanoseconds after the write opens a
       protected slot behind a long VC0 write already started.
     - medium
     - Commits with less than a minimum lead are rejected with a status bit.
     - not built yet: scheduler
   * - DR11
     - The latency table wrote beat 0 before its descriptor, parity and header
       rewrite existed, with no write mask to add them later.
     - low
     - Head store written once everything is final. First beat out by T+12.
     - ``latency``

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
     - ``resets`` (fails for other reasons, see the known issues)
   * - R4
     - The guard band ignores a busy ingress read stream, so a TLP reaches the
       egress late and overruns a protected slot.
     - high
     - The ingress stream's busy time is part of the guard band's start time.
     - not built yet: scheduler
   * - R5
     - Two TCs share one VC1 queue, so a TLP of one TC waits behind another TC
       while its own slot passes.
     - high
     - VC1 queues kept per TC.
     - not built yet: scheduler
   * - R6
     - Staging a new schedule while a commit is pending swaps in a table that
       is partly old and partly new.
     - medium
     - Shadow writes are refused while a commit is pending, and a cancel write
       withdraws the commit.
     - not built yet: scheduler
