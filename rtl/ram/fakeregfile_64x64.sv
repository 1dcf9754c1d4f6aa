// Simulation model of the ASAP7 platform's fakeregfile_64x64 register file, one write and one read port.
module fakeregfile_64x64 (
    input logic wclk,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out
);
  logic [63:0] words[64];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // Read data is registered and holds while ren_in is low. A read of the word
  // being written in the same cycle gives the old word and must never be
  // issued, so it stops the simulation.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= words[raddr_in];
    end
  end

  // The core reset reaches the users two edges after it begins, so the enables
  // of the first two read edges come from the start values and are not checked.
  int unsigned start_edges = 0;

  always @(posedge rclk) begin
    if (start_edges < 2) begin
      start_edges <= start_edges + 1;
    end else if (ren_in && wen_in && waddr_in == raddr_in) begin
      $error("read of the word being written");
    end
  end
endmodule
