// Grant shares of the egress arbiter with unequal weights, every ingress always asking.
module wrr_harness
  import cps_pkg::*;
#(
    parameter int GRANTS = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int WEIGHT_W = 4;
  localparam int EGRESS = 1;

  // Unequal weights, none of them 0, which would count as 1
  function automatic logic [NUM_EGRESS-1:0][WEIGHT_W-1:0] pick_weights();
    logic [NUM_EGRESS-1:0][WEIGHT_W-1:0] result;
    for (int ingress = 0; ingress < NUM_EGRESS; ingress++) begin
      result[ingress] = WEIGHT_W'(1 + (ingress * 5) % 7);
    end
    return result;
  endfunction

  localparam logic [NUM_EGRESS-1:0][WEIGHT_W-1:0] WEIGHTS = pick_weights();

  // UNIT UNDER TEST
  logic rst_n;

  cps_cand_if cand[NUM_EGRESS] ();
  cps_credit_if crd ();
  cps_route_if route ();
  cps_grant_if gnt ();

  cps_tas #(
      .EGRESS  (EGRESS),
      .WEIGHT_W(WEIGHT_W)
  ) u_tas (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand     (cand),
      .crd      (crd),
      .route    (route),
      .gnt      (gnt),
      .gnt_start(),
      .cand_open('1),
      .weight   (WEIGHTS)
  );

  // STIMULUS
  // Every ingress shows a posted head and a completion head on store VC0, so
  // that a grant can be given in every cycle while the class of the grant in
  // flight waits. Link VC1 is off, so all of them compete in the weighted round.
  for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_cand
    always_comb begin
      for (int egress = 0; egress < NUM_EGRESS; egress++) begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          for (int cls = 0; cls < NUM_CLS; cls++) begin
            cand[ingress].elig[egress][vc][cls] = vc == 0 && cls != int'(CLS_NP);
            cand[ingress].desc[egress][vc][cls] = '0;
            cand[ingress].desc[egress][vc][cls].egress = PORT_W'(egress);
            cand[ingress].desc[egress][vc][cls].cls = cls_e'(cls);
            cand[ingress].desc[egress][vc][cls].len_dw = LEN_W'(4);
            cand[ingress].desc[egress][vc][cls].data_credits = DCRD_W'(1);
            cand[ingress].desc[egress][vc][cls].beats = BEATS_W'(1);
            cand[ingress].stored[egress][vc][cls] = 1'b1;
          end
        end
      end
    end
  end

  assign crd.hdr_avail = '1;
  assign crd.data_avail = '1;
  assign gnt.may_grant = 1'b1;
  assign gnt.gnt_acc = gnt.gnt_valid;

  initial begin
    route.bridge = '{default: '0};
    route.tc_vc1 = '0;
    route.tc_en = '1;
    route.vc1_en = '0;
    route.fwd_block = '0;
  end

  // REFERENCE SHARES
  // With every ingress asking all the time, a full round gives each ingress
  // as many grants as its weight, so after any number of grants a count
  // differs from its share by less than one round.
  int grants[NUM_EGRESS];
  int total;

  always @(posedge clk) begin
    if (rst_n && gnt.gnt_valid && total < GRANTS) begin
      grants[gnt.gnt_src]++;
      total++;
    end
  end

  initial begin
    int weight_sum;
    errors = 0;
    done = 1'b0;
    total = 0;
    foreach (grants[ingress]) grants[ingress] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (total == GRANTS);

    weight_sum = 0;
    for (int ingress = 0; ingress < NUM_EGRESS; ingress++) weight_sum += int'(WEIGHTS[ingress]);
    for (int ingress = 0; ingress < NUM_EGRESS; ingress++) begin
      int share;
      share = GRANTS * int'(WEIGHTS[ingress]) / weight_sum;
      $display("wrr: ingress %0d weight %0d granted %0d, expected %0d", ingress, WEIGHTS[ingress], grants[ingress],
               share);
      if (grants[ingress] < share - weight_sum || grants[ingress] > share + weight_sum) begin
        errors++;
        $error("wrr: ingress %0d granted %0d times, expected %0d within %0d", ingress, grants[ingress], share,
               weight_sum);
      end
    end
    done = 1'b1;
  end

endmodule
