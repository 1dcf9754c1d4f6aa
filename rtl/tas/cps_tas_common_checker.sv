// Assertions on the crossbar queue mirrors that the schedulers share.
module cps_tas_common_checker
  import cps_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_EGRESS-1:0] src_rst_n,

    input logic [NUM_EGRESS-1:0][NUM_VC-1:0] accept,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0] take,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0] take_eop,

    input logic [NUM_EGRESS-1:0][NUM_VC-1:0][1:0] queued,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0][BEATS_W-1:0] front,

    input logic [NUM_EGRESS-1:0]      matched,
    input logic [NUM_EGRESS-1:0]      moved,
    input logic [NUM_EGRESS-1:0]      moved_eop,
    input logic [NUM_EGRESS-1:0][2:0] egress_count
);

  // Checkers are not synthesized, so this one alone may rely on an initial value
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // A crossbar egress holds at most four matched TLPs and moves beats only for them
  for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_egress
    a_egress_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        egress_count[egress] <= 3'd4 && !(matched[egress] && egress_count[egress] == 3'd4
        && !(moved[egress] && moved_eop[egress])));

    a_move_matched :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) moved[egress] |-> egress_count[egress] != '0);
  end

  for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_ingress
    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
      // The crossbar reads beats only for TLPs it has accepted
      a_take_accepted :
      assert property (@(posedge clk) disable iff (!rst_n || !src_rst_n[ingress] || !reset_seen)
          take[ingress][vc] |-> queued[ingress][vc] != '0);

      a_queue_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !src_rst_n[ingress] || !reset_seen)
          queued[ingress][vc] <= 2'd2 && !(accept[ingress][vc] && queued[ingress][vc] == 2'd2
          && !(take[ingress][vc] && take_eop[ingress][vc])));

      a_front_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !src_rst_n[ingress] || !reset_seen)
          front[ingress][vc] <= BEATS_W'(MAX_TLP_BEATS));

      // A TLP ends at its last counted beat, earlier on abort, or with one abort beat after its count
      a_eop_in_count :
      assert property (@(posedge clk) disable iff (!rst_n || !src_rst_n[ingress] || !reset_seen)
          take[ingress][vc] && !take_eop[ingress][vc] |-> front[ingress][vc] != '0);
    end
  end

endmodule
