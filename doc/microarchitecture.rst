Caracas-PSW microarchitecture
=============================

These notes describe how the units of the core work together. What is seen at
the pins and registers is specified in the Caracas-PSW interface
specification. These notes say which unit owns which state and in which cycle
things happen.

Conventions
-----------

- One clock. Every reset is synchronous and active low.
- A beat carries ``BEAT_DW`` dwords. Lane ``k`` holds dword ``k`` of the beat.
  Within a lane the first byte of the dword on the link is in bits 31:24, as
  in the base specification's figures, so ``Fmt`` is bits 31:29 of lane 0 of
  the first beat.
- Every beat carries one even-parity bit per lane (``par[k] = ^lane[k]``).
  The descriptor carries one parity bit (``desc_par = ^desc``).
- ``cps_desc_t.vc`` is the *store VC*: the VC of the ingress buffer that holds
  the TLP, which is the VC of the TLP on its ingress link. A TC maps to store
  VC 1 only when the TC-to-VC map says VC1 and the ingress port has VC1
  enabled. The store VC chooses the buffer, the queue, the ordering unit, the
  read stream and the scheduler's level.
- The *link VC* at an egress is ``tc_vc1[desc.tc] & vc1_en[egress]``, and
  everything about partner credits uses it. It is derived from the TC at each
  egress and carried by no descriptor bit, because the copies of one broadcast
  go to egresses with different enables. The local sink has no VC1. The
  local source still offers a completion whose TC maps to VC1 in its VC1
  slot and stream, but the scheduler treats it as VC0 traffic.
- All queue indexes are ``[egress][store vc][class]``, with ``egress`` from
  0 to ``NUM_PORTS`` and ``LOCAL_PORT = NUM_PORTS`` the local port.
- Ingress index ``LOCAL_PORT`` is the local source in ``cps_cfg``. Egress index
  ``LOCAL_PORT`` is the local sink in ``cps_cfg``.
- Stream ``i * NUM_VC + v`` is store VC ``v`` of ingress ``i``.

Resets
------

``cps_rst`` derives the reset of every slice.

- ``pcie_rst_n`` is low while ``rst_n`` is low and while the upstream link is
  down (DL_Down on the upstream port is a hot reset of the switch).
- ``slice_rst_n[p]`` is low while ``pcie_rst_n`` is low, while port ``p``'s
  link is down, and while ``link_rst_req[p]`` is waiting for the link to go
  down. It resets the ingress half of the port: ``cps_rx``, ``cps_buf`` and
  ``cps_ord``.
- ``link_rst_req[p]`` is raised by a core reset, an upstream hot reset (for
  downstream ports) and a Secondary Bus Reset of the port's bridge, and held
  until the port reports ``LINK_DOWN``.
- The egress half (``cps_tx``, ``cps_tas``) is reset by ``pcie_rst_n`` only.
  While its port is reported down, ``cps_tx`` clears its consumed counters,
  reports infinite credits and sinks every TLP the crossbar sends it, so the
  queues to a down port drain. Posted TLPs and completions are discarded
  there. Non-posted requests leave their queues for the UR set of their
  ingress buffer instead (see Buffer), and only those that were already
  accepted reach ``cps_tx``, which hands them to the local sink.
- ``port_up[p]`` is the report that every other unit uses (routing in
  ``cps_rx``, credits and sinking in ``cps_tx``, ``rx_fc_valid`` and power
  management). It falls with ``slice_rst_n[p]`` in the same cycle. It rises
  in the cycle after ``p`` has been drained for ``SETTLE_CYCLES`` (9)
  consecutive cycles with its slice out of reset. Drained means that
  ``queued[p]`` is low (no ingress buffer, local sink or local source entry
  holds a TLP for ``p``) and ``egress_idle[p]`` is high (nothing accepted for
  ``p`` is unfinished in the crossbar or ``cps_tx``). The nine cycles cover a
  TLP routed just before the report fell, which reaches its queue up to four
  cycles later, and a completion passing through the two stages of the
  register port.
- ``cps_xbar`` takes ``src_rst_n[i]`` of every source. A stream whose source
  is in reset is treated as ending: a TLP already started at an egress is
  ended with ``abort``, and one matched but not started is delivered as a
  single ``abort`` beat so that the egress gives back its credits.

Shared modules
--------------

Round-robin picks and small queues of flops are built from two modules in
``rtl/common``. A checker is bound into every instance of each.

``cps_rr_arbiter`` grants the first request at or after its pointer, or the
first request when there is none at or after it. The pointer is kept as a
mask of the requesters at or after it, so a pick is a masked find-first with
a fallback, and the mask is all ones after reset and after a grant to the
last requester. Several request sets can be picked side by side under one
pointer (``PICKS``), as the VC1 and VC0 class picks of one ingress are in
``cps_tas``.

=========== ======================================================================
port        meaning
=========== ======================================================================
``request`` requests of each set
``grant``   one-hot grant of each set, none without a request
``take``    a grant is taken, so the pointer moves
``winner``  the requester taken, one-hot, usually a grant (the crossbar stream
            may take a due egress instead)
``stay``    the pointer moves to the winner instead of past it (a weighted turn
            that goes on)
``pointer`` the requester first in turn, one-hot
=========== ======================================================================

The checker asserts that every grant is one-hot and goes to a requester,
that a set with a request has a grant, and that a request held high is passed
over by fewer than ``WIDTH`` takes of its own set's grants. Takes that stop at
the winner are not counted, and a take of a winner from elsewhere starts the
count again, because it may move the pointer back.

``cps_fifo`` is a ring of ``DEPTH`` words of ``WIDTH`` bits (a power of two
of at least 2, at most 4,096 bits in all; larger arrays stay behind the RAM
wrappers). The pointers, the count and the map of held slots are reset, and
the words are not. A push is made by ``push_valid`` alone and a pop by
``pop_ready`` alone, so the user pushes only while ``push_ready`` is high and
pops only while ``pop_valid`` is high. The count, the held slots and every
word are outputs, for users that search the queue (the local sink and source
report the ports their queued completions go to). The checker keeps a
reference queue that shifts at every pop and asserts no push when full, no
pop when empty, the order of the words, and a count within the depth that
matches the held slots.

Ingress pipeline: cps_rx
------------------------

One beat a cycle, no back-pressure (``rx_ready`` is high whenever the slice
is out of reset). ``rx_fc_valid`` is ``port_up[p]``, and the counters read
zero while it is low. The input register keeps ``rx_fc_valid`` beside each
beat, and a TLP whose sop arrived while it was low fails the credit check.

1. Input register.
2. Header decode on the sop beat: Fmt/Type, Length, TC, attributes, TD,
   byte enables, address or ID, message code and routing. Malformed and
   unsupported-request checks. Credit check against the partner's
   consumption (Receiver Overflow).
3. Route stage 1: every bridge's bus range and windows compared in parallel
   against the registers of ``cps_route_if`` as they are in this cycle.
4. Route stage 2: egress, store VC, class, local action, Type 1 to Type 0
   rewrite; lane parity and descriptor parity generated here, and the
   rewrite of dword 0 is applied with an incremental parity update.

Outputs on ``cps_ingress_if``: the beat writes of every TLP that is to be
stored, the descriptor with the sop beat, and an end event with its status.

- A discarded TLP (malformed, posted UR, Receiver Overflow, or anything to a
  blocked port) is never written. Its credits are returned by ``cps_rx``
  directly once its eop has arrived without nullify.
- A TLP with prefixes takes no reservation at its sop. Beside the decode,
  each of its beats is searched for the first valid dword that is no prefix,
  and route stage 1 checks that header's credits against the free credits,
  which may give a Receiver Overflow. Its discard returns those credits to
  CREDITS_ALLOCATED alone, since they were never taken from the free
  credits. The search stays off the credit check of the sop beat, which is
  a critical path.
- The Length check runs per beat. Beats past the end given by Length are not
  written, and the end event then carries ``END_ERR`` when the eop arrives.
  An eop before Length is an ``END_ERR`` end with the last beat.
- ``cps_rx`` owns the CREDITS_ALLOCATED counters. They start at the
  advertised values of ``cps_pkg`` when the slice leaves reset and advance by
  the returns of ``cps_ingress_if.ret_*`` and of its own discards. The
  buffer's returns end a path from the crossbar, so ``cps_top`` registers
  them on the free clock between the buffer's interface and the slice's
  (``store_ingress[p]`` and ``ingress[p]``). The slice adds them to the
  counters as they arrive, and its own discards take a register of their
  own, so both reach the counters a cycle after the event. The register
  ahead of the slice also keeps the path from the crossbar off the enable of
  the slice's clock gate (see Receive clock gates).
- Error events with the header go to ``cps_cfg`` on ``cps_event_if``.
- Containment. ``contained`` comes from CONTAIN in ``cps_cfg_vendor``
  through three registers in ``cps_top`` and is sampled at the sop in route
  stage 2, which is three cycles after the sop was at the pins. The sop
  therefore sees CONTAIN as it stood in its own cycle at the pins, and a TLP
  that arrived before the release write was served is still discarded. The
  registers run on the free clock, because the receive slice may be gated.
  A TLP that starts while it is high is discarded whole, with its credits
  returned as for any discard and no event, even for a malformed TLP or a
  Receiver Overflow.

Buffer: cps_buf
---------------

Per store VC: a head store (beat 0 of each TLP with lane parity) in 1R1W
register files, a data store (beats 1 to n-1, two beats a cell) in a
single-port RAM, a free bitmap of head entries and one of cells, next-cell
links, descriptors and VOQ next links in flops.

- Enqueue. A TLP is linked into its VOQ (``egress``, ``vc``, ``cls``, and on
  VC1 ``tc``) either at its sop, if a spare is free (cut-through), or at its good eop
  (store-and-forward). The spare pool per VC holds ``SPARE_TLPS_VCx`` entries
  and ``MAX_TLP_CELLS`` cells each. A cut-through TLP holds one spare from
  its sop until its eop arrives good, or, if it ends nullified or in error,
  until it is freed. A store-and-forward TLP that ends nullified or in error
  is freed at once and never linked. Enqueue order is arrival order.
- A linked TLP whose end is ``END_NULL`` or ``END_ERR`` before it has been
  accepted is *killed*: it stays linked, is never eligible, and is popped by
  ``cps_buf`` itself when it reaches the head of its queue in a cycle without
  an accepted pop on that VC (``deq_killed``). It is popped only once
  ``head_killed`` has been shown for a cycle, because a grant made from the
  eligibility registered before the kill may still be accepted, and the TLP
  then ends with an abort beat.
- Broadcast messages (``desc.bcast``) go to a separate broadcast queue per
  VC. Only the upstream port's buffer receives them, and only it keeps
  target sets. The target set of a broadcast is the set of downstream ports
  reported up in its route stage. That stage is the cycle before the sop is
  written, so the buffer takes the set from ``flush_q``. A multi-beat
  broadcast keeps its set in a receipt register from its sop until it is
  linked at its eop, and each linked broadcast keeps it in a register per
  head entry.
- In every cycle in which a downstream port is not reported up, its bit is
  cleared in every stored target set and in the receipt register, and a set
  written in that cycle is written without it.
- The head of a broadcast queue is offered to the egresses in
  ``bcast_pending``. The mask is loaded from the head's target set in the
  cycle in which the broadcast becomes the head, from the entry register
  that the queue keeps behind its head, so the load adds no cycle. Each
  accepted copy clears one bit and the entry is freed after the last. A
  port that goes down does not clear the head's bit, because a grant for it
  may be in flight, and that copy is sunk at the port's ``cps_tx``.
- A broadcast head with nothing pending (its target set was empty) is
  popped by ``cps_buf`` itself in a cycle without an accepted pop on that VC,
  once the walker is idle. Its entry, cells and credits come back through
  the walker. The dequeue report carries ``deq_bcast`` and ``deq_killed``
  and names the port's own egress, which none of its TLPs use, so the
  ordering unit only retires the broadcast. The broadcast was still linked,
  so a PME_Turn_Off is seen as usual.
- The drop is decided a cycle ahead in a register, because its head stays
  without a pending copy until it is popped. The register is set only when
  no killed head or flushed request waited in the cycle before. In its
  cycle the drop masks every killed head candidate, so the search and the
  list head read after it carry no term of the drop. A killed head that
  becomes a candidate in that cycle therefore waits for one broadcast's walk
  and a flushed request for one cycle. The search names the popped list
  directly, and the broadcast list when nothing is found.
- A self pop (killed head, flushed request or empty broadcast) that has
  waited ``POP_WAIT`` (8) cycles in a row behind accepted pops raises
  ``pop_hold`` of its VC on ``cps_voq_if``. ``cps_ord`` registers it and then
  clears the eligibility of that VC, so the last accept arrives two cycles
  after the rise and the self pop goes at the latest in the fourth cycle of
  the hold. The hold falls after the self pop. The checker asserts the rise
  and the bound.
- Dequeue happens in the cycle of the accept on ``cps_accept_if`` (the
  crossbar's answer to a grant). The popped TLP joins the stream of its VC.
  ``cps_voq_if.deq_*`` reports every pop in the same cycle. Each queue
  matches the accept's egress, class and TC itself, and the list state is
  read through that one-hot select, so no list index is computed from the
  late accept.
- Each queue keeps the entry behind its head in a register, so that a pop
  reads the next head's descriptor straight away and only the link after
  it on the way. An enqueue to a queue of one entry, or of two with a pop in
  the same cycle, loads the register with the new entry. The checker
  asserts that the register equals the head's link at every pop from a
  queue of two or more.
- Each VC stream holds at most two TLPs: the one being sent and the next one.
  It reads the next TLP's beat 0 ahead so that back-to-back TLPs have no
  idle cycle. A beat is offered only after it has been written (the read of
  a TLP never overtakes its write). When the ingress end of the TLP is
  ``END_NULL`` or ``END_ERR`` and every written beat has been sent, the
  stream offers one more beat with ``eop`` and ``abort`` set. The data beats
  of such a TLP never carry ``eop``, because the crossbar takes the first
  ``eop`` as the TLP's end.
- ``queued[e]`` is high while a queue of either VC holds a TLP for egress
  ``e``, while a broadcast head has a copy for ``e`` pending, and from the
  sop to the end of a TLP being received for ``e``. A broadcast being
  received counts for the ports of its receipt register. The last term
  covers a store-and-forward TLP, which is linked only at its eop. A linked
  broadcast behind the head counts for no port, because a port that goes
  down leaves its target set. ``cps_top`` ORs the bit over the ingress ports
  for the up report.
- The list state of the queues is held in arrays of ``2**LIST_W`` entries,
  so that every value of a list index reads an entry. Only the first
  ``NUM_EGRESS * NUM_CLS * LANES + 1`` are ever written, and the checker
  asserts that every enqueue and accept names one of them. ``LANES`` is 1 on
  VC0 and ``NUM_TC`` on VC1.
- VC1 has one queue per (egress, class, TC), 216 in the large build. A
  descriptor register per queue head, as on VC0, would cost about 14,000
  flops a port there, so VC1 keeps one descriptor copy per head entry (16) instead,
  written at the enqueue, and reads it by entry for the stream and the
  broadcast head. The store's descriptor read after a pop is not used on
  VC1.
- VC1 shows its queue heads to ``cps_ord`` by entry (``tc_head``,
  ``tc_desc``, ``tc_stored``, ``tc_killed``), because the ordering unit works
  on entries. ``tc_head`` is a register per entry, set when the entry becomes
  the head of its TC queue (an enqueue into an empty queue, or the pop of the
  entry ahead of it) and cleared at its own pop. ``head_valid`` tells for
  both VCs whether any queue of an (egress, class) holds a TLP, and the
  accept's ``acc_tc`` names the TC queue to pop.
- A TLP is freed after its last beat (or its abort beat) has been taken by
  the crossbar, or through the walker (killed TLPs and the UR set). Its credits are returned when it is freed if its end status
  is known and is ``END_GOOD`` or ``END_ERR``; if the end has not arrived
  yet, the return waits for it; an ``END_NULL`` TLP returns nothing.
- A cell freed by the stream passes through a register on its way to the
  free bitmap, so it is back on the bitmap in the cycle after the beat that
  frees it. A cut-through TLP's spare comes back in that cycle too. The
  TLP's credits are still returned in the cycle of its free, because
  ``cps_rx`` holds a returned credit for two registers before it shows at
  the ``rx_fc_*`` counters, so the cell is on the bitmap before the partner
  can use the credit. Returning the credits a cycle later as well cost the
  large build 0.2 % of throughput (89.9 % at seed 11).

UR set
~~~~~~

``cps_buf`` registers ``port_up`` as ``flush_q``, one bit per egress (never
the local port). A non-posted request at the head of a queue of a flushed
egress is shown to ``cps_ord`` as killed (``head_killed`` on VC0,
``tc_killed`` on VC1), so the ordering unit stops offering it. Once it is
stored and has shown killed for ``KILL_AGE`` cycles, the queue pops it as
it pops a killed head, but the entry is not freed. It joins the UR set of
its VC (``cps_buf_ur``), a bitmap of head entries, and keeps its cells and
its credits there. The queues of the flushed egress therefore empty at one
request every three cycles per queue, whatever happens to the requests
afterwards. A request that is not yet stored waits at its head, and one that
ends nullified or in error is popped as killed.

``cps_buf_ur`` hands the requests over one at a time, lowest entry first and
alternating between the VCs:

1. It reads beat 0 from the head store. The stream holds its own head read
   for that cycle (``head_read_hold``), which only delays it by a cycle.
2. It checks the lane parity of the four header lanes and registers the
   header on ``ur`` (a ``cps_hdr_if`` to the local sink). A header with a
   parity error is freed without a record.
3. It holds the header until the sink takes it, which the sink does only
   while this port has a free record.
4. It frees the entry through the killed TLP walker once the walker is
   idle, ahead of a killed head, with the credits of a good TLP, so the NPH
   credit comes back only now.

The requester of every request in the set is the buffer's own port, so the
backlog of UR records that a stalled partner can build up is bounded by its
own NPH credits. A slice reset empties the set.

Free bitmaps and links
~~~~~~~~~~~~~~~~~~~~~~

Both free lists of a store VC are bitmaps (``cps_buf_free``), one bit per
head entry or cell, set while it is free. Next to the bitmap a register
holds the *pick*, the lowest free index, which is offered to the writer. The
pick leaves the bitmap in the edge that loads it, so the bitmap and the pick
together hold every free index. A pop takes the pick, and the same edge
loads the next one from the bitmap, so the writer can take one entry every
cycle. The lowest index is found in two levels (groups of 16 for 256 cells,
then the index within the first group that has one) from OR terms of the
bitmap register, with no search loop.

A return sets its bit, so returns that meet in one cycle need no queue and
no ordering between them. A returned index can be picked from the second
cycle after its return, because the pick loads only from the registered
bitmap. After reset every index is free and index 0 is the pick.

=========== ============= ===============================================
list        indices       returns in one cycle
=========== ============= ===============================================
head entry  64 (VC0),     the stream's free of a TLP, the pop of a killed
            16 (VC1)      TLP or the release of a flushed request, a
                          store-and-forward TLP dropped at its end
cell        256 (VC0),    the stream's cell free (through its register),
            64 (VC1)      the killed TLP walker, the rewind
=========== ============= ===============================================

- Rewind. The cell list keeps a second bitmap of the cells taken since the
  last sop. A store-and-forward TLP that ends nullified or in error returns
  them all in the cycle of its end, and its head entry in the same cycle. It
  must not wait for the walker, because the partner reuses the credits of a
  nullified TLP at once and no spare covers a store-and-forward TLP.
- Each list keeps its free count in a register, advanced by the pop and
  every return of the cycle. The checker asserts that the count equals the
  bitmap's population plus the pick, that the pick is never also on the
  bitmap, and, from a shadow of the holder of every cell and entry, that
  each one is either free or held by exactly one TLP.
- The next-cell links are a flop array of one word per cell
  (``u_store.cell_link``) with one write port and no reset. The link of a
  TLP's cell is written when its next cell is taken, so it is always written
  before the stream or the walker reads it. The first cell of each TLP is
  kept per head entry (``u_store.entry_first_cell``).
- No bookkeeping array has a second write port or a reset value per word.
  The links and first cells are 2,048 and 512 bits on VC0, under the RAM
  wrapper's 4,096-bit limit, so they stay in flops.

Ordering: cps_ord
-----------------

One instance per ingress port, with ``cps_ord_vc`` for VC0 and
``cps_ord_tc`` for VC1. On VC0 it keeps, per egress, a posted enqueue
counter and a posted dispatch counter, and per head entry the stamp of
non-posted and completion TLPs and a sticky *reached* bit. VC1 is described
at the end of this section.

- A posted enqueue increments the enqueue counter of its queue. An NP or Cpl
  enqueue is stamped with that counter; its reached bit is set at enqueue
  when the stamp equals the dispatch counter, and later in the cycle in which
  the dispatch counter becomes equal to the stamp. A posted dispatch (or a
  killed posted pop) increments the dispatch counter. The reached bit is
  sticky, so any number of posted TLPs may pass a blocked request without
  blocking it again.
- An NP or Cpl head may go when its reached bit is set, or when it is a
  completion with RO, or an NP/Cpl with IDO whose ID differs from every
  posted TLP ahead of it (a conservative summary).
- Posted heads are never blocked by NP or Cpl.
- Broadcast copies are ordered against each downstream egress's posted queue
  in both directions. Per broadcast queue the unit keeps an enqueue count
  and a retire count, and each TLP takes the enqueue count as its stamp. A
  TLP for egress ``e`` may pass the head broadcast when ``bcast_pending[e]``
  is low, so an egress that the head does not go to needs no special case.
- A broadcast retires on a dequeue report with ``deq_bcast`` and either its
  last pending copy or ``deq_killed``. The second is the buffer's self pop of
  a broadcast with no target, reported on the port's own egress.
- While ``pop_hold`` of a VC is high, registered inside the unit, the
  eligibility of that VC is cleared as by the reset, so the hold adds no
  gate after the eligibility logic. An offer on VC1 keeps its entry
  through the hold. The checkers assert that nothing is eligible in the
  cycle after a held one.
- A head is eligible when it is valid and not killed, ordering allows it,
  the egress has the credits of its link VC (``cps_credit_if``, registered
  inside ``cps_ord`` for timing, so two cycles old), and it was not
  dispatched in this cycle. The scheduler never grants a candidate whose
  grant is in flight, so one cycle of masking is enough. Eligibility is
  registered; ``cps_cand_if`` carries it with the head descriptor.
- ``cps_ord_vc`` registers the credits of both VCs of every egress and
  checks a head, or a broadcast copy, against both. The TC picks the result,
  so the TC lookup stays off the compare. A head that waits for VC1 credits
  holds its queue, as the interface specification's Virtual channels section
  says.
- The descriptor and stored bit on ``cps_cand_if`` are registered with the
  eligibility (the broadcast copy's where the posted queue offers it). A
  head changes only by a pop, and every pop (accepted, killed or a
  broadcast's last copy) clears the next eligibility, so an eligible
  candidate's descriptor is always that of the live head. The checker
  asserts this. The stored bit can show a cycle late, which only keeps the
  guard window for that cycle.
- The credit copies, the eligibility and the candidate registers of a store
  VC (on VC1 also the admission copy, the offers and the refusal marks) load
  only while it holds a TLP or takes an enqueue (``load_enable``). A head
  shows at the earliest in the cycle after its enqueue, so it is judged on
  credits registered in the cycle before, as with copies loaded in every
  cycle. The last head leaves by a pop, which clears the eligibility that
  the registers keep. The reached bits load only when they are set, and the
  VC1 order marks only on a pop.
- Blocked ports are not gated here, because ``cps_rx`` discards or completes
  whatever is routed to them.

On VC1 the queues are kept per TC, but the scheduler still sees one candidate
per (egress, class). ``cps_ord_tc`` works on the 16 head entries of the VC1
store rather than on counters, which per (egress, TC) would cost more than
the entries themselves.

- Credits. A TLP stored on VC1 has a TC that maps to VC1, so it takes the
  VC1 credits of an egress with VC1 enabled and the VC0 credits of any other.
  ``cps_ord`` picks that set per egress ahead of the register, which is
  otherwise as on VC0.
- Age. A 16 by 16 bit matrix records which entries were queued before which.
  An enqueue sets its own row to every other entry and clears its column.
- Order. At the enqueue of a request or completion, the unit records the
  posted entries of the same egress and TC that are queued ahead of it and
  not popped in that cycle, and clears each one as it is popped. The TLP may
  go once none is left. A completion with RO records none, and so does a
  TLP with IDO when none of those posted TLPs carries its ID. Posted TLPs
  record nothing, since their queue keeps them in order.
- Broadcasts keep the VC0 scheme, with the stamp and reached bit per entry.
  A copy waits while a posted TC head of its egress, of any TC, is older
  than the broadcast.
- Eligibility per entry: the entry heads its TC queue, is not killed, its
  order and broadcast bits allow it, the credits of its (egress, class) fit
  and the egress's schedule admits its TC from this ingress now
  (``cps_admit_if.admit``).
- Offer. Each (egress, class) offers the oldest eligible entry, preferring
  those that the guard band has not held. The offer, its descriptor and its
  stored bit are registered together with the eligibility.
- The dequeue report stays out of the search for the oldest entry, because
  it arrives late in the cycle from the accept or the buffer's self pop. A
  pop marks its (egress, class) as popped, which loads that offer as not
  eligible, so an entry popped in the cycle may be registered as the offer
  but never as an eligible one, and the next entry follows a cycle later as
  before.
- An eligible offer changes to another entry only through a cycle in which
  it is not eligible. In the cycle in which the choice moves, or any queue
  of its (egress, class) is popped, the old entry stays registered with its
  eligibility cleared, and the new entry follows a cycle later. A self pop
  of another TC queue therefore never moves an offer whose grant is about
  to be answered. A grant of the old entry is answered in the
  cycle after it is made, and ``cps_tas_egress`` and ``cps_top`` read the
  candidate's stored bit in that cycle, so they always read the granted
  entry's.
- Refusals. When the registered offer is eligible and the guard band's gate
  for it is closed (``cps_admit_if.refuse``), the entry is marked held. A
  held entry is offered only while no unheld entry of its (egress, class) is
  eligible, and the marks of an egress are dropped when its admission mask
  changes, at a slot boundary, or when the entry is queued again. From the
  refusal the next entry is offered three cycles later: one for the mark,
  one masked cycle and one for the new offer's register.
- Area in the large build, per port: the age matrix and the order marks are
  512 flops, the offers 27 descriptor registers as on VC0.

Egress scheduler: cps_tas
-------------------------

One per egress, the last for the local sink. In each cycle in which the
crossbar says ``may_grant``, it picks one eligible candidate among all
ingresses and store VCs and registers it as the grant.

- Credits are checked exactly at the grant: the candidate's header and data
  credits must fit what ``cps_credit_if`` reports for its link VC less what
  the grant in flight (``gnt_valid`` this cycle) will take if it is accepted
  and less what the grant accepted in the cycle before has taken, each where
  it is on the same link VC. ``cps_tx`` charges an accept a cycle after it,
  so the accept shows in ``cps_credit_if`` from the second cycle on, and each
  reservation is held for exactly the cycles in which the report misses it
  (``CHARGE_DELAY``, 1 for a port and 0 for the local sink). A partner that
  advertises one header credit, or the data credits of one maximum write, is
  never held back further. What the reservations leave of each pool is formed
  once, two bits wider than the counters, and every candidate compares its
  data credits with the pools of both VCs before its link VC picks one. A
  candidate without data always passes the data check. The checker asserts
  that what is reserved never exceeds the report, which keeps reserved plus
  consumed within the partner's limit.
- A candidate is not granted again while its own grant is in flight.
- The grant carries the winner's TC (``gnt_tc``), which the crossbar passes
  on as ``acc_tc`` so that the buffer pops that TC's queue on VC1, and its
  link VC (``gnt_link_vc``), which the crossbar passes to ``cps_tx`` as
  ``acc_link_vc``.
- Only candidates that the schedule's gate opens take part. Of those, the
  VC1-store candidates of the ports are served before VC0 where the egress
  has VC1 enabled. Every other candidate, those of the local source
  included, is VC0 traffic whatever its link VC. VC0 is served by weighted
  round robin over ingress ports with the egress's weights from the registers;
  within one ingress, posted, completion and non-posted take turns. The
  VC1 and VC0 winners are picked side by side, and whether any VC1
  candidate is ready chooses between them last. Whether a VC0 grant ends an
  ingress's turn is worked out for every ingress before the pick, so the
  pick only selects the round-robin mask and count to load.

Each egress port's ``cps_tas`` sits in a ``cps_tas_egress`` with its
time-aware part, ``cps_tas_sched``. The local sink's arbiter has no schedule,
so its gate is always open and its weights are equal.

``cps_tas_sched`` gives the ordering units of every ingress port its VC1
admission on ``cps_admit_if``. ``admit[i][t]`` is the gate's slot rule for
ingress ``i`` and TC ``t``, without the guard band's length and stream
terms: every TC when the schedule is disabled, the covering slot's TCs
when it names the ingress, and otherwise the TCs that no protected slot
names for the ingress. It is formed from the guard's stage 4 registers, one
cycle ahead of the gates, so that the ordering unit's registered offer
lines up with the gate that judges it. ``refuse[i][c]`` is the closed gate of
ingress ``i``'s VC1 candidate of class ``c``.

============================ ===================================================
block                        function
============================ ===================================================
``cps_tas_table``            two banks behind the RAM wrapper, commit, lead
                             check, table check, cancel and swap
``cps_tas_walk``             walks one bank an entry a cycle and keeps its next
                             two protected slots
``cps_tas_lookahead``        merges the active table, cut at a pending start,
                             with the committed one
``cps_tas_guard``            the gate of every candidate, five register stages
                             from ``now_ns`` to the gate
``cps_tas_cross``            earliest slot naming each ingress over all egresses
``cps_tas_common``           the ``ptp_time_ns`` register, mirrors of the crossbar's
                             queues, and ``cps_tas_cross``
``cps_tas_regs``             the registers, in ``cps_cfg_vendor``
============================ ===================================================

- The registers answer in the cycle of the access, as every other register
  does. A bank answers a cycle later, so the table keeps its shadow bank's
  output on the entry at TABLE_INDEX and reads it again after every access
  that moves the index, a write, a swap and every other use of the bank. The
  walks and the table check come first on a bank port.
- The gate of a candidate comes from registered allowances, the registered
  egress bound, the grant in flight and the stream's busy time, and it is
  the last step before the arbiter. The grant in flight stays out of the
  egress bound. The gate compares the candidate's bytes plus the flight's
  link time with each allowance less the egress bound and with each
  allowance less the flight's start on its stream, and the candidate's bytes
  plus its stream's busy time with the allowance. Each is one addition and
  one comparison after registers. The allowances are the time to the limiting slot, and to the end
  of the covering slot, multiplied by the programmed link rate. Nothing
  divides. Each product is formed in stage 4 as two partial products, by
  the whole and by the fraction bits of the rate, and stage 5 adds them
  before it takes off the link overhead. The sum is exactly the full product
  shifted down, so the gate is unchanged.
- The guard window at the link rate (``window_bytes``) is formed the same way
  over two registers, so a write of LINK_RATE or GUARD_WINDOW reaches it two
  cycles later, as it reaches the allowances.
- A named VC1 TLP is admitted only while what is ahead of it on the egress
  leaves the link before the covering slot ends. Without this, named TLPs
  granted late in a slot pile up behind one another and leave after it.
- The backlog is ``egress_backlog_dw`` from ``cps_tx`` at 4 bytes a dword
  and 8 bytes for every TLP accepted for the egress whose eop has not left
  the pins. The egress bound is a register loaded with the backlog of this
  cycle plus the grant accepted in it, at its beats and framing, because
  ``cps_tx`` counts an accepted TLP from the cycle after the accept
  (``ACCEPT_TO_BACKLOG``) and never by more than its beats. The TLP count
  restarts whenever the backlog is empty, so a TLP that ``cps_tx`` drops
  does not hold it up.
- The backlog assumes that what is accepted leaves from the guard time on,
  which fails for a TLP that starts late. Each egress therefore also keeps a
  bound of when its link is free, in bytes of link time from the guard time
  with 8 fraction bits. At every accepted grant it takes the winner's end:
  the later of the egress bound and the winner's start on its stream, plus
  its link time. The arbiter registers that start with the grant from the
  candidate's stream term, at least the guard window when the candidate's
  tail was not stored. The bound drains by 15/8 of the rate a cycle. The
  drain is registered, so a LINK_RATE write reaches it a cycle later. The
  egress bound takes the later of this bound rounded up, the backlog and
  the undrained end of the grant accepted in the cycle. The checker asserts
  that the egress bound covers the buffer as ``cps_tx`` counts it, with the
  grant in flight unless it is declined, and the link-free bound.
- ``cps_tas_common`` mirrors the crossbar's queues from the accepts, the
  buffer reads and the beats that reach each egress: per egress the beats
  matched and not yet moved, per stream the cycles until it has sent what it
  accepted. The busy time a guard reads adds the beats of every grant to the
  stream that an egress shows, because the crossbar may accept it in that
  cycle and the stream's registers show it only in the next. A TLP counts the beats matched ahead of it on its egress and the
  tail (``MAX_TLP_BEATS - 1``) that the egress's front may still wait for on
  its own stream. Each TLP leaves a queue at its eop, so one that ends early
  with abort leaves no residue. A stream that holds a TLP not stored at its
  grant counts the whole guard window.
- ``prot_slot[port]`` in ``cps_top`` gives power management one conservative
  slot per egress port: it starts with the first protected slot that has not
  ended, names the ingress ports of both slots in the look-ahead, and ends at
  the horizon, after which any port may be named. With no slot in view it
  starts at the horizon and names every port. It is valid while the schedule
  is enabled and a table is active or pending, and is one register later
  than the look-ahead. A slot leaves it up to 22 ns before its end, once the
  guard time has passed the slot.

Crossbar: cps_xbar
------------------

Matching is grant and accept. Every stream accepts at most one grant a cycle
and declines the others (``gnt_acc`` low). Connections run at one beat a
cycle into the egress buffer of ``cps_tx``, so a connection holds its stream
and its egress only for the TLP's beats at fabric rate.

- Each stream has a queue of at most two accepted TLPs. It may accept when
  its queue is empty, or when it holds one TLP that was whole in the ingress
  buffer when its grant was decided (``gnt_stored``) and either has one beat
  or has started with at most ``ACC_TAIL`` beats left to send. A TLP cut
  through at its grant moves at the pace of its ingress link, and a TLP
  accepted behind it would leave its own egress idle while it waits. A
  one-beat TLP leaves the ingress buffer in the cycle after its accept, so
  the stream takes one-beat TLPs at one a cycle, back to back with longer
  ones.
- The accept rules are registered. Each stream works out, a cycle ahead,
  whether its queue can take a TLP (``open``) and which egresses are timely,
  from its own queue state of the next cycle, the next value of its source's
  reset (``src_rst_next_n`` from ``cps_rst``) and the egresses' state of the
  next cycle. Only the grant registers, these registers and the round-robin
  pointers reach the ingress buffer's fetch through the accept. Each egress
  gives the next value of its backlog, with the grant accepted and the beat
  moved in this cycle. The buffer room from ``cps_tx`` is a cycle old, so
  the rules take a beat off the buffered count, and the preference for
  hungry egresses uses a registered copy.
- Each egress has a queue of at most ``EGQ_DEPTH`` accepted TLPs and says
  ``may_grant`` while that queue has room, the beats still to pass its mux
  are at most ``GNT_TAIL``, and the egress buffer has room for one more TLP.
  Grants therefore overlap the tail of the TLP ahead, and back-to-back TLPs
  through an egress leave no idle cycle at its mux.
- Buffer room comes from ``cps_tx`` as ``beat_room`` and ``tlp_room``
  (registered, accepts show from the next cycle). The egress subtracts the
  grant in flight and keeps room for a TLP of the largest size plus one abort
  beat, because the scheduler picks after it answers. The local sink takes a
  beat every cycle and has no buffer room to check.
- A stream takes a grant only from an egress whose beats still to pass the
  mux are at most the stream's own remaining beats plus ``STREAM_WAIT`` (8),
  so a stream seldom waits for an egress that is busy with other streams.
  The egress may in turn wait for the stream, but only while the beats it has
  matched or buffered are at least the stream's remaining beats, so its link
  stays busy meanwhile. An egress that has nothing matched and its whole
  buffer free has no link to keep busy, so a stream may accept ahead into it
  while its started TLP has at most ``STREAM_WAIT`` beats left.
  A stream that has no eligible head for any other egress (``alone``,
  registered from the candidates of its ingress) gives up nothing by
  waiting, so it takes its egress's grant however many beats that egress
  still has to pass its mux. The buffered beats must still cover the
  stream's remaining beats. In the small build the ingress has VC1 data credits
  for about one TLP of a class (``VC1_SCARCE``), so a VC1 stream there takes a
  grant from any egress and its partner can send the next VC1 TLP sooner.
- Among the grants it may take, a stream prefers egresses whose buffer room
  is at least ``HUNGRY_ROOM`` (less than two largest TLPs reserved), then
  goes round robin.
- Bounded wait. An egress whose grant the stream has declined is waiting
  until the stream takes one of its grants or has no eligible head for it.
  The stream counts the age of one waiting egress at a time, picked in
  round-robin order. From ``DUE_AGE`` (512) cycles on that egress is due:
  its grant comes before every other and needs no timeliness, and a grant of
  it that finds the queue closed makes the stream hold, taking no other
  egress until the due one is taken. The turn of the egress ends when it is
  taken, when it has no eligible head left, or ``HOLD_CYCLES`` (512) cycles
  after it fell due, so an egress that has lost its credits holds up the
  stream's other traffic for a bounded time only. Every waiting egress gets
  its turn within ``NUM_EGRESS - 1`` turns of others, which gives the bound
  of the interface specification (``NUM_EGRESS * (DUE_AGE + HOLD_CYCLES)``).
  Counting declines instead of cycles made some egress due at nearly every
  turn under full load and cost the small build six to nine points of
  ``throughput`` at seeds 1 and 2, because a due egress is taken however far
  it is from free.
- A TLP moves when it is at the front of both its stream's and its egress's
  queue. The egress mux is set from the egress queue front; beats go through
  an input register (parity check), the mux and an output register (parity
  check) to the egress interface.
- At the accept, the crossbar tells the egress (``cps_egress_if.acc_*``,
  which carries the TLP's beats too) so that ``cps_tx`` consumes the credits
  and reserves buffer room, and the ingress (``cps_accept_if``) so that the
  buffer pops its queue head.
- The input registers of the streams are arrays with a slot for every stream
  number (``{port, vc}``), and the source resets are widened to every port
  number, so the mux never reads past an array's end.
- Parity: a header (descriptor or header lane) parity error found before the
  sop beat leaves ends the TLP as a single abort beat; a payload error in beat
  0 poisons the TLP (``desc.ep`` set, descriptor parity updated); a later
  error ends the TLP with ``abort``. Errors are reported on ``cps_event_if``.
- Error reports. Each egress has one report register for its mux stage and
  one for its output register, and each egress port has one of its own
  (``tx_event_*``). ``cps_xbar_event`` takes one of them a cycle round robin
  onto ``cps_event_if``. A stage that finds an error while its report
  register is still full holds its beat, so no report is lost.
- Containment. A header error found at the mux stage contains the port of
  the egress queue's front entry, and one found at the output register the
  port registered with the beat (``egr.src``). Both come from the grant, never
  from the descriptor. ``contain`` is a registered pulse per port. The local
  source is never contained.
- Counters. Each stage sends a registered pulse per egress for every TLP it
  finds in error (``found_hdr`` and ``found_pay``, first index
  ``HOP_XBAR_IN`` or ``HOP_XBAR_OUT``). A TLP counts once: as a header error
  when its sop beat has one, otherwise once as a payload error, so a later
  error after a poisoned beat 0 at the same stage adds no count.
- Injection. The command comes from ``cps_cfg_vendor`` through one register
  in ``cps_top``. At the input the stream's beat is changed as it enters the
  input register, where the mux stage check finds it, and the two VC streams
  of the named port compete with VC0 first. At the output the beat is changed
  on its way into the output register, past the mux stage check, and only a
  TLP that the mux stage passes whole can take it. The descriptor parity bit
  is inverted for a header injection, the parity of lane ``BEAT_DW - 1`` of
  the sop beat for a first-beat payload injection, and lane 0's parity of
  the second beat for a later one, which is chosen at the sop.

The matching cannot deadlock. Every stream and every egress serve their TLPs
in accept order, and an egress grants only with buffer room reserved for the
TLP, so the egress interface never holds back a TLP that enters the buffer.
The oldest accepted TLP is therefore at the front of both its queues and
moves one beat a cycle once its data is in the ingress buffer. A stream has
at most one TLP that has not started behind its front, and only a one-beat
front may be unstarted itself.

Egress: cps_tx
--------------

``cps_tx`` sits between the crossbar and the TX stream. Every accepted TLP
goes through its egress buffer, and the last-hop check acts where the buffer
is read.

========================== ========================= ==========================================
unit                       contents                  size (large, small)
========================== ========================= ==========================================
``cps_tx_credit``          CREDITS_CONSUMED, records ``EGRESS_BUFFER_TLPS`` (16) records
                           of accepted TLPs
``cps_tx_buffer``          register file, bypass,    ``EGRESS_BUFFER_BEATS`` (64, 128) beats,
                           read-ahead queue          queue of 4
records in ``cps_tx``      one per buffered TLP      ``EGRESS_BUFFER_TLPS`` (16)
========================== ========================= ==========================================

- Credits. CREDITS_CONSUMED per link VC and type advance a cycle after the
  accept, on the accept's ``acc_link_vc``, from a registered charge, so the
  crossbar's accept does not reach the report registers. ``cps_credit_if``
  reports free header credits per link VC as a count clipped to ``HCRD_W``
  bits and free data credits clipped to ``DCRD_W`` bits, computed from the
  next counter values with the base specification's modular test, so an
  accept shows in it from the second cycle after it. The schedulers reserve
  the accept's credits until then. It reports all ones while the partner's
  limit is infinite or the link is down. Accepts count from two cycles after
  the link comes up.
- Reservation. The accept reserves the TLP's beats plus one (an ingress
  nullify can end a TLP with an extra abort beat) and one record. Beats are
  released as they leave the buffer and the rest of the reservation when the
  TLP's last beat leaves. ``beat_room`` and ``tlp_room`` report what is left.
- Entry. Every accepted TLP enters the buffer, also while the link is down,
  so the egress interface never holds a beat back. Its record (link VC,
  class, data credits, beats, ``hdr4``, ``ep``, source port and dword count)
  is written from the accept record in ``cps_tx_credit`` and the descriptor
  at the sop. The record is marked charged only when the TLP's credits were
  consumed and the link is up at its sop. The beat is stored with its
  lane parity, its abort flag and the result of the descriptor parity check.
- Buffer. The register file (``cps_ram_1r1w``, one write and one read a
  cycle, one beat a word) sits behind a bypass into a four-beat read-ahead
  queue of flops. A beat goes straight to the queue while the register file
  and its read are empty, so an empty buffer adds one cycle. A read is issued
  only when the queue has room for it even if nothing is popped, which keeps
  ``tx_ready`` off the register file's read enable.
- Last-hop check at the buffer output. A header error drops the TLP. A
  payload error in beat 0 sets EP (bit 14 of header dword 0, lane 0 of the sop
  beat) and mends the bad lanes' parity, and the EP patch updates lane 0's
  parity from the bit it changes. A later error ends the TLP with a
  ``tx_nullify`` beat and drops the rest.
- Abort. A TLP whose abort beat is already in the buffer when its sop reaches
  the output is dropped whole. One that aborts after its sop has passed the
  output ends with ``tx_nullify`` on a ``tx_eop`` beat with no dword.
- Ingress link down. ``cps_tx`` takes ``src_down``, set while a port's link
  state is ``LINK_DOWN`` and while the port is not reported up. From the
  next cycle a TLP received on that port is dropped whole if its sop has not
  passed the output, and otherwise ends with ``tx_nullify`` at its next beat
  there, even when all of it is already in the buffer. So no TLP in flight from a port that went down leaves as good data
  later than the beat in the output register. Such a request is never handed
  over for a UR completion, not even from the output register, which keeps
  its own orphan flag. The port takes no TLP until it is reported up, so
  every TLP from it that is marked after its link state has left
  ``LINK_DOWN`` was received before the link went down. That covers a
  request that enters the buffer after a link-down of a cycle or two, which
  would otherwise be handed over for a UR completion to the new link.
- Containment. ``src_down`` is ``ingress_down`` or CONTAIN, so the TLPs of a
  contained port are dropped or nullified here as those of a down link, with
  credits given back from their records. A header error at the last hop
  contains the port in the TLP's record (``contain``, a registered pulse).
- Error reports. Every error found by the last-hop check is reported through
  the crossbar's merge (``event_*``), with the header as the buffer holds it.
  A beat whose check finds an error waits in the buffer while the last report
  has not been taken. A TLP counts once in ``found_hdr`` or ``found_pay`` as at
  the crossbar.
- Injection. The named egress port changes the head beat between the buffer
  and the last-hop check. Only a TLP that will be sent can take it, one that
  is not aborted, orphaned or sunk, so an injection waits while every TLP is
  dropped or sunk. A header injection inverts the stored descriptor check
  result, which stands for the descriptor parity here. The decision is shown
  for as long as the sop waits at the head and is made when it is popped.
- Give-back. A dropped or nullified TLP gives back the credits in its record,
  never the ones its header claims. A link going down clears the charged bit
  of every record, so no give-back crosses a link-up.
- Output register. The checked beat is registered and held for ``tx_ready``.
  Data registers load only with valid beats.
- Link down. While ``link_up`` is low every beat in the buffer and output
  register leaves without reaching TX, and so does every TLP whose record is
  not charged. A non-posted request sunk this way is handed to ``cps_cfg`` on
  ``cps_hdr_if`` for a UR completion from the output register, once its end
  has passed the last-hop check good. Only one whose sop has already left on
  TX is not. A request that fails the header check is dropped as any other
  and makes no UR record. The request's header carries the EP patch. Only
  the output register waits for the ``ur_req`` slot.

Outputs on the egress state:

======================= ============ ======================================================
port                    width        meaning
======================= ============ ======================================================
``idle``                1            no TLP accepted for the port is unfinished in
                                     ``cps_tx`` (accept record, buffer or output register)
``backlog_dw``          12           dwords (header and payload) of TLPs accepted and not
                                     yet on the link, an upper bound from the accept and
                                     the exact size from the sop
``beat_room``           8 (large 7)  buffer beats no accepted TLP has reserved
``tlp_room``            5            records no accepted TLP has reserved
======================= ============ ======================================================

``cps_top`` carries ``idle`` and ``backlog_dw`` on ``egress_idle`` and
``egress_backlog_dw``, the room on ``egress_beat_room`` and
``egress_tlp_room`` to the crossbar, and ``src_down`` from ``ingress_down``
(link state ``LINK_DOWN`` or not reported up) and CONTAIN.

RAM contents
------------

A testbench can corrupt a stored TLP by writing the word arrays of the RAM
models directly. The paths below start at ``cps_top``; ``p`` is the port
(0 to ``NUM_PORTS - 1``) and ``v`` the store VC. Every macro model keeps its
contents in ``words[address]``, and each macro column holds the slice
``[c*W +: W]`` of the stored word, where ``W`` is the macro's width. Bits
above the stored word's width are padding and are never read.

Ingress head store. Entry ``e`` holds beat 0 (the sop beat) of one TLP, so
it holds the whole header in both builds. The stored word is the beat's data
in bits ``[BEAT_W-1:0]`` (lane ``l`` in ``[32*l +: 32]``) with the lane
parity bit ``l`` at bit ``BEAT_W + l``. The word is 132 bits wide in the
small build and 264 bits in the large one. Base path:
``g_port[p].u_buf.g_vc[v].u_vc.u_store.u_head_store``.

===== ==== ======================================================== ==================================
build VC   word array                                               mapping of entry ``e``
===== ==== ======================================================== ==================================
small 0    ``g_macro.g_row[0].g_column[c].g_deep.u_macro.words``    64x64 register file, ``c`` 0 to 2,
                                                                    word ``e``
small 1    ``g_flop.words``                                         flops, word ``e``
large 0    ``g_macro.g_row[0].g_column[c].g_deep.u_macro.words``    64x64 register file, ``c`` 0 to 4,
                                                                    word ``e``
large 1    ``g_macro.g_row[0].g_column[c].g_shallow.u_macro.words`` 32x46 register file, ``c`` 0 to 5,
                                                                    word ``e`` (16 to 31 unused)
===== ==== ======================================================== ==================================

The entry of a TLP is the head store's write address at its sop
(``u_head_store.write_addr`` while ``write_en``), and it is also reported as
``u_store.enq_entry`` when the TLP is linked.

Ingress data store. Cell ``k`` of a TLP holds its beats ``2k+1`` (low half,
bits ``[BEAT_STORE_W-1:0]``) and ``2k+2`` (high half), with ``BEAT_STORE_W``
132 in the small build and 264 in the large one. Each half has the same
layout as a head store word. A last beat that opens a cell is written to
both halves. The cell's index is the macro address. The data store holds no
header. Base path:
``g_port[p].u_buf.g_vc[v].u_vc.u_store.u_data_store.g_macro.g_row[0]``.

Cells are taken from the free bitmap in no fixed order, so a TLP's cells are
found through flop arrays in ``g_port[p].u_buf.g_vc[v].u_vc.u_store``. A
link is meaningful only for a held cell that is not its TLP's last.

========================= ======================================= =====================
array                     word                                    bits (VC0, VC1)
========================= ======================================= =====================
``entry_first_cell[e]``   index of the first cell of entry ``e``  8, 6
``cell_link[i]``          index of the cell after cell ``i``      8, 6
``u_cell_free.free_map``  bit ``i`` set while cell ``i`` is free   256, 64
========================= ======================================= =====================

===== ==== ================================ ===================================================
build VC   macros                            bits of the cell
===== ==== ================================ ===================================================
small 0    ``g_wide[0].g_deep.u_macro``      ``[255:0]`` (256x256 SRAM)
           ``g_narrow.g_deep.u_macro``       ``[263:256]`` in its bits ``[7:0]`` (256x32 SRAM)
small 1    ``g_wide[0].g_shallow.u_macro``   ``[255:0]`` (64x256 SRAM)
           ``g_narrow.g_shallow.u_macro``    ``[263:256]`` in its bits ``[7:0]`` (64x28 SRAM)
large 0    ``g_wide[0].g_deep.u_macro``      ``[255:0]`` (256x256 SRAM)
           ``g_wide[1].g_deep.u_macro``      ``[511:256]``
           ``g_narrow.g_deep.u_macro``       ``[527:512]`` in its bits ``[15:0]`` (256x32 SRAM)
large 1    ``g_wide[0].g_shallow.u_macro``   ``[255:0]`` (64x256 SRAM)
           ``g_wide[1].g_shallow.u_macro``   ``[511:256]``
           ``g_narrow.g_shallow.u_macro``    ``[527:512]`` in its bits ``[15:0]`` (64x28 SRAM)
===== ==== ================================ ===================================================

Egress buffer. Every beat that enters the buffer of egress ``p`` is one word,
and the sop beat's word holds the header. The descriptor is not stored here.
Its parity verdict at the buffer input travels with each beat instead. The
word, 140 bits in the small build and 276 in the large one, is laid out as
follows.

============= ======================== ===================
field         small                    large
============= ======================== ===================
``desc_err``  0                        0
``aborted``   1                        1
``eop``       2                        2
``sop``       3                        3
``dwen``      ``[7:4]``                ``[11:4]``
lane parity   ``[11:8]``               ``[19:12]``
data          ``[139:12]``             ``[275:20]``
============= ======================== ===================

Lane ``l`` of the data starts at bit ``12 + 32*l`` (small) or ``20 + 32*l``
(large), and its parity bit is bit ``8 + l`` or ``12 + l``. The register
file is ``g_port[p].u_tx.u_buffer.u_ram.g_macro.g_row[r].g_column[c].g_deep.u_macro.words``
with 64x64 macros, ``c`` 0 to 2 in the small build and 0 to 4 in the large
one. Buffer address ``a`` is word ``a[5:0]`` of row ``r = a[6]`` in the small
build (128 beats) and word ``a`` of row 0 in the large one (64 beats). The
address advances by one for every beat written to the register file and
wraps.

Two timing points matter when a word is corrupted:

- A beat that arrives while the register file is empty and the read-ahead
  queue has room bypasses the register file into ``u_buffer.u_queue.ring[0:3]``
  (flops) and never has a word in the macros. Only a beat written with
  ``u_buffer.ram_write`` high is in the macros, at ``u_buffer.write_addr``.
- Every store reads ahead. A word changed after its read has been issued
  (``read_issue`` and ``read_addr`` in the egress buffer, ``head_read_*`` and
  ``cell_read_*`` in the ingress store) is never seen. The ingress stream can
  read a cut-through TLP's sop beat a few cycles after its write.

Note that the ingress buffer's bound checker asserts good lane parity at its
stream output, so an ingress corruption also fires ``a_out_lane_parity`` in
``cps_buf_checker``.

Configuration: cps_cfg
----------------------

Eight Type 1 functions (four in the small build), the APB slave and one
register port, the local sink and the local source.

- The local sink takes TLPs from egress ``LOCAL_PORT`` into separate posted,
  non-posted and completion entries and reports them as credits.
  Configuration and UR requests from the links go from its non-posted queue
  to the register port, which takes one only while the local source has
  room for its completion (``cpl_space``).
- Flushed requests do not use the register port. The sink keeps four UR
  records (the completion fields of the request) for each requester port,
  in a queue of their own. It takes a request from an egress port
  (``ur_req[e]``) while the requester port has a free record, and one from
  the ingress buffer of port ``p`` (``ur_flush[p]``) only while fewer than
  two records of ``p`` are held. A request in a UR set waits at no cost to
  others, while one at ``cps_tx`` holds up the rest of that egress buffer,
  so two records of every port are kept for the egress ports. The sink takes
  one request a cycle, logs the UR in the requester port's function and
  hands the records to the local source.
- An ingress buffer's turn is a registered one-hot ``ready``, given round
  robin to a buffer whose port will still have a free record in the next
  cycle. An egress handover is taken round robin in a cycle that is not a
  buffer's turn, and after a buffer's take a waiting egress handover gets
  the next cycle, so neither path starves.
- The local source offers completions as ingress ``LOCAL_PORT``, on
  ``cps_cand_if``, ``cps_accept_if`` and two streams. Every TLP it makes is
  one beat. It offers the head of its completion queue and the record at
  the head of every port's record queue, each in the slot of its egress and
  VC. When the completion queue head and a record name the same slot, the
  one that did not go last is offered. Every offer is withheld for the cycle
  after any pop, and an accept is matched to the head that its slot offered
  in the cycle before. Records of different ports may be accepted in one
  cycle, one on each VC.
- A record whose port is not reported up is not offered, because its
  completion would be sunk there. It is popped without a completion once no
  earlier offer of it can still be granted or accepted, that is two cycles
  after its last offer. A record is therefore popped exactly once, by its own
  accept or by this rule.
- The completer ID of a UR record is that of the receiving port's function:
  the captured bus and device number for port 0, and the upstream bridge's
  secondary bus with device ``p - 1`` for a downstream port ``p``.
- ``local_queued[p]`` is high while an entry of the non-posted queue, of the
  records or of the completion queue will complete to port ``p``, and while
  a ``ur_req`` or ``ur_flush`` handover for a request from port ``p`` waits.
- Routing registers are copied to ``cps_route_if`` through one register
  stage. The completion of a configuration write leaves the local source
  only after the new value is in ``cps_route_if``. The copy includes the
  SERR# Enable of every command register (``serr_en``) and bridge control
  (``bridge_serr_en``), which route stage 1 of ``cps_rx`` reads for
  received error messages.

Messages
~~~~~~~~

``cps_cfg_msg`` holds everything that makes the switch send a message of
its own. It offers one message at a time to the local source, which keeps
it in a single message entry until the entry has been accepted. Handing a
message to the entry is the point at which it is made.

- Each function raises ``msg_set`` for ERR_COR, ERR_NONFATAL or ERR_FATAL
  in the cycle in which it records an error that the reporting rules let
  through. The AER unit applies the mask, the severity and the Device
  Control and SERR# enables, and a downstream function also needs function
  0's bridge-control SERR# Enable (and its command SERR# Enable for the two
  uncorrectable kinds).
- ``cps_cfg_msg`` keeps one pending flag per function and kind. A flag is
  cleared when its message is handed to the entry. An error recorded in that
  same cycle sets the flag again, so every error is followed by a message
  that leaves after it. A pending flag of a downstream function is also
  cleared while function 0's enables stop its kind, because the message is
  sent only while they allow it.
- The local sink reports every Assert_INTx, Deassert_INTx (local routing)
  and PME_TO_Ack (gathered routing) that ends in it, with its code and
  receiving port. Other messages are consumed as before.
- The four wires of each downstream port are flops, cleared while the port
  is not reported up. The upstream wires are an OR of the swizzled port
  wires, and a fifth register per wire holds the state last sent. A wire
  whose state differs from the last sent one requests a message, which
  carries the current state and updates the last sent state at the handoff.
  A change that is undone before the handoff therefore sends nothing.
- PME_Turn_Off is seen when it is linked into the broadcast queue of port
  0 (``up_voq``), which happens only once it has arrived good. The gather
  then loads the set of downstream ports that are reported up. A port
  leaves the set when a PME_TO_Ack arrives from it or when it stops being
  reported up. An empty set adds one to a count of PME_TO_Ack owed upstream,
  so a PME_Turn_Off with no port up is answered one cycle later. A second
  PME_Turn_Off reloads the set. The count, with the one answer that the
  local source may hold, stops at ``NUM_PORTS - 1``, which only a root
  complex that repeats PME_Turn_Off without waiting for its answers can
  reach.
- The cue reaches the gather 5 cycles (``TURN_OFF_LAG``) after the
  PME_Turn_Off's last beat was at the pins: the receive pipeline to the
  enqueue, and the cue register. The set is loaded with the ports that were
  up in every one of those cycles, from a chain of five registers that AND
  ``port_up`` along, so it holds the ports up when the message was at the
  pins less those that have gone down since.
- The requests (three per function, four wires and the owed PME_TO_Ack) are
  served round robin, so a wire that keeps toggling cannot starve the
  error messages.
- Every pending flag, wire, last sent state and the gather are reset by
  ``pcie_rst_n``, that is by a core or a hot reset.

The message entry is offered in its own candidate slot, the posted class of
egress 0 on VC0. The completion queue and the UR records use the completion
class, so a message passes completions that wait for credits and never holds
one back. The message slot is withheld in the cycle of its own pop, as the
other two heads are, and an accept of the posted class is always the
message. A message is a one-beat TLP with a 4-dword header and no data, and
its requester ID is taken at the handoff: the captured bus and device for
function 0, INTx and PME_TO_Ack, and the upstream secondary bus with device
``p - 1`` for function ``p``. The entry counts in ``local_queued[0]``.

ERR_COR, ERR_NONFATAL and ERR_FATAL received on a downstream port are
marked by the decode of ``cps_rx`` (``err_msg`` and ``err_uncor`` in
``rx_dest_t``). Route stage 1 registers whether both bridges pass them, and
route stage 2 sends a message that they stop to the local port as a
consumed message instead of to port 0.

Safety registers
~~~~~~~~~~~~~~~~

``cps_cfg_vendor`` holds CONTAIN, the injection register and the parity
error counters, all reset by ``rst_n`` only. The units' pulses reach it
through one register in ``cps_top``.

- CONTAIN takes the OR of the containment pulses of the crossbar and the
  egress ports. A port contained in the cycle of its APB release stays
  contained.
- The injection command carries ``armed``, a ``fresh`` pulse and a ``tag``
  that flips with every write that leaves an injection armed. The hop that
  makes the injection reports it with the tag it saw, and only a report with
  the current tag clears INJECT_ARM, so a report of a replaced arming clears
  nothing. Each hop keeps a spent flag, set when it makes an injection and
  cleared by ``fresh``, which keeps it to one injection while INJECT_ARM
  takes the three cycles to clear. The spent flag and the report live in
  ``cps_inject_shot``, one instance per hop.
- A write that asks for an arming with a hop or kind of 3, or a port of
  ``NUM_PORTS`` or more, arms nothing and sets INJECT_REFUSED, a flop beside
  the command.
- The counters add the pulses of one cycle (one per egress) in a first
  register and count them into the 16-bit saturating counters in the next. A
  clear in the cycle of an addition counts that addition from zero.
- A hot reset must not lose a report that is on its way. The report
  registers at each hop (``contain``, ``found_hdr``, ``found_pay``) and
  ``cps_inject_shot`` are reset by ``rst_n`` (the units' ``report_rst_n``),
  not by ``pcie_rst_n``, and FAULT is also set from the added counts. The AER
  event of such an error goes through ``cps_xbar_event``, which a hot reset
  clears, so it may be lost.

Link-down flush
---------------

A port that is reported down sinks everything at its ``cps_tx`` output, so
its buffer drains at one beat a cycle. Its queues in the ingress buffers
drain as well: posted TLPs and completions through the crossbar to
``cps_tx``, non-posted requests into the UR set of their own ingress. Every
non-posted request goes to the local sink, from the UR set on ``ur_flush``
or, if it had already been accepted, from ``cps_tx`` on ``ur_req``, and comes
back as a UR completion from the local source. Completions go to the port
that received the request, which is never the port being flushed, since no
port forwards a request to itself. A record for a port that is itself not
reported up is popped without a completion, and the record, or the handover
waiting on ``ur_req`` or ``ur_flush``, holds that port's up report until it
has gone. A port whose link goes down therefore never receives a UR
completion for a request it sent before. A port takes no TLP until it is
reported up, so every completion and UR completion flushed at a port that is
not reported up belongs to a request from before its link went down.

We checked that the flush cannot wait for itself. The chain a flushed
request follows is:

1. The queues of the down port never wait. A request leaves them for the UR
   set of its ingress, and every other TLP for ``cps_tx``, whose buffer room
   was reserved at the accept. Only the output register of ``cps_tx`` waits
   for the ``ur_req`` slot.
2. A handover is taken when its requester port has a free record. The
   records are separate from the non-posted queue, so no record waits for
   the register port or for ``cpl_space``.
3. A record leaves when its completion is accepted, or unoffered when its
   port is not reported up. The local source offers every port's record
   next to the completion queue head, so neither a configuration completion
   nor another port's record holds it back.
4. The completion is granted at the requester's egress with that egress's
   completion credits, which its link partner returns. It is sent whatever
   the power state of that port, and the offer counts as traffic there, so
   a link in L1 is woken for it.

A link partner that holds ``tx_ready`` low, or withholds completion
credits, therefore delays only the UR completions to its own port. Its
records fill, the requests behind them wait in the UR set of its own
ingress with their entries and NPH credits, and the partner can send no
more requests than its NPH credits allow. The down port's queues still
empty, and the port is reported up without waiting for that partner.

One dependency remains, and it is bounded by the egress buffer. A request
that was accepted for the port before its link went down is handed over from
the output register of ``cps_tx`` in buffer order. When its requester has no
free record, the requests behind it in the same buffer wait as well, up to
``EGRESS_BUFFER_TLPS`` (16) TLPs, and the port is not reported up until that
buffer has drained. Requests in other egress buffers and in the UR sets do
not wait for it.

A broadcast from the upstream port goes only to the downstream ports
reported up in its route stage, and a port that stops being reported up
leaves the target set of every broadcast linked behind the head of its
queue. Only the copy pending at the head is flushed at the port's
``cps_tx``, and it holds the port's report until it has gone, once. A
broadcast therefore never delays the report of a port that was not up at
its route stage, and a port never receives a broadcast routed before its
link went down.

In earlier design steps the crossbar was held on the beat that hands a
request over, which closed a cycle through the local source's stream, and
the UR records shared one queue in arrival order, so one stalled partner
held the UR completions of every port.

Power
-----

``cps_pm`` runs one idle timer, one L1 request and one receive clock enable
per port. ``cps_pm_activity`` in ``cps_top`` gathers each port's traffic
from signals that already exist between the units. It gives ``cps_pm`` two
bits a port: ``rx_wake`` for an RX beat or a credit return, and ``busy`` for
an RX beat or any traffic held in the switch. The credit returns it sees are
those of the slice's side, a cycle after the buffer frees the TLP.

- On the ingress side, ``rx_valid``, the ingress write (``wr_valid``,
  ``end_valid``), registered credit returns (``ret_hdr``, ``ret_data``), any VOQ or
  broadcast head of the port's buffer and the valid of its two read streams.
- On the egress side, any VOQ head for the port in any ingress buffer, a broadcast
  copy still pending for it, an eligible local-source candidate for it, its
  grant, the crossbar's beat or accept towards it, ``cps_tx`` not idle, and
  ``tx_valid``.

A TLP between the pop from its VOQ and its first beat at the crossbar shows
only as the stream's or the grant's valid. A gap of a cycle there only delays
the fall of ``l1_req``, because the TLP shows again before it needs the link.

A credit return is left out of ``busy``, so ``rx_wake`` without ``busy``
is a lone credit return and ``rx_wake`` with ``busy`` is a beat. When a
return meets held traffic, only the return is reported for that cycle, and
the held traffic shows again in the next one. ``cps_pm`` extends each kind
by a settle counter per port, loaded as follows.

========================== ======= ==================================================
event                      cycles  covers
========================== ======= ==================================================
RX beat                    6       four cycles to the buffer write, or six to a
                                   discard at the ``rx_fc_*`` counters
lone credit return         1       the allocated registers of ``cps_rx_credit``
                                   before the counters change
port not reported up       8       the receive pipeline and counters settling after
                                   the report
========================== ======= ==================================================

The counter keeps the larger of its remaining count and a new load, and a
core reset clears it. A port has traffic while ``busy``, ``rx_wake`` or
the counter is set, or while it is not reported up. ``cps_pm`` takes
``port_up`` as its port state for this, for the requests and for the clock
enables.

The request path has fixed latencies. The traffic is registered, so the idle
counter of cycle ``n`` counts the quiet cycles up to ``n - 2`` and is cleared
by a cycle in which the port is not reported up. The request of cycle ``n``
is registered from cycle ``n - 1``:

- ``l1_req[p]`` is high when, in cycle ``n - 1``, the port is reported up,
  there was no traffic in ``n - 2``, no refusal is in force, and either
  L1_ENABLE and a counter at or above IDLE_TIME, or D3hot;
- for port 0, every downstream ``link_state`` of cycle ``n - 2`` is L1 or
  down;
- the port is reported up in cycle ``n`` itself. The registered request is
  ANDed with ``port_up`` at the output, because ``rx_fc_valid`` follows the
  report and falls in the first cycle of a slice reset.

PM_STATUS shows the request after that AND.

``cps_pm_slot`` builds the refusal in four registered stages: the pin
register of ``ptp_time_ns``, the horizon ``ptp_time_ns + L1_WINDOW + 18``,
one start and one horizon comparison per egress, and the OR over egresses
per port. The refusal in force in cycle ``m`` thus compares the slot of
cycle ``m - 2`` with the time of cycle ``m - 4``. The pin register takes the
input delay of ``ptp_time_ns`` off the 64-bit add, and its cycle is in the
margin (2 ns against a 1.876 ns cycle). Each 64-bit comparison has a cycle
of its own to meet the clock. Every stage resets to refusing, and the
horizon stays at its reset value until the pin register holds a real time,
so no request can slip through before the pipeline holds a real comparison.

A slot leaves ``prot_slot`` up to 22 ns before its end, so the refusal of
its egress and of the ports it names is held after it leaves. The look-ahead
drops a slot in the fifth cycle after a ``ptp_time_ns`` value plus 22 ns has
reached the slot's end. ``cps_pm_slot`` sees the leave as a start that moves
on while ``prot_slot`` stays valid, with the old start below the leave
bound, which is ``ptp_time_ns`` of five cycles before plus 22 ns. That bound
is never below the slot's end and at most one ``ptp_time_ns`` step above it.
The egress keeps the bound and the names, and the hold stays in force while
the bound is above ``ptp_time_ns`` of the cycle before. The hold joins the
OR over egresses with the near slots. The start comparison is registered a
cycle ahead, against the bound of the next cycle, so that the leave does not
wait for a 64-bit comparison after the bound register. The checker asserts
that it equals the comparison it replaces.

The five cycles are the look-ahead's latency from ``ptp_time_ns`` through
``cps_tas_common``, the walk retire, the look-ahead register and
``prot_slot``. If that path became shorter, the bound could fall below the
end, so a change there must change ``SLOT_LEAVE_CYCLES`` too. A longer path
only keeps the refusal longer.

Receive clock gates
~~~~~~~~~~~~~~~~~~~

Each port's ``cps_rx`` runs on its own gated clock from a ``cps_clock_gate``
wrapper (a latch open while the clock is low, then an AND). Its enable
``rx_clock_en[p]`` is high in the cycle of every wake event, and in the eight
cycles after an RX beat or a cycle with the slice in reset. A wake event is
an RX beat, a credit return from the register ahead of the slice, or a cycle
with the slice in reset. The enable takes ``rx_valid`` in the same cycle,
because the slice takes a beat in every cycle and has no time to wake. Eight
cycles cover the receive pipeline, in which a beat reaches the buffer write
four cycles after the pins and a discard settles the credit counters two
cycles later. A lone credit return needs the clock in its own cycle only,
because the slice adds it to its counters at once, and the counters show it
at the pins in the next cycle.

The enable must meet the setup check of the gate's latch. The buffer's own
return ends a path from the crossbar's egress head, which missed that check
by 534 ps in the small build, so the gate takes the registered return
instead. The enable thus comes from ``rx_valid``, the slice reset, the return
register and the wake counter, each a few gates from a register or a pin.
The return register costs the counters no cycle, because the slice adds the
returns to its counters as they arrive.

Every register of ``cps_rx`` is behind the gate, its beat registers and its
credit counters included, so an idle receive slice clocks nothing. The
data registers of ``cps_buf``, the crossbar and ``cps_tx`` are still on the
free clock, but each loads only with a valid beat. ``cps_ord`` loads its
credit copies and candidates only while a store VC of its port holds or
receives a TLP.

The testbench observes the data-register enables of slice ``p`` in
``cps_top`` as follows. All of them must be low in every cycle for a slice
without traffic.

======================================= ===========================================
signal                                  data registers it stands for
======================================= ===========================================
``rx_clock_en[p]``                      every register of ``cps_rx``, through the
                                        clock gate ``g_port[p].u_rx_clock_gate``
``ingress[p].wr_valid``                 the buffer's head and data store writes
``stream[2p+v].valid``                  the buffer's read stream and the crossbar
                                        input register of that stream
``egress[p].valid``                     the crossbar output register and the
                                        ``cps_tx`` input
``tx_valid[p]``                         the ``cps_tx`` output register
``g_port[p].u_ord.u_vc0.load_enable``   the credit copies, eligibility and
                                        candidates of ``cps_ord`` on VC0
``g_port[p].u_ord.u_vc1.load_enable``   the same on VC1, with the admission copy,
                                        offers and refusal marks
======================================= ===========================================

The gated clock is made by continuous assignments from ``clk``, so a register
behind the gate samples in the same time step as the registers on ``clk``
and sees their values from before the edge. Every register on either clock
is written with nonblocking assignments. The latch changes only while the
clock is low, so the gated clock cannot glitch. The unit test checks both
with a register behind a gate sampling a counter on the free clock. The
synthesis lint keeps the wrapper a black box, and warns that the registers
behind it read registers of the same edge, which the library's clock gate
cell resolves.

Latency budget
--------------

First header beat at the RX pins in cycle T, idle queues.

====== ============================================================================
cycle  work
====== ============================================================================
T+1    input register
T+2    decode and checks
T+3    route stage 1
T+4    route stage 2, parity, descriptor
T+5    head store write, VOQ enqueue
T+6    eligibility register in cps_ord
T+7    grant register in cps_tas
T+8    accept, pop, head store read address
T+9    head store read data, stream offers beat 0
T+10   crossbar input register
T+11   crossbar output register
T+12   egress buffer bypass into the read-ahead queue
T+13   last-hop check, EP patch, cps_tx output register, first beat at the TX pins
====== ============================================================================
