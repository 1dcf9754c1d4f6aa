Caracas-PSW interface specification
===================================

Caracas-PSW is the switching core of a PCI Express 4.0 switch. It connects
one upstream port (port 0) and seven downstream ports (three in the small
build) at their transaction-layer interfaces to the data link layer. TLPs are
routed between the ports as by a switch of virtual PCI-PCI bridges, on two
virtual channels, with parity on every 32-bit lane from ingress to egress.
This document specifies what is seen at the pins and in the registers. The
TLP formats, the routing of a PCI-PCI bridge, flow control and the ordering
table are those of the PCI Express Base Specification, Revision 4.0, and are
not repeated here.

Builds
------

============================== ========= =========
parameter                      large     small
============================== ========= =========
ports (upstream + downstream)  1 + 7     1 + 3
beat width (``W``)             256 bits  128 bits
dwords a beat (``D``)          8         4
link                           Gen4 x8   Gen4 x4
slot table entries per egress  256       64
core clock                     533 MHz   533 MHz
============================== ========= =========

``N`` below is the number of ports. Ports ``1`` to ``N-1`` are downstream
ports.

Pins
----

Per-port signals are arrays indexed by port. Every input is sampled and every
output changes on the rising edge of ``clk``.

=================== ====== ============ ============================================
signal              dir    width        meaning
=================== ====== ============ ============================================
``clk``             in     1            core clock
``rst_n``           in     1            synchronous core reset, active low
``rx_valid``        in     1 per port   a beat is offered
``rx_ready``        out    1 per port   the port takes beats
``rx_data``         in     W per port   beat data
``rx_sop``          in     1 per port   first beat of a TLP
``rx_eop``          in     1 per port   last beat of a TLP
``rx_dwen``         in     D per port   dword valid, one bit a lane
``rx_nullify``      in     1 per port   with ``rx_eop``: the TLP is nullified
``tx_valid``        out    1 per port   a beat is offered
``tx_ready``        in     1 per port   the data link layer takes beats
``tx_data``         out    W per port   beat data
``tx_sop``          out    1 per port   first beat of a TLP
``tx_eop``          out    1 per port   last beat of a TLP
``tx_dwen``         out    D per port   dword valid
``tx_nullify``      out    1 per port   with ``tx_eop``: the TLP is nullified
``rx_fc_valid``     out    1 per port   the credit counters below are valid
``rx_fc_ph`` ...    out    per VC       CREDITS_ALLOCATED (see Flow control)
``tx_fc_ph`` ...    in     per VC       CREDIT_LIMIT of the link partner
``tx_fc_inf``       in     6 per VC     the partner's credit of a type is infinite
``link_state``      in     2 per port   0 down, 1 L0, 2 L1, 3 recovery
``link_rst_req``    out    1 per port   the switch asks for the link to be reset
``l1_req``          out    1 per port   request to enter L1
``l1_ack``          in     1 per port   the link is in L1
``psel`` ...        in/out APB4         32-bit APB4 slave, 16-bit address
``irq``             out    1            an enabled status bit is set
``fault``           out    1            a safety fault was detected
``ptp_time_ns``     in     64           gPTP time in nanoseconds
=================== ====== ============ ============================================

The credit counters are ``rx_fc_ph``, ``rx_fc_pd``, ``rx_fc_nph``,
``rx_fc_npd``, ``rx_fc_cplh`` and ``rx_fc_cpld`` (and the same names with
``tx_``), with 8-bit header and 12-bit data counters for each of the two VCs.
``tx_fc_inf`` bits are ordered PH, PD, NPH, NPD, CplH, CplD from bit 0.

Each port's data link layer and the switch keep the following contract, on
which the link-down flush relies.

- ``link_state`` leaves 0 when the link starts flow-control initialisation.
- The data link layer starts InitFC only once ``rx_fc_valid`` is high.
- The switch lowers ``rx_fc_valid`` only with the port's slice reset
  (``link_state`` 0 or ``link_rst_req`` high), and either takes the link
  through DL_Down, so flow control is initialised again whenever
  ``rx_fc_valid`` rises.

TLP streams
-----------

- A TLP starts in lane 0 of a beat and at most one TLP is in a beat.
- Lane ``k`` carries dword ``k`` of the beat. In a lane the first byte of the
  dword on the link is in bits 31:24, so ``Fmt`` is bits 31:29 of lane 0 of
  the sop beat. Payload bytes follow the same rule.
- ``rx_dwen`` and ``tx_dwen`` are all ones in every beat but the last, where
  they mark the dwords of the TLP from lane 0 upwards.
- ``rx_valid`` and ``tx_valid`` may drop between the beats of a TLP, because
  the links pace the core clock.
- A beat moves when valid and ready are both high.
- A nullified TLP (``rx_nullify`` with ``rx_eop``) is discarded. It consumes
  no credit, and no part of it is delivered as good data.

``rx_ready`` is high in every cycle in which the port's slice is out of reset
(see Resets) and low otherwise. The switch never back-pressures a link
partner that respects its credits.

The switch may offer a TLP on ``tx_*`` before its tail has been received
(cut-through), so ``tx_valid`` may drop in the middle of a TLP. A TLP that
has begun on ``tx_*`` and cannot be completed as good data ends with an extra
beat that has ``tx_eop`` and ``tx_nullify`` set and ``tx_dwen`` all zero. Its
earlier beats have ``tx_dwen`` all ones.

Flow control
------------

Received TLPs
~~~~~~~~~~~~~

The switch advertises the following credits on every port. They are the
initial CREDITS_ALLOCATED values.

========= ====== ====== ====== ====== ====== ======
build, VC  PH     PD     NPH    NPD    CplH   CplD
========= ====== ====== ====== ====== ====== ======
large, 0   24     376    16     32     16     376
large, 1   6      96     2      8      4      64
small, 0   24     150    16     32     16     150
small, 1   6      34     2      4      4      32
========= ====== ====== ====== ====== ====== ======

- ``rx_fc_valid`` is high exactly while the port is reported up (see
  Link-down flush). While it is low the counters are zero, and in the first
  cycle in which it is high they hold the advertised values.
- CREDITS_ALLOCATED advances by a TLP's credits once the TLP's space is free
  and its eop has arrived without nullify. A nullified TLP returns nothing.
- A TLP that the switch discards (malformed, unsupported posted request,
  completion that nobody claims) returns its credits like any other.
- A TLP that needs more credits than the switch has allocated is discarded as
  a Receiver Overflow and returns nothing. So is a TLP whose first beat is
  taken while ``rx_fc_valid`` is low.
- Every data credit type that can carry a maximum payload (PD and CplD) is
  advertised with at least the 32 credits of a 512-byte payload.
- When every received TLP has left or been discarded, CREDITS_ALLOCATED of
  every type equals the advertised value plus the credits of every TLP
  received without nullify (modulo the counter width), less the credits of
  TLPs discarded as Receiver Overflow.

Sent TLPs
~~~~~~~~~

The switch keeps CREDITS_CONSUMED per VC and type and starts a TLP only when
the partner's limit allows it by the base specification's modular test, or
the partner's credit for that type is infinite. A TLP that ends nullified on
``tx_*`` is not counted, as the partner does not count it. The limits are
read in every cycle while the port is reported up (see Link-down flush), and
the counters restart at zero whenever the link goes down.

Virtual channels
----------------

The vendor capability holds one TC-to-VC map for the switch (TC_VC1) and a
VC1 enable per port. TC0 always maps to VC0. A port with VC1 disabled carries
every TC on VC0, and the link partner of a port with VC1 enabled must map the
TCs as TC_VC1 does.

- A TLP is received on the VC of its TC when its ingress port has VC1
  enabled, and on VC0 otherwise.
- A TLP leaves on VC1 exactly when TC_VC1 maps its TC to VC1 and its egress
  port has VC1 enabled, and on VC0 otherwise, whatever VC it was received on.
  This holds for each copy of a broadcast message and for the TLPs that the
  switch makes itself.
- The credits of a TLP are charged to the VC it leaves on. The order kept for
  it is that of the VC it was received on (see Ordering).
- The schedule counts a TLP as VC1 traffic when it was received on VC1 and
  leaves on VC1. A TLP received on VC0 is VC0 traffic on every egress, also
  where it leaves on VC1. The local port has no VC1, so the switch's own TLPs
  count as received on VC0.
- A TLP whose TC is not enabled in the TC enable mask of the vendor
  capability is malformed.

A TLP received on VC0 whose TC maps to VC1 waits at the head of its queue for
the VC1 credits of an egress with VC1 enabled, and the TLPs of its ingress
port and class queued behind it for that egress wait with it. VC1 traffic
takes those credits first, so the wait can last as long as VC1 traffic keeps
the egress's VC1 credits in use. A port that carries TCs mapped to VC1 should
therefore have VC1 enabled.

The map and the enables may be changed only while no TLP is in the switch.

Routing
-------

Each port's bridge registers (bus numbers, windows, command) are those of
its function in configuration space. A TLP is routed with the registers in
force when it passes the route lookup. A configuration write that changes
them completes only after the new values are in force at every port, so a
TLP that the requester sends after it receives the completion is routed by
the new values. A TLP received before that may be routed by either.

The upstream bridge is function 0. The bridge of downstream port ``p`` is
device ``p - 1``, function 0, on the upstream bridge's secondary bus. In the
rules below a window is enabled when the bridge's Memory Space Enable (for
memory and prefetchable windows) or I/O Space Enable (for I/O windows) is set
and its limit is not below its base. A bus range ``[secondary, subordinate]``
claims a bus number inside it.

From the upstream port
~~~~~~~~~~~~~~~~~~~~~~

======================== ===================================================
TLP                      destination
======================== ===================================================
memory, I/O, atomics,    downstream port whose enabled window contains the
message by address       address, if the upstream bridge's matching enable
                         is set; otherwise unsupported request
Type 0 configuration     the upstream bridge's function 0; other functions
                         unsupported request
Type 1 configuration     bus equal to the upstream secondary bus: device
                         ``d < N - 1`` function 0 is the bridge of port
                         ``d + 1``, anything else unsupported request;
                         bus equal to a downstream bridge's secondary bus:
                         device 0 is converted to Type 0 and forwarded to
                         that port, other devices unsupported request;
                         bus inside a downstream bridge's range: forwarded
                         unchanged to that port; otherwise unsupported
                         request
completion               port whose bus range claims the requester bus;
                         otherwise an unexpected completion
message by ID            port whose bus range claims the bus; the upstream
                         secondary bus ends in the switch; otherwise
                         unsupported request
broadcast message        every downstream port that is reported up; a
                         PME_Turn_Off also acts in the switch
local message            ends in the switch
message to the root      unsupported request
complex, gathered
======================== ===================================================

From a downstream port
~~~~~~~~~~~~~~~~~~~~~~

A memory or I/O request (atomics included) from downstream port ``p`` is
forwarded only while ``p``'s bridge has Bus Master Enable set, and to the
upstream port only while function 0 has it set too. Otherwise it is an
unsupported request. Bus Master Enable has no effect on completions and
messages.

======================== ===================================================
TLP                      destination
======================== ===================================================
memory, I/O, atomics,    another downstream port whose enabled window
message by address       contains the address; unsupported request when
                         ``p``'s own enabled window contains it, or when the
                         upstream bridge's enabled window of that type
                         contains it but no downstream window does; the
                         upstream port otherwise
configuration            unsupported request
completion               another downstream port whose bus range claims the
                         requester bus; the upstream secondary bus or ``p``'s
                         own range: unexpected completion; the upstream port
                         otherwise
message by ID            as a completion, with an unsupported request where a
                         completion would be unexpected
message to the root      the upstream port; ERR_COR, ERR_NONFATAL and
complex                  ERR_FATAL only while the bridges' SERR# enables
                         allow it (see Error messages), and otherwise end in
                         the switch
local message            ends in the switch (INTx is collapsed there)
gathered message         ends in the switch (PME_TO_Ack is gathered there)
broadcast message        malformed
======================== ===================================================

Forwarding to a port whose link is down is an unsupported request for a
non-posted request, and discards a posted request or a completion. Such a
discard, and that of a posted request or completion flushed from a queue, logs
no error. The same holds for a downstream port whose function is in D3hot,
except that configuration requests and broadcast messages are still forwarded
to it. Completions that the switch makes itself are sent whatever the power
state of the port they go to. D3hot of function 0 and D3hot of the receiving
port have no effect on forwarding.

Software must not program overlapping windows or bus ranges. The
destination of a TLP that two of them claim is not specified.

A Type 1 to Type 0 conversion changes only bit 0 of the Type field. A TLP
with a digest keeps its ECRC, which is still valid because that bit is a
variant bit of the ECRC.

Outcome of an unsupported request: a non-posted request is completed by the
switch with status UR, with the completer ID of the function of the port
that received it, and a posted request is discarded. Both are logged (see
Errors). An unexpected completion is discarded and logged.

Checks on received TLPs
~~~~~~~~~~~~~~~~~~~~~~~

A malformed TLP is discarded and logged. A TLP is malformed when:

- ``Fmt`` and ``Type`` are a reserved combination, or the TLP has a prefix;
- the dwords received differ from the header, ``Length`` and digest (``TD``)
  sizes, that is the eop comes early or late;
- the payload exceeds the Max_Payload_Size of the receiving port's function
  (at most 512 bytes);
- a memory request crosses a 4 KB boundary;
- a memory request of one dword has a non-zero last byte enable, or one of
  more than one dword has a zero first or last byte enable;
- configuration, I/O and the messages that must use TC0 carry another TC, or
  the TC is not enabled;
- a broadcast message comes from a downstream port.

Further rules:

- I/O and configuration requests with a Length other than 1 or a non-zero
  last byte enable are malformed. The 4 KB rule applies to atomics too. The
  operand size and alignment of atomics are not checked.
- A message routed by ID is matched against the upstream secondary bus
  before the downstream bus ranges.
- Configuration, I/O and every message other than a vendor-defined message
  must use TC0.
- The deprecated TCfgRd and TCfgWr types are malformed. Their credits are
  returned as for a reserved type.
- MRdLk is an unsupported request, completed with a CplLk of status UR. A
  received CplLk or CplDLk is an unexpected completion.
- A poisoned configuration write to a switch function (a Type 0 request for
  function 0, or a Type 1 request on the upstream secondary bus for a
  downstream bridge) is not written. It is completed with UR and the
  completer ID of an unsupported request's completion, and the error logged
  is Poisoned TLP Received alone, because the request itself is supported.
  Any other poisoned configuration write is routed as if it were not
  poisoned.
- Each received TLP logs at most one error, once its eop has arrived, by
  this precedence: Receiver Overflow, Malformed TLP, Unsupported Request or
  Unexpected Completion, Poisoned TLP Received. A non-posted request that is
  both unsupported and malformed gets no completion.
- A TLP that is discarded returns the credits of its header type and of its
  Length field, as the partner counted them. A TLP with a reserved type
  returns one posted header credit and, when its Fmt says it has data, the
  posted data credits of its Length.
- A TLP with prefixes is counted by the header behind them, whatever the
  number of local and end-end prefixes. The type, Length and TC of that
  header give the credits that the TLP returns, their VC and its Receiver
  Overflow check. A TLP that ends before such a header returns nothing.
  Until a TLP with prefixes has been discarded, the overflow check of the
  TLPs behind it leaves out its credits.

Ordering
--------

TLPs from different ingress ports, or to different egress ports, are not
ordered with each other. For TLPs from one ingress to one egress the switch
keeps the base specification's ordering table among the TLPs of one TC. On
VC0 it keeps the table across TCs as well. On VC1 TLPs of different TCs are
not ordered, so a TLP can leave ahead of an older TLP of another TC, for
example when a protected slot admits its TC and not the other one. The table
is:

- A posted TLP never passes a posted TLP.
- A non-posted request or a completion never passes a posted TLP, except a
  completion with RO set, or a request or completion with IDO set whose ID
  differs from that of every posted TLP still waiting ahead of it when it
  leaves. The switch may keep such a TLP in order.
- A posted TLP passes non-posted requests and completions that cannot leave
  for lack of credit. Completions likewise pass non-posted requests.
- Two TLPs of one class never pass each other, so completions with one
  transaction ID stay in order.
- Non-posted requests and completions may pass each other.

"One VC" here is the VC on which the TLPs arrived. Completions that the
switch itself makes are not ordered with each other.

A broadcast message from the upstream port is ordered like a posted TLP with
the posted TLPs to each downstream port, on VC1 with those of every TC. Two ingresses that race for the last
credit of an egress are served in either order, and the loser waits for the
next credit.

A TLP that may leave, being at the head of its queue with the ordering rules,
the schedule and the link partner's credits all allowing it, is never passed
over for good. Once the crossbar's read stream of its ingress port and VC has
declined it, the stream accepts it within the bound below. The bound assumes
that the egress offers the TLP at least as often as the table gives, which
rests on the egress's own arbitration, the TLP's credits and the room in the
egress buffer. It also assumes that the TLPs the stream has already accepted
(two at most) leave within the time given.

=============================================== ========= =========
figure                                          large     small
=============================================== ========= =========
wait from the first decline to the accept       9,216     5,120
the egress offers the TLP at least once every   108       60
the stream's accepted TLPs leave within         296       392
=============================================== ========= =========

All figures are in core clock cycles.

Resets
------

The core has one clock and one reset input. Each port slice also has its own
reset, taken when its link goes down.

- ``rst_n`` low resets everything. It is registered before it is
  distributed, so the outputs take their reset values from the second rising
  edge at which ``rst_n`` is sampled low and hold them while it stays low.
  ``pready`` is the exception, low in every cycle in which ``rst_n`` is low.
  While a slice is in reset its ``rx_ready`` and ``rx_fc_valid`` are low, so
  no beat is taken while the logic behind the port is in reset. ``tx_valid``
  is low while the switch is in reset.
- A core reset raises ``link_rst_req`` on every port. It stays high until the
  port reports ``link_state`` down, and the slice stays in reset until then.
- A downstream port whose link is down (``link_state`` 0) has its ingress
  slice in reset. TLPs queued to it are flushed: posted requests and
  completions are discarded, and non-posted requests are completed by the
  switch with UR.
- A TLP that a port had received whole (its eop taken without nullify)
  before its link went down may still leave at its egress port whole and
  good, or end there with ``tx_nullify``, or be discarded. Which of the three
  depends on how far it had moved into its egress port. It never leaves
  partly. A TLP whose eop had not been taken never leaves as good: it ends
  with ``tx_nullify`` if its sop had been taken on ``tx_*``, and is discarded
  otherwise. A non-posted request from the down port is never completed by
  the switch.
- The upstream link going down is a hot reset of the switch: every slice is
  reset, every downstream port's ``link_rst_req`` is raised, and every
  configuration register returns to its reset value except the sticky AER
  bits and the vendor capability's safety registers.
- A Secondary Bus Reset in a downstream bridge raises that port's
  ``link_rst_req`` for as long as the bit is set and until the link reports
  down.
- From the cycle in which a port's ``link_rst_req`` rises, the port is
  treated as down: a TLP that the switch is sending on it may end with
  ``tx_nullify``, and the TLPs queued to it are flushed as for a link that is
  down.
- A TLP is being sent on a port when its sop was taken on ``tx_*`` by the
  cycle in which the port's ``link_rst_req`` rises, that cycle included.
  Such a TLP may still finish good, end with ``tx_nullify`` or be cut by the
  link, and its remaining beats are the one exception to ``tx_valid`` being
  low while the port is not reported up. No TLP begins on the port after
  that cycle. A request that ends nullified or cut this way is not
  completed by the switch.
- In a hot reset each downstream slice goes down in the cycle in which its
  own ``link_rst_req`` rises, and the rule above applies to it from then.
  Nothing leaves at the upstream port after its link went down.
- A TLP whose source slice went down before its eop was taken may begin on
  its egress after that, and then ends with ``tx_nullify``. Whether it
  begins or is discarded is free.
- ``rx_ready`` is high from the first cycle in which a slice is out of
  reset. ``rx_fc_valid`` rises in the first cycle in which the port is
  reported up, and a TLP offered in that cycle is taken. The first APB
  access after ``rst_n`` rises completes normally.

Link-down flush
~~~~~~~~~~~~~~~

A port is *reported up* to the rest of the switch only once its link is up
and the switch holds no TLP for it from before the link went down. A port
that is not reported up is treated as down even while its ``link_state``
is L0.

- A port stops being reported up in the first cycle in which its slice is in
  reset, that is while ``link_state`` is 0 or ``link_rst_req`` is high.
- It is reported up again in the cycle after all of the following have held
  for 9 consecutive cycles: its slice is out of reset, no ingress queue and no
  entry of the local sink or source holds a TLP for it, and no TLP accepted
  for it is unfinished in the crossbar or in its egress buffer. When the
  switch holds nothing for the port, it is reported up 10 cycles after
  ``link_state`` leaves 0.
- While a port is not reported up, ``tx_valid`` is low on it. Every TLP
  queued to it, accepted for it or routed to it is flushed: posted requests
  and completions are discarded, and non-posted requests are completed with
  UR as below. A port takes no TLP until it is reported up, so every
  completion routed to a port that is not reported up, the switch's own UR
  completions included, belongs to a request from before its link went down.
- A TLP is routed against the reported state of its egress in its route
  stage. A TLP whose first beat arrives at ``rx_*`` within 4 cycles of a
  change of that state may be treated either way. The copies of a broadcast
  go to the downstream ports reported up in its route stage, so a port that
  is not reported up gets no copy and no broadcast delays its report.
- A TLP queued to a port or accepted for it before its link went down never
  leaves on that port, even when the link comes back before the TLP has been
  flushed. Its credits are never counted in, or given back to,
  CREDITS_CONSUMED after the port is reported up again. The first TLP sent
  after the port is reported up is counted from zero against the partner's
  new limits.

A non-posted request flushed at a down port is completed by the switch with
a completion of status UR unless its sop beat had been taken on ``tx_*``
(``tx_valid`` and ``tx_ready``) before the link went down.

- The completion goes to the port that received the request, never to the
  down port. Its completer ID is that of the receiving port's function, and
  its requester ID, tag, TC and attributes are those of the request. Byte
  count and lower address are those of any UR completion from the switch.
- The error is logged as Unsupported Request, with the request's header, in
  the function of the receiving port.
- A request whose receiving port's link went down first is discarded with
  that port's slice and gets no completion. The same holds when that link
  goes down later, before the completion has been sent, so the completion
  never reaches a link that has gone down since the request arrived.
- The switch keeps flushed requests in entries of their own. Their
  completions never wait for a configuration request, so a port is flushed
  and reported up again while a configuration request waits for completion
  space. The order between the completion of a flushed request and any
  other completion made by the switch is free.
- The UR completions of requests that were queued to a port when it
  stopped being reported up wait only for their own requester's port. A
  partner that holds ``tx_ready`` low or withholds completion credits
  delays the completions of the requests it sent, and each of those
  requests keeps its credits (CREDITS_ALLOCATED does not advance for it)
  until the switch has room for its completion. It delays neither the UR
  completions to another port nor the report of the down port.
- Requests that had already been accepted for the down port are completed
  in the order of its egress buffer. Up to 16 of them may wait behind a
  completion to a stalled port, and the down port is reported up only after
  they have gone.
- A request routed to a port that is not reported up is completed with UR
  as an unsupported request. Its completion shares the completion space of
  configuration requests, so the rule above does not cover it.

The following cases show these rules at the pins.

==================================== ==================================================
case                                 outcome
==================================== ==================================================
link back before its queues drained  No TLP queued before the link went down leaves on
                                     the port. Queued non-posted requests are
                                     completed with UR, and TLPs routed to the port
                                     before it is reported up are flushed the same way.
reads in the egress buffer           When the link goes down, each read whose sop had
                                     not been taken on ``tx_*`` is completed with UR
                                     at its requester's port.
configuration request waiting        A port that goes down while the local sink holds
                                     a configuration request waiting for completion
                                     space is flushed and reported up again without
                                     waiting for that completion.
512-byte write behind another TLP    A write accepted behind another TLP when its
                                     egress goes down and comes back never leaves on
                                     the port, and the partner's limits are never
                                     exceeded after the port is reported up.
requester's partner stalled          Reads from ports A and C are queued to a port
                                     that goes down while A's partner holds
                                     ``tx_ready`` low. C's UR completions arrive while
                                     A's wait, and A's reads keep their NPH credits
                                     until the switch has room for their completions.
==================================== ==================================================

Link power management
---------------------

The switch asks a port's data link layer to take its link to L1 by raising
``l1_req``. The data link layer raises ``l1_ack`` only while ``l1_req`` is
high, and ``l1_ack`` is high exactly while ``link_state`` reports L1. When
``l1_req`` falls, the data link layer brings the link back to L0. It may also
leave L1 on its own while ``l1_req`` is high, and ``l1_req`` does not depend
on ``l1_ack``. Traffic for a port in L1 waits in the switch until the link is
back and ``tx_ready`` is high again.

A port has traffic in a cycle when its pins show it, or when the switch is
still working on it:

- a beat arrives on its RX stream or leaves on its TX stream;
- its ``rx_fc_*`` counters change;
- the switch holds a TLP that it received (in the receive pipeline, being
  written, queued or being sent), or any queue of the switch holds a TLP for
  it, or a TLP for it is in the crossbar, in its egress buffer or on its TX
  stream;
- the six cycles after an RX beat, in which the beat reaches the buffer
  write or its discard reaches the counters;
- the two cycles after the buffer frees a received TLP, after which its
  credits show in the counters;
- it is not reported up, and the eight cycles after it is reported up
  again.

Once every TLP of a port has left the switch, its last cycle with traffic
is thus the last cycle in which its pins show traffic, the counters included.
The counters count because the data link layer must send the UpdateFC before
it enters L1. A nullified TLP returns no credits, so after its last beat the
port has traffic for the six cycles of the receive pipeline only. A port
requests L1 while all of the following hold:

- it is reported up;
- it has had no traffic for IDLE_TIME cycles and its L1_ENABLE bit is set,
  or its function is in D3hot and it had no traffic two cycles before;
- no protected slot that uses the port is near or running, as described
  below;
- for the upstream port, every downstream port's ``link_state`` is L1 or
  down.

``l1_req`` rises IDLE_TIME + 3 cycles after the last cycle with traffic and
falls two cycles after a cycle with traffic. A port that is idle but refused,
or waits for the downstream ports, requests L1 as soon as the refusal or the
wait ends. In D3hot the idle time does not apply and L1_ENABLE is not needed,
so a port in D3hot requests L1 three cycles after its last traffic. The
configuration requests and broadcast messages still sent to such a port take
the link back to L0 while they pass.

An entry into L1 cannot be cut short, so L1 is refused, and left, ahead of
protected slots. The L1 window is L1_WINDOW (the L1 entry plus exit time)
plus 18 ns, which cover the five cycles from ``ptp_time_ns`` to ``l1_req``.
A port is refused when the next protected slot of an egress starts within
the window of ``ptp_time_ns`` and the egress is the port itself, the slot or
the one after it names the port as ingress, or the schedule's look-ahead ends
within the window, so that a later slot may name any port. ``l1_req`` is then
low from the fifth cycle after the first cycle in which ``ptp_time_ns`` plus
the window reaches the slot's start. It stays low in every cycle in which
``ptp_time_ns`` is below the slot's end, and the refusal ends at most five
cycles after the first cycle in which ``ptp_time_ns`` reaches the end. Only
egresses with the schedule enabled and a table active or pending have
protected slots.

``l1_req`` is low in every cycle in which the port's ``rx_fc_valid`` is low,
and the traffic counted after the port is reported up keeps it low for at
least ten more cycles. A core reset or a hot reset clears every request and
returns the power management registers to their reset values, which leave L1
disabled on every port. After ``rst_n`` falls, they hold their reset values from the
second rising edge of ``clk``.

The figures that bound power management at the pins are these.

=============================================== ==========================================
bound                                           cycles
=============================================== ==========================================
``rx_clock_en`` of a slice after the last cycle at most 8 (at most 6 after a change of
in which its pins show traffic                  the counters)
``l1_req`` back after a protected slot ends,    at most 5
counted from the first cycle in which
``ptp_time_ns`` reaches the end
``l1_req`` of the upstream port low, after the  2
first cycle with a downstream ``link_state``
neither L1 nor down
L1_ENABLE or IDLE_TIME write to ``l1_req``,     2
counted from the cycle in which the register
port serves the write
L1_WINDOW write to ``l1_req``, counted the same 5
way
=============================================== ==========================================

The register port serves an APB write in the cycle after its setup cycle, or a
cycle later when a non-posted request from the link that the switch completes
itself (a configuration request or an unsupported request) takes the port
first, so every power register write has acted on ``l1_req`` by the second
cycle after ``pready``. The slot figure assumes that ``ptp_time_ns`` advances
by at most 2 ns a cycle.

Parity and errors
-----------------

Every lane of every beat carries an even-parity bit from the receiving port
to the sending port, and the descriptor that travels beside each TLP has its
own parity bit. Parity is checked at the crossbar's input and output and in
the egress port.

=========================================== ================================================
event                                       outcome
=========================================== ================================================
malformed TLP                               discarded; Malformed TLP logged with header
unsupported request                         non-posted completed with UR, posted discarded;
                                            Unsupported Request logged
credit overrun by the partner               discarded; Receiver Overflow logged
unexpected completion                       discarded; Unexpected Completion logged
header parity error, any hop                TLP dropped before it leaves, or ended with
                                            ``tx_nullify`` if it has begun; its ingress
                                            port contained; Uncorrectable Internal
                                            Error, ``fault``
payload parity error in the first beat      EP set, TLP forwarded poisoned; Uncorrectable
                                            Internal Error, ``fault``
payload parity error in a later beat        TLP ended with ``tx_nullify``, or dropped
                                            whole if its first beat has not been sent;
                                            Uncorrectable Internal Error, ``fault``
poisoned TLP received                       forwarded with EP; Poisoned TLP Received
=========================================== ================================================

No TLP with a parity error ever leaves as good data. A TLP ended with
``tx_nullify`` after a parity error gives its credits back as any nullified
TLP does, and a dropped TLP was never counted.

Containment
~~~~~~~~~~~

A header parity error contains the port that received the TLP and sets
its bit in CONTAIN. The TLP's own port is known from the crossbar
connection, not from its descriptor. While a port is contained:

- Every TLP that it receives is discarded with no error logged, and its
  credits are returned as for any discarded TLP. A non-posted request gets no
  completion.
- TLPs that it received before the error and that are still in the switch
  may leave whole and good, end with ``tx_nullify`` or be discarded, and a
  non-posted request among them may get no completion. The same holds for
  those still in the switch when the port is released.
- Its link and its credit return work as usual, and traffic between other
  ports is not affected.

The bullets above hold for every TLP whose first beat arrives at ``rx_*``
from the cycle after the CONTAIN bit is set. An APB write of a one to the
port's CONTAIN bit releases it. A TLP whose first beat arrives more than 4
cycles after the ``pready`` of that write is forwarded as usual. One whose
first beat arrives from the setup cycle of that write (the cycle in which
``psel`` is high and ``penable`` low) to 4 cycles after its ``pready`` may
be treated either way, because the register port can serve the write
before ``pready``. A TLP from the local source with a header error is dropped and logged
but contains nothing. Containment is a safety register state, so a hot
reset keeps it.

Parity error injection
~~~~~~~~~~~~~~~~~~~~~~

The safety island can test each check with the injection register (0x1A4).
A write that sets INJECT_ARM arms one injection at the hop, kind and port it
names. The next TLP that passes that hop at that port and has the named beat
gets one parity bit inverted there, INJECT_ARM clears, and the hop's own
check then finds the error as above.

============================ ==================================================
kind                         inverted bit, and the TLPs that qualify
============================ ==================================================
header                       the descriptor parity bit of the first beat; any
                             TLP
payload in the first beat    the parity of the highest lane of the first beat;
                             a TLP whose first beat carries payload in that
                             lane
payload in a later beat      the parity of lane 0 of the second beat; a TLP of
                             two beats or more
============================ ==================================================

At the crossbar input the port is the ingress port and either of its VC
streams qualifies. At the crossbar output and the egress port it is the
egress port, and the local port cannot be named. An injection armed at an
egress port whose TLPs are all dropped or sunk waits for the next TLP that is
sent. Writing the register while INJECT_ARM is set replaces the armed
injection. A write that sets INJECT_ARM arms nothing when its hop or kind is
3 or its port is N or more, which names no port (only the small build has
such values). Such a write clears INJECT_ARM, so an injection armed before
it is dropped, and sets INJECT_REFUSED. A write that arms an injection clears INJECT_REFUSED, and a
write with INJECT_ARM low leaves it unchanged.

Configuration space
-------------------

The switch has one Type 1 function per port. Each has the PCI-PCI bridge
header, the power management capability, the PCI Express capability and the
AER capability, and function 0 also has the vendor-specific extended
capability. The register map and the APB address map follow.

Configuration requests from the upstream link and APB accesses share one
register port that serves one access a cycle. Each access is atomic. When a
configuration write and an APB write meet on one register, the order is free
and the register ends with one of the two values.

Targets
-------

========================================== ==============================================
target                                     figure
========================================== ==============================================
latency, first header beat in to first     at most 14 cycles, idle queues
beat out
throughput                                 every egress at least 90 % of its link's TLP
                                           capacity when every port offers full random
                                           load of 512-byte writes, reads and completions
schedule                                   VC1 TLPs depart inside their slots with at most
                                           8 cycles of jitter over 20,000 TLPs while VC0
                                           saturates every port
power                                      with one port pair loaded, the other slices
                                           assert no data-register enable and reach L1
                                           within the programmed idle time plus 32 cycles
========================================== ==============================================

.. include:: interface_registers.rst
