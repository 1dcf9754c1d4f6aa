// Proof harness of a free list with its ownership checker.
module formal_buf_free #(
    parameter  int DEPTH   = 4,
    parameter  int RETURNS = 2,
    parameter  bit REWIND  = 1'b1,
    localparam int INDEX_W = $clog2(DEPTH)
) (
    input logic                            clk,
    input logic                            pop,
    input logic [RETURNS-1:0]              push,
    input logic [RETURNS-1:0][INDEX_W-1:0] push_index,
    input logic                            mark,
    input logic                            rewind
);
  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [INDEX_W-1:0] pop_index;
  logic [  INDEX_W:0] count;
  logic               empty;

  cps_buf_free #(
      .DEPTH  (DEPTH),
      .RETURNS(RETURNS),
      .REWIND (REWIND)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (pop),
      .pop_index (pop_index),
      .count     (count),
      .empty     (empty),
      .push      (push),
      .push_index(push_index),
      .mark      (mark),
      .rewind    (rewind)
  );

  cps_buf_free_checker #(
      .DEPTH     (DEPTH),
      .RETURNS   (RETURNS),
      .REWIND    (REWIND),
      .ASSUME_USE(1'b1)
  ) u_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (pop),
      .pop_index (pop_index),
      .count     (count),
      .empty     (empty),
      .free_map  (u_free.free_map),
      .push      (push),
      .push_index(push_index),
      .mark      (mark),
      .rewind    (rewind)
  );

endmodule
