// Assertions on the ingress stream occupancy that the schedulers share.
module cps_tas_common_checker
  import cps_pkg::*;
(
    input logic                  clk,
    input logic [NUM_EGRESS-1:0] src_rst_n,

    input logic [NUM_EGRESS-1:0][NUM_VC-1:0] accept,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0] take,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0] take_eop,

    input logic [NUM_EGRESS-1:0][NUM_VC-1:0][1:0] queued,
    input logic [NUM_EGRESS-1:0][NUM_VC-1:0][BEATS_W-1:0] front
);

  // Checkers are not synthesized, so this one alone may rely on an initial value
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!(&src_rst_n)) reset_seen <= 1'b1;

  for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_ingress
    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
      // The crossbar reads beats only for TLPs it has accepted
      a_take_accepted :
      assert property (@(posedge clk) disable iff (!src_rst_n[ingress] || !reset_seen)
          take[ingress][vc] |-> queued[ingress][vc] != '0);

      a_queue_bound :
      assert property (@(posedge clk) disable iff (!src_rst_n[ingress] || !reset_seen)
          queued[ingress][vc] <= 2'd2 && !(accept[ingress][vc] && queued[ingress][vc] == 2'd2
          && !(take[ingress][vc] && take_eop[ingress][vc])));

      a_front_bound :
      assert property (@(posedge clk) disable iff (!src_rst_n[ingress] || !reset_seen)
          front[ingress][vc] <= BEATS_W'(MAX_TLP_BEATS));

      // A TLP ends at its last counted beat, earlier on abort, or with one abort beat after its count
      a_eop_in_count :
      assert property (@(posedge clk) disable iff (!src_rst_n[ingress] || !reset_seen)
          take[ingress][vc] && !take_eop[ingress][vc] |-> front[ingress][vc] != '0);
    end
  end

endmodule
