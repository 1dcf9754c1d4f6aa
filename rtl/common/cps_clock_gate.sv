// Clock gate wrapper: a latch open while the clock is low, then an AND.
module cps_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

  // The library's integrated clock gate replaces this model in synthesis.
  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = enable;
  end

  assign gated_clk = clk && enable_latched;

endmodule
