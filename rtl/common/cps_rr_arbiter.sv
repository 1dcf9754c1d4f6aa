// Round-robin arbiter: the first request at or after the pointer, else the first request.
module cps_rr_arbiter #(
    parameter int WIDTH = 4,
    parameter int PICKS = 1   // request sets picked side by side under one pointer
) (
    input logic clk,
    input logic rst_n,

    input  logic [PICKS-1:0][WIDTH-1:0] request,
    output logic [PICKS-1:0][WIDTH-1:0] grant,    // one-hot per set, none without a request

    // POINTER
    input  logic             take,    // a grant is taken
    input  logic [WIDTH-1:0] winner,  // the requester taken, one-hot
    input  logic             stay,    // the pointer stops at the winner instead of passing it
    output logic [WIDTH-1:0] pointer  // the requester first in turn, one-hot
);

  // The pointer is kept as a mask of the requesters at or after it, so the pick needs no
  // decoder. The mask is all ones after reset and after a grant to the last requester.
  logic [WIDTH-1:0] mask;
  logic [WIDTH-1:0] mask_after;
  logic [WIDTH-1:0] mask_from;

  function automatic logic [WIDTH-1:0] first_one(input logic [WIDTH-1:0] vector);
    logic [WIDTH-1:0] result;
    logic             found;
    result = '0;
    found  = 1'b0;
    for (int index = 0; index < WIDTH; index++) begin
      if (vector[index] && !found) begin
        result[index] = 1'b1;
        found = 1'b1;
      end
    end
    return result;
  endfunction

  // PICK
  for (genvar set = 0; set < PICKS; set++) begin : g_pick
    logic [WIDTH-1:0] high;
    logic [WIDTH-1:0] pool;

    assign high       = request[set] & mask;
    assign pool       = (|high) ? high : request[set];
    assign grant[set] = first_one(pool);
  end

  assign pointer = first_one(mask);

  // POINTER UPDATE
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int index = 0; index < WIDTH; index++) begin
      mask_after[index] = carry || winner[WIDTH-1];
      carry |= winner[index];
      mask_from[index] = carry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (take) begin
      mask <= stay ? mask_from : mask_after;
    end
  end

endmodule
