// Local sink: TLPs routed to the switch, flushed requests, and the link side of the register port.
module cps_cfg_sink
  import cps_pkg::*;
  import cps_cfg_pkg::*;
(
    input logic clk,
    input logic pcie_rst_n,

    // CROSSBAR
    cps_egress_if.sink  lsink,
    cps_credit_if.owner lsink_crd,
    cps_hdr_if.cfg      ur_req   [NUM_PORTS],
    cps_hdr_if.cfg      ur_flush [NUM_PORTS],

    // REGISTER PORT
    input  logic      cpl_space,
    output logic      link_valid,
    output link_req_t link_req,
    input  logic      link_grant,

    // UR RECORDS TO THE LOCAL SOURCE, BY REQUESTER PORT
    output logic      [NUM_PORTS-1:0] record_valid,
    output cpl_info_t                 record_info [NUM_PORTS],
    input  logic      [NUM_PORTS-1:0] record_ready,

    // PORTS THAT QUEUED ENTRIES WILL COMPLETE TO
    output logic [NUM_PORTS-1:0] queued,

    // LOCAL AND GATHERED MESSAGES THAT END HERE
    output logic              msg_valid,
    output logic [       7:0] msg_code,
    output logic [PORT_W-1:0] msg_port,

    // ERROR EVENTS
    output cfg_event_t              sink_event,
    output logic       [FUNC_W-1:0] sink_event_func,
    output cfg_event_t              flush_event,
    output logic       [FUNC_W-1:0] flush_event_func
);

  localparam int HDR_DW = 4;
  localparam int PORT_RECORDS = 4;  // flushed requests of one requester port waiting for their UR completion
  localparam int FLUSH_RECORDS = 2;  // of them, those an ingress buffer may fill
  localparam int RECORD_CNT_W = $clog2(PORT_RECORDS + 1);

  // CREDITS, one pool per class shared by both VCs
  // A class reports its free entries, and the scheduler takes off the grant still in flight.
  logic [NUM_CLS-1:0][SINK_CNT_W-1:0] used_q;
  logic [NUM_CLS-1:0]                 release_tlp;
  logic                               release_np_pop;

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      used_q <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        used_q[cls] <= used_q[cls] + SINK_CNT_W'(lsink.acc_valid && lsink.acc_cls == cls_e'(cls))
                       - SINK_CNT_W'(release_tlp[cls])
                       - SINK_CNT_W'(cls == int'(CLS_NP) && release_np_pop);
      end
    end
  end

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_crd_vc
    for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_crd_cls
      assign lsink_crd.hdr_avail[vc][cls]  = (used_q[cls] + SINK_CNT_W'({HCRD_W{1'b1}}) >= SINK_CNT_W'(SINK_ENTRIES))
          ? HCRD_W'(SINK_CNT_W'(SINK_ENTRIES) - used_q[cls]) : '1;
      assign lsink_crd.data_avail[vc][cls] = '1;  // payload beyond one dword is dropped
    end
  end

  assign lsink.ready = 1'b1;

  // BEAT 0 OF THE TLP
  logic [127:0] beat_hdr;
  logic         beat_par_ok;
  logic [127:0] stage_hdr_q;
  logic         stage_par_ok_q;
  logic         take;

  assign take = lsink.valid && lsink.ready;

  always_comb begin
    beat_par_ok = 1'b1;
    for (int lane = 0; lane < HDR_DW; lane++) begin
      beat_hdr[127-32*lane-:32] = lsink.beat.data[32*lane+:32];
      if (lsink.beat.dwen[lane] && (lsink.beat.par[lane] != ^lsink.beat.data[32*lane+:32])) begin
        beat_par_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && lsink.beat.sop) begin
      stage_hdr_q    <= beat_hdr;
      stage_par_ok_q <= beat_par_ok;
    end
  end

  // END OF THE TLP
  logic [127:0] tlp_hdr;
  logic         tlp_par_ok;
  logic         tlp_end;
  logic         tlp_good;
  logic         tlp_parity_error;
  cls_e         tlp_cls;

  assign tlp_hdr          = lsink.beat.sop ? beat_hdr : stage_hdr_q;
  assign tlp_par_ok       = (lsink.beat.sop ? beat_par_ok : stage_par_ok_q) && (lsink.desc_par == ^lsink.desc);
  assign tlp_end          = take && lsink.beat.eop;
  assign tlp_good         = tlp_end && !lsink.abort && tlp_par_ok;
  assign tlp_parity_error = tlp_end && !lsink.abort && !tlp_par_ok;
  assign tlp_cls          = lsink.desc.cls;

  always_comb begin
    release_tlp = '0;
    if (tlp_end && !(tlp_good && tlp_cls == CLS_NP)) begin
      release_tlp[tlp_cls] = 1'b1;
    end
  end

  // Unexpected completions are logged by the port that received them; parity errors by function 0.
  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      sink_event.valid <= 1'b0;
    end else begin
      sink_event.valid <= tlp_parity_error || (tlp_good && tlp_cls == CLS_CPL);
    end
  end

  always_ff @(posedge clk) begin
    if (tlp_end) begin
      sink_event.kind <= tlp_parity_error ? EV_INTERNAL : EV_UNEXP_CPL;
      sink_event.hdr  <= tlp_hdr;
      sink_event_func <= tlp_parity_error ? '0 : FUNC_W'(lsink.src);
    end
  end

  // MESSAGES THE SWITCH ACTS ON
  logic       tlp_msg;
  logic [2:0] tlp_routing;
  logic [7:0] tlp_code;
  logic       intx_code;

  assign tlp_routing = tlp_hdr[122:120];
  assign tlp_code = tlp_hdr[71:64];
  assign intx_code = tlp_code[7:3] == CODE_ASSERT_INTA[7:3];
  assign tlp_msg = tlp_good && tlp_cls == CLS_P && lsink.desc.loc_op == LOC_MSG && tlp_hdr[124:123] == TYPE_MSG
      && ((tlp_routing == MSG_LOCAL && intx_code) || (tlp_routing == MSG_GATHERED && tlp_code == CODE_PME_TO_ACK));

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      msg_valid <= 1'b0;
    end else begin
      msg_valid <= tlp_msg;
    end
  end

  always_ff @(posedge clk) begin
    if (tlp_msg) begin
      msg_code <= tlp_code;
      msg_port <= lsink.src;
    end
  end

  // CONFIGURATION AND UR REQUESTS
  function automatic link_req_t decode_np(input logic [127:0] hdr, input logic [PORT_W-1:0] src, input loc_op_e loc_op);
    link_req_t       req;
    logic      [1:0] fmt;  // Fmt bits 1:0, no prefix
    logic      [4:0] tlp_type;
    logic      [3:0] fbe;
    logic      [7:0] bus;
    logic      [4:0] dev;
    logic      [2:0] fn;
    logic      [9:0] reg_num;  // extended register and register number
    logic            is_cfg;
    logic            type1;
    logic            target_ok;
    fmt             = hdr[126:125];
    tlp_type        = hdr[124:120];
    fbe             = hdr[67:64];
    bus             = hdr[63:56];
    dev             = hdr[55:51];
    fn              = hdr[50:48];
    reg_num         = {hdr[43:40], hdr[39:34]};
    is_cfg          = (tlp_type == TYPE_CFG0 || tlp_type == TYPE_CFG1) && !fmt[0];
    type1           = tlp_type == TYPE_CFG1;
    target_ok       = (fn == 3'd0) && (!type1 || (32'(dev) < NUM_PORTS - 1));

    req             = '0;
    req.cpl         = ur_info(hdr);
    req.egress      = src;
    req.acc.func    = FUNC_W'(src);
    req.capture_bus = bus;
    req.capture_dev = dev;
    if (loc_op == LOC_CFG && is_cfg && src == '0) begin
      req.acc.func = '0;
      if (target_ok) begin
        req.access         = 1'b1;
        req.acc.func       = type1 ? FUNC_W'(dev + 5'd1) : '0;
        req.acc.addr       = reg_num;
        req.acc.write      = fmt[1];
        req.acc.wdata      = byte_swap(hdr[31:0]);
        req.acc.strb       = fmt[1] ? fbe : 4'b0;
        req.cpl.ur         = 1'b0;
        req.cpl.byte_count = 12'd4;
        req.cpl.lower_addr = '0;
        req.cpl.locked     = 1'b0;
        req.capture        = fmt[1] && !type1;
      end
    end
    return req;
  endfunction

  // NON-POSTED QUEUE, space is guaranteed by the credits
  link_req_t                    np_queue_q [SINK_ENTRIES];
  link_req_t                    np_head;
  link_req_t [SINK_ENTRIES-1:0] np_slots;
  logic      [  SINK_CNT_W-1:0] np_count_q;
  logic      [SINK_ENTRIES-1:0] np_held_q;
  logic                         np_push;
  logic                         np_pop;

  assign np_push = tlp_good && tlp_cls == CLS_NP;

  cps_fifo #(
      .WIDTH($bits(link_req_t)),
      .DEPTH(SINK_ENTRIES)
  ) u_np_queue (
      .clk       (clk),
      .rst_n     (pcie_rst_n),
      .push_valid(np_push),
      .push_ready(),
      .push_data (decode_np(tlp_hdr, lsink.src, lsink.desc.loc_op)),
      .pop_valid (),
      .pop_ready (np_pop),
      .pop_data  (np_head),
      .count     (np_count_q),
      .held      (np_held_q),
      .slots     (np_slots)
  );

  for (genvar entry = 0; entry < SINK_ENTRIES; entry++) begin : g_np_entry
    assign np_queue_q[entry] = np_slots[entry];
  end

  assign release_np_pop = np_pop;

  // FLUSHED REQUESTS
  // The ingress buffers hand over the requests that left the queues of a port that is not
  // reported up, and the egress ports those that were in their egress buffers when the link went
  // down. Each is taken only while its requester port has a free record, so a port whose partner
  // holds its completions back never takes the records of another port. An ingress buffer fills
  // only half of them, because its requests wait in its own UR set, while an egress port's
  // request holds up the rest of its buffer.
  logic [  NUM_PORTS-1:0]             ur_valid;
  logic [  NUM_PORTS-1:0][     127:0] ur_hdr;
  logic [  NUM_PORTS-1:0][PORT_W-1:0] ur_port;
  logic [  NUM_PORTS-1:0]             ur_ready;
  logic [  NUM_PORTS-1:0]             ur_room;
  logic [  NUM_PORTS-1:0]             ur_open;
  logic [  NUM_PORTS-1:0]             ur_pick;
  logic [          127:0]             ur_pick_hdr;
  logic [     PORT_W-1:0]             ur_pick_port;
  logic                               ur_take;
  logic [  NUM_PORTS-1:0]             flush_valid;
  logic [  NUM_PORTS-1:0][     127:0] flush_hdr;
  logic [  NUM_PORTS-1:0][PORT_W-1:0] flush_port;
  logic [  NUM_PORTS-1:0]             flush_ready_q;  // one-hot turn of an ingress buffer
  logic [  NUM_PORTS-1:0]             flush_take;
  logic                               flush_any;
  logic [  NUM_PORTS-1:0]             record_room;
  logic [  NUM_PORTS-1:0]             record_flush_room;
  logic [(1<<PORT_W)-1:0]             record_room_slot;  // one slot for every port number

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ur
    assign ur_valid[port]       = ur_req[port].valid;
    assign ur_hdr[port]         = ur_req[port].hdr;
    assign ur_port[port]        = ur_req[port].port;
    assign ur_req[port].ready   = ur_ready[port];
    assign flush_valid[port]    = ur_flush[port].valid;
    assign flush_hdr[port]      = ur_flush[port].hdr;
    assign flush_port[port]     = ur_flush[port].port;
    assign ur_flush[port].ready = flush_ready_q[port];
    assign ur_room[port]        = record_room_slot[ur_port[port]];
  end

  // An ingress buffer's turn is registered, so its handover crosses no unit boundary within a
  // cycle. An egress handover is taken in a cycle that is not an ingress buffer's turn.
  assign record_room_slot = (1 << PORT_W)'(record_room);
  assign flush_take       = flush_valid & flush_ready_q;
  assign flush_any        = |flush_take;
  assign ur_open          = flush_any ? '0 : ur_valid & ur_room;

  cps_rr_arbiter #(
      .WIDTH(NUM_PORTS)
  ) u_ur_arbiter (
      .clk    (clk),
      .rst_n  (pcie_rst_n),
      .request(ur_open),
      .grant  (ur_pick),
      .take   (ur_take),
      .winner (ur_pick),
      .stay   (1'b0),
      .pointer()
  );

  always_comb begin
    ur_pick_hdr  = '0;
    ur_pick_port = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ur_pick[port]) begin
        ur_pick_hdr  = ur_pick_hdr | ur_hdr[port];
        ur_pick_port = ur_pick_port | ur_port[port];
      end
    end
  end

  assign ur_ready = pcie_rst_n ? ur_pick : '0;
  assign ur_take  = |ur_ready;

  // THE TAKEN REQUEST
  logic                 ur_any_take;
  logic [        127:0] take_hdr;
  logic [   PORT_W-1:0] take_port;
  logic [NUM_PORTS-1:0] take_to;

  always_comb begin
    take_hdr  = ur_pick_hdr;
    take_port = ur_pick_port;
    if (flush_any) begin
      take_hdr  = '0;
      take_port = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (flush_take[port]) begin
          take_hdr  = take_hdr | flush_hdr[port];
          take_port = take_port | flush_port[port];
        end
      end
    end
  end

  assign ur_any_take = ur_take || flush_any;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_take_to
    assign take_to[port] = ur_any_take && take_port == PORT_W'(port);
  end

  // UR RECORDS
  // Flushed requests have entries of their own and never use the register port, so their
  // completions never wait for completion space that configuration requests hold. Each requester
  // port has its own records, which the local source offers at that port's egress.
  logic [RECORD_CNT_W-1:0] record_count_q   [NUM_PORTS];
  logic [RECORD_CNT_W-1:0] record_count_next[NUM_PORTS];
  logic [   NUM_PORTS-1:0] record_pop;

  assign record_pop = record_valid & record_ready;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_record
    assign record_flush_room[port] = record_count_q[port] < RECORD_CNT_W'(FLUSH_RECORDS);
    assign record_count_next[port] = record_count_q[port] + RECORD_CNT_W'(take_to[port])
        - RECORD_CNT_W'(record_pop[port]);

    cps_fifo #(
        .WIDTH($bits(cpl_info_t)),
        .DEPTH(PORT_RECORDS)
    ) u_records (
        .clk       (clk),
        .rst_n     (pcie_rst_n),
        .push_valid(take_to[port]),
        .push_ready(record_room[port]),
        .push_data (ur_info(take_hdr)),
        .pop_valid (record_valid[port]),
        .pop_ready (record_pop[port]),
        .pop_data  (record_info[port]),
        .count     (record_count_q[port]),
        .held      (),
        .slots     ()
    );
  end

  // TURN OF AN INGRESS BUFFER
  // A buffer gets the next cycle when its port will still have a free record then. After an
  // ingress take, a waiting egress handover gets the next cycle, so neither path starves.
  logic [NUM_PORTS-1:0] flush_open;
  logic [NUM_PORTS-1:0] flush_turn;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      flush_open[port] = flush_valid[port] && !flush_take[port]
          && record_count_next[port] < RECORD_CNT_W'(FLUSH_RECORDS);
    end
    if (flush_any && |(ur_valid & ur_room)) begin
      flush_open = '0;
    end
  end

  cps_rr_arbiter #(
      .WIDTH(NUM_PORTS)
  ) u_flush_arbiter (
      .clk    (clk),
      .rst_n  (pcie_rst_n),
      .request(flush_open),
      .grant  (flush_turn),
      .take   (|flush_turn),
      .winner (flush_turn),
      .stay   (1'b0),
      .pointer()
  );

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      flush_ready_q <= '0;
    end else begin
      flush_ready_q <= flush_turn;
    end
  end

  // ERROR LOG OF A FLUSHED REQUEST
  logic              flush_new_q;
  logic [     127:0] flush_hdr_q;
  logic [FUNC_W-1:0] flush_func_q;

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      flush_new_q <= 1'b0;
    end else begin
      flush_new_q <= ur_any_take;
    end
  end

  always_ff @(posedge clk) begin
    if (ur_any_take) begin
      flush_hdr_q  <= take_hdr;
      flush_func_q <= FUNC_W'(take_port);
    end
  end

  assign flush_event.valid = flush_new_q;
  assign flush_event.kind  = EV_UR;
  assign flush_event.hdr   = flush_hdr_q;
  assign flush_event_func  = flush_func_q;

  // LINK REQUEST
  assign link_valid        = np_count_q != '0 && cpl_space;
  assign link_req          = np_head;
  assign np_pop            = link_grant;

  // QUEUED COMPLETIONS PER PORT
  always_comb begin
    queued = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < SINK_ENTRIES; entry++) begin
        if (np_held_q[entry] && np_queue_q[entry].egress == PORT_W'(port)) begin
          queued[port] = 1'b1;
        end
      end
      if (record_valid[port] || flush_valid[port]) begin
        queued[port] = 1'b1;
      end
      // A handover still waiting for a record keeps its requester's port from being reported up
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        if (ur_valid[egress] && ur_port[egress] == PORT_W'(port)) begin
          queued[port] = 1'b1;
        end
      end
    end
  end

endmodule
