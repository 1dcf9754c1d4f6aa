// Proof harness of the crossbar's accept matching: streams wired to the egress grants as in cps_xbar.
module formal_xbar_match
  import cps_pkg::*;
#(
    parameter int STREAMS   = 2,
    parameter int BACKLOG_W = 8,
    parameter int RESERVE_W = 8
) (
    input logic clk,
    input logic src_rst_next_n,

    // GRANTS, one stream named by each egress
    input logic [     NUM_EGRESS-1:0]              gnt_valid,
    input logic [$clog2(STREAMS)-1:0]              gnt_stream[NUM_EGRESS],
    input logic [     NUM_EGRESS-1:0][BEATS_W-1:0] gnt_beats,
    input logic [     NUM_EGRESS-1:0]              gnt_stored,

    // STREAM AND EGRESS STATE
    input logic      [NUM_EGRESS-1:0]                head_elig   [STREAMS],
    input logic      [NUM_EGRESS-1:0][BACKLOG_W-1:0] egr_backlog,
    input logic      [NUM_EGRESS-1:0]                egr_hungry,
    input logic      [NUM_EGRESS-1:0][RESERVE_W-1:0] egr_reserved,
    input logic      [NUM_EGRESS-1:0]                egr_empty,
    input logic      [   STREAMS-1:0]                strm_valid,
    input cps_beat_t                                 strm_beat   [STREAMS],
    input logic      [   STREAMS-1:0]                in_take,
    input logic      [   STREAMS-1:0]                in_cut
);
  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // The source reset is known a cycle ahead
  logic src_rst_n = 1'b0;

  always_ff @(posedge clk) src_rst_n <= src_rst_next_n;

  logic [NUM_EGRESS-1:0] gnt_req[STREAMS];
  logic [NUM_EGRESS-1:0] acc_win[STREAMS];

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    cps_stream_if strm ();

    assign strm.valid    = strm_valid[stream];
    assign strm.beat     = strm_beat[stream];
    assign strm.desc     = '0;
    assign strm.desc_par = 1'b0;
    assign strm.abort    = 1'b0;

    for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_req
      assign gnt_req[stream][egress] = gnt_valid[egress] && gnt_stream[egress] == $clog2(
          STREAMS
      )'(stream);
    end

    logic                       in_valid;
    logic      [    PORT_W-1:0] in_egress;
    cps_beat_t                  in_beat;
    cps_desc_t                  in_desc;
    logic                       in_desc_par;
    logic                       in_abort;
    logic      [   BEAT_DW-1:0] in_lane_err;
    logic                       in_desc_err;
    logic                       inject_want;
    logic                       inject_take;
    logic                       open;
    logic      [NUM_EGRESS-1:0] due;
    logic                       hold;

    cps_xbar_stream #(
        .BACKLOG_W(BACKLOG_W),
        .RESERVE_W(RESERVE_W)
    ) u_stream (
        .clk           (clk),
        .rst_n         (rst_n),
        .src_rst_n     (src_rst_n),
        .src_rst_next_n(src_rst_next_n),
        .gnt_req       (gnt_req[stream]),
        .gnt_beats     (gnt_beats),
        .gnt_stored    (gnt_stored),
        .head_elig     (head_elig[stream]),
        .acc_win       (acc_win[stream]),
        .egr_backlog   (egr_backlog),
        .egr_hungry    (egr_hungry),
        .egr_reserved  (egr_reserved),
        .egr_empty     (egr_empty),
        .open          (open),
        .due           (due),
        .hold          (hold),
        .strm          (strm),
        .in_valid      (in_valid),
        .in_egress     (in_egress),
        .in_beat       (in_beat),
        .in_desc       (in_desc),
        .in_desc_par   (in_desc_par),
        .in_abort      (in_abort),
        .in_lane_err   (in_lane_err),
        .in_desc_err   (in_desc_err),
        .in_take       (in_take[stream]),
        .in_cut        (in_cut[stream]),
        .inject_kind   (INJECT_NONE),
        .inject_want   (inject_want),
        .inject_take   (inject_take),
        .inject_fire   (1'b0)
    );

    // As the crossbar checker's a_one_accept and a_accept_names, at most one bit set
    a_one_egress :
    assert property (@(posedge clk) !rst_n || (acc_win[stream] & (acc_win[stream] - 1'b1)) == '0);

    a_granted_egress :
    assert property (@(posedge clk) !rst_n || (acc_win[stream] & ~gnt_req[stream]) == '0);
  end

  // Each egress's grant names one stream, so at most one stream accepts it
  for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_egress
    logic [STREAMS-1:0] takers;

    for (genvar stream = 0; stream < STREAMS; stream++) begin : g_taker
      assign takers[stream] = acc_win[stream][egress];
    end

    a_one_stream :
    assert property (@(posedge clk) !rst_n || (takers & (takers - 1'b1)) == '0);
  end

endmodule
