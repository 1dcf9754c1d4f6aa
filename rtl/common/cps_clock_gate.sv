// Clock gate wrapper: the platform's integrated clock gate, or a latch and an AND.
module cps_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

`ifdef CPS_ASAP7_CELLS
  // ASAP7 ICG, a latch open while the clock is low and an AND, with its
  // enable checked against the rising edge by the library.
  ICGx2_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );
`else
  // BEHAVIOURAL MODEL
  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = enable;
  end

  assign gated_clk = clk && enable_latched;
`endif

endmodule
