// Ordering unit of one ingress port: decides which queue heads may be scheduled.
module cps_ord
  import cps_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    cps_voq_if.order   voq,
    cps_credit_if.user crd  [NUM_EGRESS],
    cps_admit_if.order adm  [ NUM_PORTS],
    cps_route_if.user  route,
    cps_cand_if.src    cand
);

  // Broadcasts enter at the upstream port only.
  localparam bit BCAST_EN = PORT == 0;

  // Blocked egresses are not gated here: configuration requests still pass a
  // blocked port and cannot be told apart by the descriptor, and cps_rx
  // discards everything else sent there. The broadcast entry number is not
  // needed either.
  logic unused_inputs;
  assign unused_inputs = ^{route.fwd_block, voq.bcast_entry[0], voq.bcast_entry[NUM_VC-1]};

  // EGRESS CREDITS PER LINK VC
  // The local sink has no VC1. A TLP stored on VC1 has a TC that maps to VC1, so it takes VC1
  // credits exactly at the egresses with VC1 enabled. A VC0 head picks its VC by its TC.
  logic [NUM_EGRESS-1:0]                          vc1_en;
  logic [    NUM_VC-1:0][NUM_CLS-1:0]             hdr_ok        [NUM_EGRESS];
  logic [    NUM_VC-1:0][NUM_CLS-1:0][DCRD_W-1:0] data_avail    [NUM_EGRESS];
  logic [   NUM_CLS-1:0]                          vc1_hdr_ok    [NUM_EGRESS];
  logic [   NUM_CLS-1:0][ DCRD_W-1:0]             vc1_data_avail[NUM_EGRESS];

  assign vc1_en = {1'b0, route.vc1_en};

  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_credit
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
        assign hdr_ok[e][v][c] = crd[e].hdr_avail[v][c] != '0;
      end
    end
    assign data_avail[e]     = crd[e].data_avail;
    assign vc1_hdr_ok[e]     = hdr_ok[e][vc1_en[e]];
    assign vc1_data_avail[e] = data_avail[e][vc1_en[e]];
  end

  // VC0: ONE QUEUE PER EGRESS AND CLASS
  logic      elig0  [NUM_EGRESS][NUM_CLS];
  cps_desc_t desc0  [NUM_EGRESS][NUM_CLS];
  logic      stored0[NUM_EGRESS][NUM_CLS];
  logic      head0  [NUM_EGRESS][NUM_CLS];

  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_head0
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      assign head0[e][c] = voq.head_valid[e][0][c];
    end
  end

  cps_ord_vc #(
      .ENTRIES (HEAD_ENTRIES_VC0),
      .BCAST_EN(BCAST_EN)
  ) u_vc0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (voq.enq_valid[0]),
      .enq_entry    (voq.enq_entry[0]),
      .enq_desc     (voq.enq_desc[0]),
      .deq_valid    (voq.deq_valid[0]),
      .deq_egress   (voq.deq_egress[0]),
      .deq_cls      (voq.deq_cls[0]),
      .deq_bcast    (voq.deq_bcast[0]),
      .deq_killed   (voq.deq_killed[0]),
      .pop_hold     (voq.pop_hold[0]),
      .head_valid   (head0),
      .head_entry   (voq.head_entry),
      .head_desc    (voq.head_desc),
      .head_stored  (voq.head_stored),
      .head_killed  (voq.head_killed),
      .bcast_valid  (voq.bcast_valid[0]),
      .bcast_desc   (voq.bcast_desc[0]),
      .bcast_pending(voq.bcast_pending[0]),
      .bcast_stored (voq.bcast_stored[0]),
      .tc_vc1       (route.tc_vc1),
      .vc1_en       (vc1_en),
      .hdr_ok       (hdr_ok),
      .data_avail   (data_avail),
      .elig         (elig0),
      .desc         (desc0),
      .stored       (stored0)
  );

  // VC1: ONE QUEUE PER EGRESS, CLASS AND TC
  // The local sink has no schedule and admits every TC.
  logic      [ NUM_TC-1:0] admit  [NUM_EGRESS];
  logic      [NUM_CLS-1:0] refuse [NUM_EGRESS];
  logic                    elig1  [NUM_EGRESS] [NUM_CLS];
  cps_desc_t               desc1  [NUM_EGRESS] [NUM_CLS];
  logic                    stored1[NUM_EGRESS] [NUM_CLS];

  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_admit
    if (e < NUM_PORTS) begin : g_port
      assign admit[e]  = adm[e].admit[PORT];
      assign refuse[e] = adm[e].refuse[PORT];
    end else begin : g_local
      assign admit[e]  = '1;
      assign refuse[e] = '0;
    end
  end

  cps_ord_tc #(
      .ENTRIES (HEAD_ENTRIES_VC1),
      .BCAST_EN(BCAST_EN)
  ) u_vc1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (voq.enq_valid[1]),
      .enq_entry    (voq.enq_entry[1]),
      .enq_desc     (voq.enq_desc[1]),
      .deq_valid    (voq.deq_valid[1]),
      .deq_entry    (voq.deq_entry[1]),
      .deq_egress   (voq.deq_egress[1]),
      .deq_cls      (voq.deq_cls[1]),
      .deq_bcast    (voq.deq_bcast[1]),
      .deq_killed   (voq.deq_killed[1]),
      .pop_hold     (voq.pop_hold[1]),
      .entry_head   (voq.tc_head),
      .entry_desc   (voq.tc_desc),
      .entry_stored (voq.tc_stored),
      .entry_killed (voq.tc_killed),
      .bcast_valid  (voq.bcast_valid[1]),
      .bcast_desc   (voq.bcast_desc[1]),
      .bcast_pending(voq.bcast_pending[1]),
      .bcast_stored (voq.bcast_stored[1]),
      .hdr_ok       (vc1_hdr_ok),
      .data_avail   (vc1_data_avail),
      .admit        (admit),
      .refuse       (refuse),
      .elig         (elig1),
      .desc         (desc1),
      .stored       (stored1)
  );

  // Queue state that the ordering units do not use
  logic unused_queue_state;
  assign unused_queue_state = ^{voq.deq_entry[0], voq.deq_tc[0], voq.deq_tc[1]};

  // CANDIDATES
  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_cand
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      assign cand.elig[e][0][c]   = elig0[e][c];
      assign cand.desc[e][0][c]   = desc0[e][c];
      assign cand.stored[e][0][c] = stored0[e][c];
      assign cand.elig[e][1][c]   = elig1[e][c];
      assign cand.desc[e][1][c]   = desc1[e][c];
      assign cand.stored[e][1][c] = stored1[e][c];
    end
  end

endmodule
