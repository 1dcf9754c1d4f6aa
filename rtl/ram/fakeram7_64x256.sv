// Simulation model of the ASAP7 platform's fakeram7_64x256 single-port SRAM macro.
module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  logic [255:0] words[64];

  // Read data is registered and holds while the macro is idle. A write cycle
  // also reads the word before the write, as the platform's own view of the
  // macro orders them, so no unknown value reaches the two-state logic.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= words[addr_in];
      if (we_in) begin
        words[addr_in] <= wd_in;
      end
    end
  end
endmodule
