// Assertions on the safety registers of the vendor capability.
module cps_cfg_vendor_checker
  import cps_pkg::*;
#(
    parameter int COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic         [NUM_PORTS-1:0]              contain_q,
    input logic         [NUM_PORTS-1:0]              contain_set,
    input logic         [NUM_PORTS-1:0]              contain_clear,
    input logic                                      inject_armed,
    input logic                                      inject_tag,
    input hop_e                                      inject_hop,
    input inject_kind_e                              inject_kind,
    input logic                                      inject_write,
    input logic                                      inject_made,
    input logic                                      inject_made_tag,
    input logic         [ NUM_HOPS-1:0]              count_clear,
    input logic         [ NUM_HOPS-1:0][COUNT_W-1:0] hdr_count_q,
    input logic         [ NUM_HOPS-1:0][COUNT_W-1:0] pay_count_q
);

  // Every assertion waits until a reset has been seen, since nothing here starts from a known state
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // CONTAINMENT
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_contain_kept :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        contain_q[port] && !contain_clear[port] |=> contain_q[port]);

    a_contain_set :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) contain_set[port] |=> contain_q[port]);

    a_contain_cause :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !contain_q[port] && !contain_set[port] |=>
        !contain_q[port]);
  end

  // INJECTION
  // Each arming is made at most once: a second report with its tag while it is still armed means
  // two hops, or one hop twice, took it.
  logic made_this_arming;

  always_ff @(posedge clk) begin
    if (!rst_n || inject_write) begin
      made_this_arming <= 1'b0;
    end else if (inject_made && inject_made_tag == inject_tag) begin
      made_this_arming <= 1'b1;
    end
  end

  a_inject_once :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      inject_made && inject_made_tag == inject_tag && !inject_write |-> !made_this_arming);

  a_inject_disarm :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      inject_armed && inject_made && inject_made_tag == inject_tag && !inject_write |=> !inject_armed);

  a_inject_nothing :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      inject_armed |-> inject_hop != HOP_NONE && inject_kind != INJECT_NONE);

  // COUNTERS
  // A counter only grows, and stays at its top, unless its register is written.
  for (genvar hop = 0; hop < NUM_HOPS; hop++) begin : g_hop
    a_header_count_grows :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !count_clear[hop] |=> hdr_count_q[hop] >= $past(
        hdr_count_q[hop]
    ));

    a_payload_count_grows :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) !count_clear[hop] |=> pay_count_q[hop] >= $past(
        pay_count_q[hop]
    ));

    a_header_count_stops :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        !count_clear[hop] && hdr_count_q[hop] == '1 |=> hdr_count_q[hop] == '1);

    a_payload_count_stops :
    assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
        !count_clear[hop] && pay_count_q[hop] == '1 |=> pay_count_q[hop] == '1);
  end

endmodule
