// Proof harness of the bounded wait at one crossbar stream, with its egresses' grants left free.
module formal_xbar_wait
  import cps_pkg::*;
#(
    parameter  int EGRESSES    = 3,  // egresses that grant the stream
    parameter  int DUE_AGE     = 1,
    parameter  int HOLD_CYCLES = 6,
    parameter  int BACKLOG_W   = 8,
    parameter  int RESERVE_W   = 8,
    parameter  int GRANT_GAP   = 2,
    // The drain and the bound are the crossbar checker's formulas
    localparam int DRAIN_CYCLES = HOLD_CYCLES - 2 * GRANT_GAP,
    localparam int WAIT_BOUND   = EGRESSES * (DUE_AGE + HOLD_CYCLES)
) (
    input logic clk,
    input logic src_rst_next_n,

    // GRANTS OF THE EGRESSES THAT NAME THIS STREAM
    input logic [EGRESSES-1:0]                            gnt_valid,
    input logic [NUM_EGRESS-1:0][BEATS_W-1:0]             gnt_beats,
    input logic [NUM_EGRESS-1:0]                          gnt_stored,
    input logic [NUM_EGRESS-1:0]                          head_elig,

    // EGRESS STATE
    input logic [NUM_EGRESS-1:0][BACKLOG_W-1:0] egr_backlog,
    input logic [NUM_EGRESS-1:0]                egr_hungry,
    input logic [NUM_EGRESS-1:0][RESERVE_W-1:0] egr_reserved,
    input logic [NUM_EGRESS-1:0]                egr_empty,

    // BUFFER READ STREAM AND INPUT REGISTER
    input logic      strm_valid,
    input cps_beat_t strm_beat,
    input logic      in_take,
    input logic      in_cut
);
  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // The source reset is known a cycle ahead
  logic src_rst_n = 1'b0;

  always_ff @(posedge clk) src_rst_n <= src_rst_next_n;

  logic [NUM_EGRESS-1:0] gnt_req;

  assign gnt_req = NUM_EGRESS'(gnt_valid);

  // DESIGN
  cps_stream_if strm ();

  assign strm.valid    = strm_valid;
  assign strm.beat     = strm_beat;
  assign strm.desc     = '0;
  assign strm.desc_par = 1'b0;
  assign strm.abort    = 1'b0;

  logic      [NUM_EGRESS-1:0] acc_win;
  logic                       open;
  logic      [NUM_EGRESS-1:0] due;
  logic                       hold;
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

  cps_xbar_stream #(
      .BACKLOG_W  (BACKLOG_W),
      .RESERVE_W  (RESERVE_W),
      .DUE_AGE    (DUE_AGE),
      .HOLD_CYCLES(HOLD_CYCLES)
  ) u_stream (
      .clk           (clk),
      .rst_n         (rst_n),
      .src_rst_n     (src_rst_n),
      .src_rst_next_n(src_rst_next_n),
      .gnt_req       (gnt_req),
      .gnt_beats     (gnt_beats),
      .gnt_stored    (gnt_stored),
      .head_elig     (head_elig),
      .acc_win       (acc_win),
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
      .in_take       (in_take),
      .in_cut        (in_cut),
      .inject_kind   (INJECT_NONE),
      .inject_want   (inject_want),
      .inject_take   (inject_take),
      .inject_fire   (1'b0)
  );

  // BOUNDED WAIT, the crossbar checker's lines for each egress
  for (genvar egress = 0; egress < EGRESSES; egress++) begin : g_wait
    cps_xbar_wait_checker #(
        .GRANT_GAP   (GRANT_GAP),
        .DRAIN_CYCLES(DRAIN_CYCLES),
        .WAIT_BOUND  (WAIT_BOUND)
    ) u_wait (
        .clk      (clk),
        .rst_n    (rst_n),
        .src_rst_n(src_rst_n),
        .granted  (gnt_req[egress]),
        .accepted (acc_win[egress]),
        .hold     (hold),
        .open     (open)
    );

    // An egress grants only an eligible head, and the head stays eligible while it waits, since
    // the bound is stated for a TLP that may leave
    u_grant_eligible :
    assume property (@(posedge clk) !gnt_req[egress] || head_elig[egress]);
    u_stays_eligible :
    assume property (@(posedge clk) !u_wait.waiting || head_elig[egress]);
  end

  // The buffer streams only TLPs that the crossbar accepted
  u_stream_accepted :
  assume property (@(posedge clk) !rst_n || !src_rst_n || !strm_valid || u_stream.queue_count != '0);

endmodule
