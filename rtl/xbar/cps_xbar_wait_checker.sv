// Bounded wait of one egress at one crossbar stream, from the first declined grant to the accept.
module cps_xbar_wait_checker #(
    parameter  int GRANT_GAP    = 60,
    parameter  int DRAIN_CYCLES = 392,
    parameter  int WAIT_BOUND   = 5120,
    localparam int WAIT_W       = $clog2(WAIT_BOUND + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic src_rst_n,
    input logic granted,   // the egress grants the stream
    input logic accepted,  // the stream takes the egress
    input logic hold,      // the stream takes due egresses only
    input logic open       // the stream's queue can take a TLP
);

  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // WAIT COUNTERS
  // The bound holds while the egress grants the stream at least once in every GRANT_GAP cycles
  // and the stream's queue, once it holds, opens within DRAIN_CYCLES. A wait in which either
  // fails is exempt. The assertion is a single clocked expression so that the formal harness
  // proves these very lines.
  logic [WAIT_W-1:0] wait_cycles;
  logic [WAIT_W-1:0] gap_cycles;
  logic [WAIT_W-1:0] closed_cycles;
  logic              waiting;
  logic              exempt;
  logic              broken;  // a rule of the bound already failed in this wait

  assign broken = gap_cycles >= WAIT_W'(GRANT_GAP) || closed_cycles > WAIT_W'(DRAIN_CYCLES);

  always_ff @(posedge clk) begin
    if (!rst_n || !src_rst_n || accepted) begin
      waiting       <= 1'b0;
      exempt        <= 1'b0;
      wait_cycles   <= '0;
      gap_cycles    <= '0;
      closed_cycles <= '0;
    end else if (waiting || granted) begin
      waiting       <= 1'b1;
      wait_cycles   <= wait_cycles + WAIT_W'(1);
      gap_cycles    <= granted ? '0 : gap_cycles + WAIT_W'(1);
      closed_cycles <= hold && !open ? closed_cycles + WAIT_W'(1) : '0;
      if (broken) begin
        exempt <= 1'b1;
      end
    end
  end

  a_bounded_wait :
  assert property (@(posedge clk) !reset_seen || !rst_n || !src_rst_n || !waiting || exempt || broken
      || wait_cycles <= WAIT_W'(WAIT_BOUND));

endmodule
