// Assertions on the L1 handshake and the request rules of power management.
module cps_pm_checker
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0]      port_up,
    input logic [NUM_PORTS-1:0][1:0] link_state,
    input logic [NUM_PORTS-1:0]      d3hot,
    input logic [NUM_PORTS-1:0]      busy,
    input logic [NUM_PORTS-1:0]      rx_wake,
    input logic [NUM_PORTS-1:0]      refuse,
    input logic [NUM_PORTS-1:0]      l1_enable,
    input logic [NUM_PORTS-1:0]      l1_req,
    input logic [NUM_PORTS-1:0]      l1_ack,
    input logic [NUM_PORTS-1:0]      rx_clock_en,

    input logic [NUM_PORTS-1:0][63:0] slot_start,
    input logic [NUM_PORTS-1:0]       slot_before,
    input logic [         63:0]       leave_bound
);

  // Checkers are not synthesized, so this initial value is allowed here.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // UPSTREAM RULE
  logic downstream_asleep;

  always_comb begin
    downstream_asleep = 1'b1;
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (link_state[port] != LINK_L1 && link_state[port] != LINK_DOWN) downstream_asleep = 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !downstream_asleep |=> ##1 !l1_req[0]);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // HANDSHAKE
    // The data link layer raises l1_ack only on a request and holds it exactly while in L1.
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(l1_ack[port]) |-> l1_req[port]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) l1_ack[port] == (link_state[port] == LINK_L1));

    // REQUEST RULES
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy[port] |=> ##1 !l1_req[port]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !port_up[port] |-> !l1_req[port]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_wake[port] |=> ##1 !l1_req[port]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) refuse[port] |=> !l1_req[port]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) l1_req[port] |-> $past(
        l1_enable[port] || d3hot[port]
    ));

    // RECEIVE CLOCK
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rx_wake[port] || !port_up[port] |-> rx_clock_en[port]);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rx_wake[port] && busy[port] |=> rx_clock_en[port] [* cps_pm_pkg::WAKE_CYCLES]);

    // SLOT LEAVE
    // The start comparison registered a cycle ahead equals the one it replaces
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        slot_before[port] == (slot_start[port] < leave_bound));
  end

endmodule
