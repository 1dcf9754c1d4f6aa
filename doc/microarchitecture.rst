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
  the TLP, which is the VC of the TLP on its ingress link. At an egress the
  link VC is ``desc.vc & vc1_en[egress]``. A TC maps to store VC 1 only when
  the TC-to-VC map says VC1 and the ingress port has VC1 enabled.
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
  queues to a down port drain (posted and completions discarded, non-posted
  handed to the local sink as UR records).
- ``port_up[p]`` is the report that every other unit uses (routing in
  ``cps_rx``, credits and sinking in ``cps_tx``). It falls with
  ``slice_rst_n[p]`` in the same cycle. It rises only after ``p`` has been
  drained for ``SETTLE_CYCLES`` (8) consecutive cycles with its slice out of
  reset. Drained means that ``queued[p]`` is low (no ingress buffer, local
  sink or local source entry holds a TLP for ``p``) and ``egress_idle[p]`` is
  high (nothing accepted for ``p`` is unfinished in the crossbar or
  ``cps_tx``). The eight cycles cover a TLP routed just before the report
  fell, which reaches its queue up to four cycles later, and a completion
  passing through the two stages of the register port.
- ``cps_xbar`` takes ``src_rst_n[i]`` of every source. A stream whose source
  is in reset is treated as ending: a TLP already started at an egress is
  ended with ``abort``, and one matched but not started is delivered as a
  single ``abort`` beat so that the egress gives back its credits.

Ingress pipeline: cps_rx
------------------------

One beat a cycle, no back-pressure (``rx_ready`` is high whenever the slice
is out of reset).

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
- The Length check runs per beat. Beats past the end given by Length are not
  written, and the end event then carries ``END_ERR`` when the eop arrives.
  An eop before Length is an ``END_ERR`` end with the last beat.
- ``cps_rx`` owns the CREDITS_ALLOCATED counters. They start at the
  advertised values of ``cps_pkg`` when the slice leaves reset and advance by
  the returns of ``cps_ingress_if.ret_*`` and of its own discards.
- Error events with the header go to ``cps_cfg`` on ``cps_event_if``.

Buffer: cps_buf
---------------

Per store VC: a head store (beat 0 of each TLP with lane parity) in 1R1W
register files, a data store (beats 1 to n-1, two beats a cell) in a
single-port RAM, a free list of head entries and one of cells, next-cell
links, descriptors and VOQ next links in flops.

- Enqueue. A TLP is linked into its VOQ (``egress``, ``vc``, ``cls``) either
  at its sop, if a spare is free (cut-through), or at its good eop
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
  VC. Its head is offered to every downstream egress in ``bcast_pending``;
  each accepted copy clears one bit and the entry is freed after the last.
- Dequeue happens in the cycle of the accept on ``cps_accept_if`` (the
  crossbar's answer to a grant). The popped TLP joins the stream of its VC.
  ``cps_voq_if.deq_*`` reports every pop in the same cycle.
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
  ``e``, while a broadcast copy for ``e`` is pending, and from the sop to the
  end of a TLP being received for ``e``. The last term covers a
  store-and-forward TLP, which is linked only at its eop. ``cps_top`` ORs
  the bit over the ingress ports for the up report.
- The list state of the queues is held in arrays of ``2**LIST_W`` entries,
  so that every value of a list index reads an entry. Only the first
  ``NUM_EGRESS * NUM_CLS + 1`` are ever written, and the checker asserts that
  every enqueue and accept names one of them.
- A TLP is freed after its last beat (or its abort beat) has been taken by
  the crossbar. Its credits are returned when it is freed if its end status
  is known and is ``END_GOOD`` or ``END_ERR``; if the end has not arrived
  yet, the return waits for it; an ``END_NULL`` TLP returns nothing.
- A cell freed by the stream passes through a register on its way to the
  free list, so it is back on the list in the cycle after the beat that
  frees it. A cut-through TLP's spare comes back in that cycle too. The
  TLP's credits are still returned in the cycle of its free, because
  ``cps_rx`` holds a returned credit for two registers before it shows at
  the ``rx_fc_*`` counters, so the cell is on the list before the partner
  can use the credit. Returning the credits a cycle later as well cost the
  large build 0.2 % of throughput (89.9 % at seed 11).

Ordering: cps_ord
-----------------

One instance per ingress port. It keeps, per (egress, store VC), a posted
enqueue counter and a posted dispatch counter, and per head entry the stamp
of non-posted and completion TLPs and a sticky *reached* bit.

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
  in both directions.
- A head is eligible when it is valid and not killed, ordering allows it,
  the egress has the credits (``cps_credit_if``, registered inside
  ``cps_ord`` for timing, so two cycles old), and it was not dispatched in
  this cycle. The scheduler never grants a candidate whose grant is in
  flight, so one cycle of masking is enough. Eligibility is registered;
  ``cps_cand_if`` carries it with the head descriptor.
- The descriptor and stored bit on ``cps_cand_if`` are registered with the
  eligibility (the broadcast copy's where the posted queue offers it). A
  head changes only by a pop, and every pop (accepted, killed or a
  broadcast's last copy) clears the next eligibility, so an eligible
  candidate's descriptor is always that of the live head. The checker
  asserts this. The stored bit can show a cycle late, which only keeps the
  guard window for that cycle.
- Blocked ports are not gated here, because ``cps_rx`` discards or completes
  whatever is routed to them.

Egress scheduler: cps_tas
-------------------------

One per egress, the last for the local sink. In each cycle in which the
crossbar says ``may_grant``, it picks one eligible candidate among all
ingresses and store VCs and registers it as the grant.

- Credits are checked exactly at the grant: the candidate's header and data
  credits must fit what ``cps_credit_if`` reports less what the grant still
  in flight (``gnt_valid`` this cycle) will take if it is accepted. The
  credits are consumed in ``cps_tx`` at the accept, so they show in
  ``cps_credit_if`` from the next cycle on. The data check is one
  comparison of the candidate's credits plus those of the grant in flight
  against the pool, one bit wider than the counters. A candidate without
  data always passes it.
- A candidate is not granted again while its own grant is in flight.
- Only candidates that the schedule's gate opens take part. Of those, VC1
  (link VC) candidates are served before VC0. VC0 is served by weighted round
  robin over ingress ports with the egress's weights from the registers;
  within one ingress, posted, completion and non-posted take turns. The
  VC1 and VC0 winners are picked side by side, and whether any VC1
  candidate is ready chooses between them last.

Each egress port's ``cps_tas`` sits in a ``cps_tas_egress`` with its
time-aware part, ``cps_tas_sched``. The local sink's arbiter has no schedule,
so its gate is always open and its weights are equal.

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
- The gate of a candidate comes from registered allowances and this cycle's
  backlog and stream busy time, so the gate is the last step before the
  arbiter. The allowances are the time to the limiting slot, and to the end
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
- The backlog is ``egress_backlog_dw`` from ``cps_tx`` at 4 bytes a dword,
  8 bytes for every TLP accepted for the egress whose eop has not left the
  pins, and the grant in flight at its beats. ``cps_tx`` counts an accepted
  TLP from the cycle after the accept (``ACCEPT_TO_BACKLOG``), which is the
  cycle in which the grant in flight stops counting. The TLP count restarts
  whenever the backlog is empty, so a TLP that ``cps_tx`` drops does not hold
  it up.
- The backlog assumes that what is accepted leaves from the guard time on,
  which fails for a TLP that starts late. Each egress therefore also keeps a
  bound of when its link is free, in bytes of link time from the guard time
  with 8 fraction bits. At every grant it takes the winner's end: what the
  guard saw ahead of the winner (registered from the decision) plus its
  length, or the guard window when its tail was not stored. It keeps that
  end only once the grant is accepted, and it drains by 15/8 of the rate a
  cycle. The drain is registered, so a LINK_RATE write reaches it a cycle
  later. The guard takes the later of the bound and the backlog.
- ``cps_tas_common`` mirrors the crossbar's queues from the accepts, the
  buffer reads and the beats that reach each egress: per egress the beats
  matched and not yet moved, per stream the cycles until it has sent what it
  accepted. A TLP counts the beats matched ahead of it on its egress and the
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
  its queue is empty, or when it holds one TLP that has started and has at
  most ``ACC_TAIL`` beats left to send.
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
  stays busy meanwhile. In the small build the ingress has VC1 data credits
  for about one TLP of a class (``VC1_SCARCE``), so a VC1 stream there takes a
  grant from any egress and its partner can send the next VC1 TLP sooner.
- Among the grants it may take, a stream prefers egresses whose buffer room
  is at least ``HUNGRY_ROOM`` (less than two largest TLPs reserved), then
  goes round robin.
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

The matching cannot deadlock. Every stream and every egress serve their TLPs
in accept order, and an egress grants only with buffer room reserved for the
TLP, so the egress interface never holds back a TLP that enters the buffer.
The oldest accepted TLP is therefore at the front of both its queues and
moves one beat a cycle once its data is in the ingress buffer. A stream has
at most one TLP that has not started, behind one that is already moving.

Egress: cps_tx
--------------

``cps_tx`` sits between the crossbar and the TX stream. Every TLP whose
credits were consumed goes through its egress buffer, and the last-hop check
acts where the buffer is read.

========================== ========================= ==========================================
unit                       contents                  size (large, small)
========================== ========================= ==========================================
``cps_tx_credit``          CREDITS_CONSUMED, records ``EGRESS_BUFFER_TLPS`` (16) records
                           of accepted TLPs
``cps_tx_buffer``          register file, bypass,    ``EGRESS_BUFFER_BEATS`` (64, 128) beats,
                           read-ahead queue          queue of 4
records in ``cps_tx``      one per buffered TLP      ``EGRESS_BUFFER_TLPS`` (16)
========================== ========================= ==========================================

- Credits. CREDITS_CONSUMED per link VC and type advance at the accept.
  ``cps_credit_if`` reports free header credits as a count clipped to
  ``HCRD_W`` bits and free data credits clipped to ``DCRD_W`` bits, computed
  from the next counter values with the base specification's modular test.
  It reports all ones while the partner's limit is infinite or the link is
  down. Accepts count from two cycles after the link comes up.
- Reservation. The accept reserves the TLP's beats plus one (an ingress
  nullify can end a TLP with an extra abort beat) and one record. Beats are
  released as they leave the buffer, the rest of the reservation when the
  TLP's last beat leaves, and all of it when a TLP is sunk at the input.
  ``beat_room`` and ``tlp_room`` report what is left.
- Entry. A TLP enters the buffer when its credits were consumed and the link
  is up at its sop. Its record (link VC, class, data credits, beats, ``hdr4``,
  ``ep``, source port and dword count) is written from the accept record in
  ``cps_tx_credit`` and the descriptor at the sop. The beat is stored with its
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
  state is ``LINK_DOWN``. From the next cycle a TLP received on that port is
  dropped whole if its sop has not passed the output, and otherwise ends with
  ``tx_nullify`` at its next beat there, even when all of it is already in the
  buffer. So no TLP in flight from a port that went down leaves as good data
  later than the beat in the output register. A Secondary Bus Reset alone does
  not do this, because the TLPs it leaves in the buffer are whole.
- Give-back. A dropped or nullified TLP gives back the credits in its record,
  never the ones its header claims. A link going down clears the charged bit
  of every record, so no give-back crosses a link-up.
- Output register. The checked beat is registered and held for ``tx_ready``.
  Data registers load only with valid beats.
- Link down. While ``link_up`` is low every beat in the buffer and output
  register leaves without reaching TX, and every TLP whose sop reaches
  ``cps_tx`` is sunk at the input. A good non-posted request is handed to ``cps_cfg`` on
  ``cps_hdr_if`` for a UR completion once its end has arrived good, whether
  it was sunk at the input or in the buffer. Only one whose sop has already
  left on TX is not. The request's header carries the EP patch. The output
  side has the UR slot first, and only the beat that hands a request over
  waits for it.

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
``egress_tlp_room`` to the crossbar, and ``src_down`` from ``ingress_down``.

Configuration: cps_cfg
----------------------

Eight Type 1 functions (four in the small build), the APB slave and one
register port, the local sink and the local source.

- The local sink takes TLPs from egress ``LOCAL_PORT`` into separate posted,
  non-posted and completion entries and reports them as credits.
  Configuration and UR requests from the links go from its non-posted queue
  to the register port, which takes one only while the local source has
  room for its completion (``cpl_space``).
- Flushed requests do not use the register port. The sink takes them from
  ``ur_req[p]`` round robin into its own queue of eight UR records (the
  completion fields of the request and the port that received it), logs the
  UR in that port's function and hands the records to the local source.
  ``ur_req[p].ready`` is low only while the record queue is full.
- The local source offers completions as ingress ``LOCAL_PORT``, on
  ``cps_cand_if``, ``cps_accept_if`` and two streams. Every TLP it makes is
  one beat. It has two heads, the head of its completion queue and the UR
  record at the head of the sink's queue, and offers each in the slot of its
  egress and VC. When both name the same slot, the one that did not go last
  is offered. Every offer is withheld for the cycle after any pop, and an
  accept is matched to the head that its slot offered in the cycle before.
- The completer ID of a UR record is that of the receiving port's function:
  the captured bus and device number for port 0, and the upstream bridge's
  secondary bus with device ``p - 1`` for a downstream port ``p``.
- ``local_queued[p]`` is high while an entry of the non-posted queue, of the
  record queue or of the completion queue will complete to port ``p``.
- Routing registers are copied to ``cps_route_if`` through one register
  stage. The completion of a configuration write leaves the local source
  only after the new value is in ``cps_route_if``.

Link-down flush
---------------

A port that is reported down sinks everything at its ``cps_tx``, so its
queues drain at one beat a cycle. Every non-posted request that it sinks
goes to the local sink on ``ur_req`` and comes back as a UR completion from
the local source. Completions go to the port that received the request,
which is never the port being flushed, since no port forwards a request to
itself. A completion to a port that is itself reported down is sunk there,
and its entry holds that port's up report until it has gone.

We checked that the flush cannot wait for itself through configuration
traffic. The chain a flushed request follows is:

1. ``cps_tx`` of the down port holds the crossbar only on the beat that hands
   a request over, and only while its own ``ur_req`` slot is full.
2. The slot empties when the sink's record queue has room. The record queue
   is separate from the non-posted queue, so no record waits for the
   register port or for ``cpl_space``.
3. A record leaves when its completion is accepted. The local source offers
   it next to the completion queue head, so a configuration completion that
   waits for its egress does not hold it back.
4. The completion is granted at the requester's egress with that egress's
   completion credits, which its link partner returns, or with infinite
   credits when that egress is itself reported down.

In the earlier design step 2 shared the completion queue with configuration
completions to the upstream port, and that port's egress could wait for a
stream held by step 1, which closed a cycle.

One dependency remains. An egress sends its accepted TLPs in order, and a
stream may accept a grant while its current TLP is on its last beats. An
egress ``r`` can therefore wait for a stream whose current TLP is held at
step 1 of another egress. That wait closes a cycle only when the record
queue is full, every record in it completes to such an egress, and the
completion queue's head cannot take the freed slot either. The queue takes
eight records, so this needs eight flushed requests from requesters whose
egresses all wait behind held streams. A complete fix reserves a record
when a down egress grants a non-posted request, as credits are reserved,
so that step 1 never waits. That change is in ``cps_tx`` and the scheduler
and has not been made.

Power
-----

``cps_pm`` runs one idle timer, one L1 request and one receive clock enable
per port. ``cps_pm_activity`` in ``cps_top`` gathers each port's traffic
from signals that already exist between the units. It gives ``cps_pm`` two
bits a port: ``rx_wake`` for an RX beat or a credit return, and ``busy`` for
an RX beat or any traffic held in the switch.

- On the ingress side, ``rx_valid``, the ingress write (``wr_valid``,
  ``end_valid``), credit returns (``ret_hdr``, ``ret_data``), any VOQ or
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
lone credit return         2       the give and allocated registers of
                                   ``cps_rx_credit`` before the counters change
slice in reset             8       the receive pipeline settling after the reset
========================== ======= ==================================================

The counter keeps the larger of its remaining count and a new load, and a
core reset clears it. A port has traffic while ``busy``, ``rx_wake`` or
the counter is set, or while its slice is in reset.

The request path has fixed latencies. The traffic is registered, so the idle
counter of cycle ``n`` counts the quiet cycles up to ``n - 2`` and is cleared
by a cycle with the slice in reset. The request of cycle ``n`` is registered
from cycle ``n - 1``:

- ``l1_req[p]`` is high when, in cycle ``n - 1``, the slice is out of reset,
  there was no traffic in ``n - 2``, no refusal is in force, and either
  L1_ENABLE and a counter at or above IDLE_TIME, or D3hot;
- for port 0, every downstream ``link_state`` of cycle ``n - 2`` is L1 or
  down;
- the slice is out of reset in cycle ``n`` itself. The registered request is
  ANDed with ``slice_rst_n`` at the output, because ``rx_fc_valid`` falls in
  the first cycle of a slice reset.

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
``rx_clock_en[p]`` is high in the cycle of every wake event and the eight
cycles after it. A wake event is an RX beat, a credit return from the buffer
or a cycle with the slice in reset. The enable takes ``rx_valid`` in the same
cycle, because the slice takes a beat in every cycle and has no time to
wake. Eight cycles cover the receive pipeline, in which a beat reaches the
buffer write four cycles after the pins and a discard settles the credit
counters two cycles later.

Every register of ``cps_rx`` is behind the gate, its beat registers and its
credit counters included, so an idle receive slice clocks nothing. The
data registers of ``cps_buf``, the crossbar and ``cps_tx`` are still on the
free clock, but each loads only with a valid beat. ``cps_ord`` registers the
credits of every egress in every cycle and cannot be gated by its own port's
traffic.

The testbench observes the data-register enables of slice ``p`` in
``cps_top`` as follows. All of them must be low in every cycle for a slice
without traffic.

================================== =========================================
signal                             data registers it stands for
================================== =========================================
``rx_clock_en[p]``                 every register of ``cps_rx``, through the
                                   clock gate ``g_port[p].u_rx_clock_gate``
``ingress[p].wr_valid``            the buffer's head and data store writes
``stream[2p+v].valid``             the buffer's read stream and the crossbar
                                   input register of that stream
``egress[p].valid``                the crossbar output register and the
                                   ``cps_tx`` input
``tx_valid[p]``                    the ``cps_tx`` output register
================================== =========================================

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
