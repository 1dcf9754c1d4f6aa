// One-shot state of a parity error injection at one hop, kept through a hot reset.
module cps_inject_shot (
    input logic clk,
    input logic rst_n,  // core reset only, so a report made just before a hot reset still leaves

    input  logic fresh,     // the command was armed again
    input  logic tag,       // of the armed command
    input  logic fire,      // the injection is made here in this cycle
    output logic spent,     // made here since the last arming
    output logic made,      // report, the cycle after the injection
    output logic made_tag
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spent    <= 1'b0;
      made     <= 1'b0;
      made_tag <= 1'b0;
    end else begin
      if (fire) begin
        spent <= 1'b1;
      end else if (fresh) begin
        spent <= 1'b0;
      end
      made     <= fire;
      made_tag <= tag;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !spent);
`endif

endmodule
