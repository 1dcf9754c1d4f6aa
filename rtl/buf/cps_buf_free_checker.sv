// Ownership of the indices of one free list, bound into cps_buf_free.
module cps_buf_free_checker #(
    parameter  int DEPTH      = 64,
    parameter  bit ASSUME_USE = 1'b0,  // the user's rules become assumptions in a proof
    localparam int INDEX_W    = $clog2(DEPTH),
    localparam int COUNT_W    = INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic               pop,
    input logic [INDEX_W-1:0] pop_index,
    input logic [COUNT_W-1:0] count,
    input logic               push_a,
    input logic [INDEX_W-1:0] push_a_index,
    input logic               push_b,
    input logic [INDEX_W-1:0] push_b_index,
    input logic               mark,
    input logic               rewind
);

  // Every index is either on the list or held by exactly one user. A rewind
  // gives back the slots popped since the mark, so none of their indices may
  // have come back in between. The assertions are single clocked expressions
  // so that the formal harness proves these very lines.
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic               check_on;
  logic [  DEPTH-1:0] held;  // popped and not given back
  logic [  DEPTH-1:0] since_mark;  // popped since the last mark
  logic               mark_spent;  // one of those was given back, so no rewind may follow
  logic [  DEPTH-1:0] popped;
  logic [  DEPTH-1:0] pushed;
  logic [COUNT_W-1:0] held_count;

  assign check_on = reset_seen && rst_n;

  // A rewind moves the pop pointer back to the mark and ignores this cycle's pop
  always_comb begin
    popped = '0;
    pushed = '0;
    if (pop && !rewind) popped[pop_index] = 1'b1;
    if (push_a) pushed[push_a_index] = 1'b1;
    if (push_b) pushed[push_b_index] = 1'b1;
  end

  always_comb begin
    held_count = '0;
    for (int index = 0; index < DEPTH; index++) held_count += COUNT_W'(held[index]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      since_mark <= '0;
      mark_spent <= 1'b0;
    end else begin
      held <= ((rewind ? held & ~since_mark : held) & ~pushed) | popped;
      if (mark || rewind) begin
        since_mark <= popped;
        mark_spent <= 1'b0;
      end else begin
        since_mark <= since_mark | popped;
        mark_spent <= mark_spent || (since_mark & pushed) != '0;
      end
    end
  end

  // LIST
  a_pop_free :
  assert property (@(posedge clk) !check_on || !(pop && !rewind) || !held[pop_index])
  else $error("index %0d handed out while it is held", pop_index);

  a_count_free :
  assert property (@(posedge clk) !check_on || count == COUNT_W'(DEPTH) - held_count)
  else $error("free count %0d with %0d of %0d indices held", count, held_count, DEPTH);

  // USER
  if (ASSUME_USE) begin : g_assume
    u_pop_nonempty :
    assume property (@(posedge clk) !check_on || !pop || count != '0);
    u_push_a_held :
    assume property (@(posedge clk) !check_on || !push_a || held[push_a_index]);
    u_push_b_held :
    assume property (@(posedge clk) !check_on || !push_b || held[push_b_index]);
    u_push_apart :
    assume property (@(posedge clk) !check_on || !(push_a && push_b) || push_a_index != push_b_index);
    u_rewind_held :
    assume property (@(posedge clk) !check_on || !rewind || !mark_spent && (since_mark & pushed) == '0);
    u_rewind_alone :
    assume property (@(posedge clk) !check_on || !(rewind && mark));
  end else begin : g_assert
    a_pop_nonempty :
    assert property (@(posedge clk) !check_on || !pop || count != '0)
    else $error("pop of an empty free list");
    a_push_a_held :
    assert property (@(posedge clk) !check_on || !push_a || held[push_a_index])
    else $error("index %0d given back while free", push_a_index);
    a_push_b_held :
    assert property (@(posedge clk) !check_on || !push_b || held[push_b_index])
    else $error("index %0d given back while free", push_b_index);
    a_push_apart :
    assert property (@(posedge clk) !check_on || !(push_a && push_b) || push_a_index != push_b_index)
    else $error("index %0d given back twice in one cycle", push_a_index);
    a_rewind_held :
    assert property (@(posedge clk) !check_on || !rewind || !mark_spent && (since_mark & pushed) == '0)
    else $error("rewind over an index given back since the mark");
    a_rewind_alone :
    assert property (@(posedge clk) !check_on || !(rewind && mark))
    else $error("mark and rewind in one cycle");
  end

endmodule
