// Handshakes, order and count of a flop queue, bound into cps_fifo.
module cps_fifo_checker #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count,
    input logic [  DEPTH-1:0] held
);

  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // REFERENCE QUEUE
  // Entries shift towards the front at every pop, so the oldest is always entry 0.
  logic [  WIDTH-1:0] entry   [DEPTH];
  logic [COUNT_W-1:0] entries;
  logic               push;
  logic               pop;

  assign push = push_valid;
  assign pop  = pop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries <= '0;
    end else begin
      entries <= entries + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      logic [COUNT_W-1:0] source;
      source = pop ? COUNT_W'(index + 1) : COUNT_W'(index);
      if (push && source == entries) begin
        entry[index] <= push_data;
      end else if (pop && index + 1 < DEPTH) begin
        entry[index] <= entry[index+1];
      end
    end
  end

  // HANDSHAKES
  a_push_full :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) push |-> push_ready && entries < COUNT_W'(DEPTH))
  else $error("push into a full queue");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pop |-> pop_valid && entries != '0)
  else $error("pop of an empty queue");

  a_ready_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) push_ready == (entries < COUNT_W'(DEPTH)))
  else $error("push ready %b with %0d of %0d entries", push_ready, entries, DEPTH);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pop_valid == (entries != '0))
  else $error("pop valid %b with %0d entries", pop_valid, entries);

  // ORDER
  a_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) pop_valid |-> pop_data == entry[0])
  else $error("front %h where %h was pushed first", pop_data, entry[0]);

  // COUNT
  a_count :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) count == entries && count <= COUNT_W'(DEPTH))
  else $error("count %0d with %0d entries of %0d", count, entries, DEPTH);

  a_held :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) $countones(held) == int'(entries))
  else $error("%0d slots held with %0d entries", $countones(held), entries);

endmodule
