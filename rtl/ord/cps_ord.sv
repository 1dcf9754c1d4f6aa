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

  // PER STORE VC
  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    logic                                   head_valid [NUM_EGRESS] [NUM_CLS];
    logic      [HEAD_IDX_W-1:0]             head_entry [NUM_EGRESS] [NUM_CLS];
    cps_desc_t                              head_desc  [NUM_EGRESS] [NUM_CLS];
    logic                                   head_stored[NUM_EGRESS] [NUM_CLS];
    logic                                   head_killed[NUM_EGRESS] [NUM_CLS];
    logic      [   NUM_CLS-1:0]             hdr_ok     [NUM_EGRESS];
    logic      [   NUM_CLS-1:0][DCRD_W-1:0] data_avail [NUM_EGRESS];
    logic                                   elig       [NUM_EGRESS] [NUM_CLS];
    cps_desc_t                              desc       [NUM_EGRESS] [NUM_CLS];
    logic                                   stored     [NUM_EGRESS] [NUM_CLS];

    for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_egress
      assign data_avail[e] = crd[e].data_avail[v];
      for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
        assign hdr_ok[e][c] = crd[e].hdr_avail[v][c] != '0;
        assign head_valid[e][c] = voq.head_valid[e][v][c];
        assign head_entry[e][c] = voq.head_entry[e][v][c];
        assign head_desc[e][c] = voq.head_desc[e][v][c];
        assign head_stored[e][c] = voq.head_stored[e][v][c];
        assign head_killed[e][c] = voq.head_killed[e][v][c];
        assign cand.elig[e][v][c] = elig[e][c];
        assign cand.desc[e][v][c] = desc[e][c];
        assign cand.stored[e][v][c] = stored[e][c];
      end
    end

    cps_ord_vc #(
        .ENTRIES (v == 0 ? HEAD_ENTRIES_VC0 : HEAD_ENTRIES_VC1),
        .BCAST_EN(BCAST_EN)
    ) u_vc (
        .clk          (clk),
        .rst_n        (rst_n),
        .enq_valid    (voq.enq_valid[v]),
        .enq_entry    (voq.enq_entry[v]),
        .enq_desc     (voq.enq_desc[v]),
        .deq_valid    (voq.deq_valid[v]),
        .deq_egress   (voq.deq_egress[v]),
        .deq_cls      (voq.deq_cls[v]),
        .deq_bcast    (voq.deq_bcast[v]),
        .deq_killed   (voq.deq_killed[v]),
        .head_valid   (head_valid),
        .head_entry   (head_entry),
        .head_desc    (head_desc),
        .head_stored  (head_stored),
        .head_killed  (head_killed),
        .bcast_valid  (voq.bcast_valid[v]),
        .bcast_desc   (voq.bcast_desc[v]),
        .bcast_pending(voq.bcast_pending[v]),
        .bcast_stored (voq.bcast_stored[v]),
        .hdr_ok       (hdr_ok),
        .data_avail   (data_avail),
        .elig         (elig),
        .desc         (desc),
        .stored       (stored)
    );
  end

endmodule
