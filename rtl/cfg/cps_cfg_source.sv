// Local source: completions and messages made by the switch, offered to the schedulers and streamed into the crossbar.
module cps_cfg_source
  import cps_pkg::*;
  import cps_cfg_pkg::*;
(
    input logic clk,
    input logic pcie_rst_n,

    // COMPLETIONS FROM THE REGISTER PORT
    input  logic                    cpl_reserve,  // a link request took the register port
    output logic                    cpl_space,
    input  logic                    cpl_valid,
    input  cpl_build_t              cpl,
    input  logic       [NUM_TC-1:0] tc_vc1,

    // UR RECORDS FROM THE LOCAL SINK, BY REQUESTER PORT
    input  logic      [NUM_PORTS-1:0] record_valid,
    input  cpl_info_t                 record_info [NUM_PORTS],
    output logic      [NUM_PORTS-1:0] record_ready,

    // MESSAGES
    input  logic msg_valid,
    input  msg_t msg,
    output logic msg_ready,

    // PORTS REPORTED UP
    input logic [NUM_PORTS-1:0] port_up,

    // COMPLETER IDS OF THE FUNCTIONS
    input logic [7:0] captured_bus,
    input logic [4:0] captured_dev,
    input logic [7:0] upstream_sec_bus,

    // PORTS THAT QUEUED COMPLETIONS GO TO
    output logic [NUM_PORTS-1:0] queued,

    // CROSSBAR
    cps_cand_if.src   lcand,
    cps_accept_if.src lacc,
    cps_stream_if.src lstrm[NUM_VC]
);

  localparam int LANES = 4;
  localparam int STREAM_ENTRIES = 2;

  typedef struct packed {
    logic [32*LANES-1:0] lanes;
    logic [LANES-1:0]    par;
    logic [LANES-1:0]    dwen;
    cps_desc_t           desc;
    logic                desc_par;
  } entry_t;

  function automatic entry_t build_entry(input cpl_info_t info, input logic [15:0] completer_id,
                                         input logic [PORT_W-1:0] egress, input logic with_data,
                                         input logic [31:0] data, input logic [NUM_TC-1:0] vc1_of_tc);
    entry_t entry;
    entry.lanes = cpl_lanes(info, completer_id, with_data, data);
    for (int lane = 0; lane < LANES; lane++) begin
      entry.par[lane] = ^entry.lanes[32*lane+:32];
    end
    entry.dwen              = with_data ? 4'b1111 : 4'b0111;
    entry.desc              = '0;
    entry.desc.egress       = egress;
    entry.desc.vc           = vc1_of_tc[info.tc];
    entry.desc.cls          = CLS_CPL;
    entry.desc.tc           = info.tc;
    entry.desc.len_dw       = LEN_W'(with_data);
    entry.desc.data_credits = data_credits_of(LEN_W'(with_data));
    entry.desc.beats        = BEATS_W'(1);
    entry.desc.ro           = info.attr[1];
    entry.desc.ido          = info.attr[2];
    entry.desc.id           = completer_id;
    entry.desc.loc_op       = LOC_NONE;
    entry.desc_par          = desc_parity(entry.desc);
    return entry;
  endfunction

  // A message is a posted TLP to the upstream port on VC0.
  function automatic entry_t build_msg_entry(input msg_t message);
    entry_t entry;
    entry.lanes = msg_lanes(message);
    for (int lane = 0; lane < LANES; lane++) begin
      entry.par[lane] = ^entry.lanes[32*lane+:32];
    end
    entry.dwen              = 4'b1111;
    entry.desc              = '0;
    entry.desc.egress       = '0;
    entry.desc.vc           = 1'b0;
    entry.desc.cls          = CLS_P;
    entry.desc.beats        = BEATS_W'(1);
    entry.desc.hdr4         = 1'b1;
    entry.desc.id           = message.requester_id;
    entry.desc.loc_op       = LOC_NONE;
    entry.desc_par          = desc_parity(entry.desc);
    return entry;
  endfunction

  // BUILD
  entry_t new_entry;

  assign new_entry = build_entry(cpl.info, cpl.completer_id, cpl.egress, cpl.with_data, cpl.data, tc_vc1);

  // COMPLETION QUEUE
  entry_t                   queue_q                                               [CPL_ENTRIES];
  entry_t [CPL_ENTRIES-1:0] queue_slots;
  logic   [CPL_ENTRIES-1:0] held_q;
  logic   [  CPL_CNT_W-1:0] count_q;
  logic   [  CPL_CNT_W-1:0] reserved_q;  // queued plus still in the register port
  logic                     head_valid;
  entry_t                   head;
  logic   [     NUM_VC-1:0] pop_vc;
  logic   [     NUM_VC-1:0] record_pop_vc;
  logic                     pop;

  assign pop       = |pop_vc;
  assign cpl_space = reserved_q < CPL_CNT_W'(CPL_ENTRIES);

  cps_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(CPL_ENTRIES)
  ) u_queue (
      .clk       (clk),
      .rst_n     (pcie_rst_n),
      .push_valid(cpl_valid),
      .push_ready(),
      .push_data (new_entry),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head),
      .count     (count_q),
      .held      (held_q),
      .slots     (queue_slots)
  );

  for (genvar entry = 0; entry < CPL_ENTRIES; entry++) begin : g_queue_entry
    assign queue_q[entry] = queue_slots[entry];
  end

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + CPL_CNT_W'(cpl_reserve) - CPL_CNT_W'(pop);
    end
  end

  // UR COMPLETIONS
  // Each requester port's record head is a completion to that port. The completer is the function
  // of the port that received the request.
  entry_t                 record_entry[NUM_PORTS];
  logic   [NUM_PORTS-1:0] record_vc;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_record_entry
    logic [15:0] completer;

    if (port == 0) begin : g_upstream
      assign completer = {captured_bus, captured_dev, 3'b000};
    end else begin : g_downstream
      assign completer = {upstream_sec_bus, 5'(port - 1), 3'b000};
    end

    assign record_entry[port] = build_entry(record_info[port], completer, PORT_W'(port), 1'b0, '0, tc_vc1);
    assign record_vc[port]    = record_entry[port].desc.vc;
  end

  // MESSAGE ENTRY
  // It has a slot of its own, the posted one of the upstream port, so a message passes the
  // completions and never holds one back.
  entry_t            msg_entry_q;
  logic              msg_held_q;
  logic [NUM_VC-1:0] msg_pop_vc;
  logic              msg_pop;

  assign msg_ready = !msg_held_q;
  assign msg_pop   = |msg_pop_vc;

  always_ff @(posedge clk) begin
    if (msg_valid && msg_ready) begin
      msg_entry_q <= build_msg_entry(msg);
    end
  end

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      msg_held_q <= 1'b0;
    end else if (msg_valid && msg_ready) begin
      msg_held_q <= 1'b1;
    end else if (msg_pop) begin
      msg_held_q <= 1'b0;
    end
  end

  // CANDIDATES
  // The queue head and every port's record head are offered in the slot of their egress and VC.
  // When the queue head and a record name one slot, the one that did not go last is offered.
  // Every head is withheld for the cycle after any pop, so a grant never names a TLP that has
  // left, and an accept always answers the offer of the cycle before it.
  logic      [NUM_PORTS-1:0] record_first_q;
  logic      [NUM_PORTS-1:0] both_in_slot;
  logic                      offer_head;
  logic      [NUM_PORTS-1:0] offer_record;
  logic                      offer_msg;
  logic                      any_pop;
  logic                      elig_q          [NUM_EGRESS][NUM_VC][NUM_CLS];
  logic                      record_slot_q   [NUM_EGRESS][NUM_VC];  // the slot offers the record
  logic                      record_taken_q  [NUM_EGRESS][NUM_VC];  // offer that an accept answers
  cps_desc_t                 head_desc_q;
  cps_desc_t                 record_desc_q   [ NUM_PORTS];
  logic      [NUM_PORTS-1:0] record_live;  // its port is reported up
  logic      [NUM_PORTS-1:0] record_in_flight;  // an offer of it may still be granted or accepted
  logic      [NUM_PORTS-1:0] record_drop;
  logic      [NUM_PORTS-1:0] record_pop;
  logic      [   PORT_W-1:0] head_egress;

  // A UR completion to a port that is not reported up would be sunk there, so its record is
  // popped unoffered. The pop waits until no earlier offer can still be granted or accepted,
  // because an accept pops the head and must find there the record it was offered for.
  assign record_live  = record_valid & port_up;
  assign record_drop  = record_valid & ~record_live & ~record_in_flight;
  assign record_ready = record_pop | record_drop;
  assign head_egress  = head.desc.egress;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      record_in_flight[port] = 1'b0;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        record_in_flight[port] |= record_slot_q[port][vc] || record_taken_q[port][vc];
      end
      both_in_slot[port] = head_valid && record_live[port] && head_egress == PORT_W'(port)
          && head.desc.vc == record_vc[port];
    end
  end

  logic [(1<<PORT_W)-1:0] head_record_first;  // one slot for every egress number

  assign head_record_first = (1 << PORT_W)'(record_first_q & both_in_slot);
  assign any_pop = pop || |record_ready;
  assign offer_head = head_valid && !any_pop && !head_record_first[head_egress];
  assign offer_record = any_pop ? '0 : record_live & ~(both_in_slot & ~record_first_q);
  assign offer_msg = msg_held_q && !msg_pop;

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      for (int egress = 0; egress < NUM_EGRESS; egress++) begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          for (int cls = 0; cls < NUM_CLS; cls++) begin
            elig_q[egress][vc][cls] <= 1'b0;
          end
          record_slot_q[egress][vc]  <= 1'b0;
          record_taken_q[egress][vc] <= 1'b0;
        end
      end
      head_desc_q    <= '0;
      record_first_q <= '1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        record_desc_q[port] <= '0;
      end
    end else begin
      for (int egress = 0; egress < NUM_EGRESS; egress++) begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          logic head_here;
          logic record_here;
          head_here   = offer_head && head_egress == PORT_W'(egress) && head.desc.vc == 1'(vc);
          record_here = egress < NUM_PORTS && offer_record[egress%NUM_PORTS] && record_vc[egress%NUM_PORTS] == 1'(vc);
          for (int cls = 0; cls < NUM_CLS; cls++) begin
            elig_q[egress][vc][cls] <= (cls == int'(CLS_CPL)) ? (head_here || record_here)
                : (cls == int'(CLS_P) && egress == 0 && vc == 0 && offer_msg);
          end
          record_slot_q[egress][vc]  <= record_here;
          record_taken_q[egress][vc] <= record_slot_q[egress][vc];
        end
      end
      head_desc_q <= head.desc;
      for (int port = 0; port < NUM_PORTS; port++) begin
        record_desc_q[port] <= record_entry[port].desc;
        if (pop && head_egress == PORT_W'(port)) begin
          record_first_q[port] <= 1'b1;
        end else if (record_ready[port]) begin
          record_first_q[port] <= 1'b0;
        end
      end
    end
  end

  for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_cand_egress
    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_cand_vc
      for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cand_cls
        assign lcand.elig[egress][vc][cls]   = elig_q[egress][vc][cls];
        if (cls == int'(CLS_P)) begin : g_msg
          assign lcand.desc[egress][vc][cls] = msg_entry_q.desc;
        end else if (egress < NUM_PORTS) begin : g_cpl
          assign lcand.desc[egress][vc][cls] = record_slot_q[egress][vc] ? record_desc_q[egress] : head_desc_q;
        end else begin : g_local
          assign lcand.desc[egress][vc][cls] = head_desc_q;
        end
        assign lcand.stored[egress][vc][cls] = 1'b1;
      end
    end
  end

  // ACCEPTS
  logic   [NUM_VC-1:0][NUM_PORTS-1:0] record_pop_to;
  entry_t                             record_accepted[NUM_VC];

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_pop
    logic completion;
    logic record;

    assign completion = lacc.acc_valid[vc] && lacc.acc_cls[vc] == CLS_CPL;

    always_comb begin
      record = 1'b0;
      record_pop_to[vc] = '0;
      record_accepted[vc] = record_entry[0];
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        if (lacc.acc_egress[vc] == PORT_W'(egress) && record_taken_q[egress][vc]) begin
          record = 1'b1;
          record_pop_to[vc][egress] = completion;
          record_accepted[vc] = record_entry[egress];
        end
      end
    end

    assign record_pop_vc[vc] = completion && record;
    assign pop_vc[vc]        = completion && !record;
    assign msg_pop_vc[vc]    = lacc.acc_valid[vc] && lacc.acc_cls[vc] == CLS_P;
  end

  assign record_pop = record_pop_to[0] | record_pop_to[1];

  // QUEUED COMPLETIONS PER PORT
  always_comb begin
    queued = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < CPL_ENTRIES; entry++) begin
        if (held_q[entry] && queue_q[entry].desc.egress == PORT_W'(port)) begin
          queued[port] = 1'b1;
        end
      end
    end
    queued[0] = queued[0] || msg_held_q;
  end

  // STREAMS, one per store VC in accept order
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_stream
    logic   stream_pop;
    logic   stream_push;
    entry_t stream_new;
    entry_t stream_head;

    assign stream_pop  = lstrm[vc].valid && lstrm[vc].ready;
    assign stream_push = pop_vc[vc] || record_pop_vc[vc] || msg_pop_vc[vc];
    assign stream_new  = msg_pop_vc[vc] ? msg_entry_q : record_pop_vc[vc] ? record_accepted[vc] : head;

    cps_fifo #(
        .WIDTH($bits(entry_t)),
        .DEPTH(STREAM_ENTRIES)
    ) u_stream (
        .clk       (clk),
        .rst_n     (pcie_rst_n),
        .push_valid(stream_push),
        .push_ready(),
        .push_data (stream_new),
        .pop_valid (lstrm[vc].valid),
        .pop_ready (stream_pop),
        .pop_data  (stream_head),
        .count     (),
        .held      (),
        .slots     ()
    );

    assign lstrm[vc].beat.data = BEAT_W'(stream_head.lanes);
    assign lstrm[vc].beat.par  = BEAT_DW'(stream_head.par);
    assign lstrm[vc].beat.dwen = BEAT_DW'(stream_head.dwen);
    assign lstrm[vc].beat.sop  = 1'b1;
    assign lstrm[vc].beat.eop  = 1'b1;
    assign lstrm[vc].desc      = stream_head.desc;
    assign lstrm[vc].desc_par  = stream_head.desc_par;
    assign lstrm[vc].abort     = 1'b0;
  end

endmodule
