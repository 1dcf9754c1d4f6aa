// Ownership of the indices of one free list, bound into cps_buf_free.
module cps_buf_free_checker #(
    parameter  int DEPTH      = 64,
    parameter  int RETURNS    = 2,
    parameter  bit REWIND     = 1'b0,
    parameter  bit ASSUME_USE = 1'b0,           // the user's rules become assumptions in a proof
    localparam int INDEX_W    = $clog2(DEPTH),
    localparam int COUNT_W    = INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                            pop,
    input logic [INDEX_W-1:0]              pop_index,
    input logic [COUNT_W-1:0]              count,
    input logic                            empty,
    input logic [  DEPTH-1:0]              free_map,
    input logic [RETURNS-1:0]              push,
    input logic [RETURNS-1:0][INDEX_W-1:0] push_index,
    input logic                            mark,
    input logic                            rewind
);

  // Every index is either on the list or held by exactly one user. A rewind
  // gives back the indices popped since the mark, so none of them may have
  // come back in between. The assertions are single clocked expressions so
  // that the formal harness proves these very lines.
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic               check_on;
  logic               mark_on;
  logic               rewind_on;
  logic [  DEPTH-1:0] held;  // popped and not given back
  logic [  DEPTH-1:0] since_mark;  // popped since the last mark
  logic               mark_spent;  // one of those was given back, so no rewind may follow
  logic [  DEPTH-1:0] popped;
  logic [  DEPTH-1:0] pushed;
  logic               push_free;  // a return of an index that is not held
  logic               push_twice;  // two returns of one index in a cycle
  logic [COUNT_W-1:0] held_count;
  logic [  DEPTH-1:0] listed;  // on the bitmap or the pick

  assign check_on  = reset_seen && rst_n;
  assign mark_on   = REWIND && mark;
  assign rewind_on = REWIND && rewind;

  // The pop of a rewind cycle is kept, and it is not part of the next rewind
  always_comb begin
    popped     = '0;
    pushed     = '0;
    push_free  = 1'b0;
    push_twice = 1'b0;
    if (pop) popped[pop_index] = 1'b1;
    for (int port = 0; port < RETURNS; port++) begin
      if (push[port]) begin
        push_free = push_free || !held[push_index[port]];
        push_twice = push_twice || pushed[push_index[port]];
        pushed[push_index[port]] = 1'b1;
      end
    end
  end

  always_comb begin
    listed = free_map;
    if (!empty) listed[pop_index] = 1'b1;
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
      held <= ((rewind_on ? held & ~since_mark : held) & ~pushed) | popped;
      if (rewind_on) begin
        since_mark <= '0;
        mark_spent <= 1'b0;
      end else if (mark_on) begin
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
  assert property (@(posedge clk) !check_on || !pop || !held[pop_index])
  else $error("index %0d handed out while it is held", pop_index);

  a_list_free :
  assert property (@(posedge clk) !check_on || listed == ~held)
  else
    $error(
        "free list %h and pick %0d (valid %b) do not hold exactly the indices not held, %h",
        free_map,
        pop_index,
        !empty,
        held
    );

  a_pick_apart :
  assert property (@(posedge clk) !check_on || empty || !free_map[pop_index])
  else $error("pick %0d is also on the bitmap", pop_index);

  a_count_free :
  assert property (@(posedge clk) !check_on || count == COUNT_W'(DEPTH) - held_count)
  else $error("free count %0d with %0d of %0d indices held", count, held_count, DEPTH);

  // USER
  if (ASSUME_USE) begin : g_assume
    u_pop_nonempty :
    assume property (@(posedge clk) !check_on || !pop || !empty);
    u_push_held :
    assume property (@(posedge clk) !check_on || !push_free);
    u_push_apart :
    assume property (@(posedge clk) !check_on || !push_twice);
    u_rewind_held :
    assume property (@(posedge clk) !check_on || !rewind_on || !mark_spent && (since_mark & pushed) == '0);
    u_rewind_alone :
    assume property (@(posedge clk) !check_on || !(rewind_on && mark_on));
  end else begin : g_assert
    a_pop_nonempty :
    assert property (@(posedge clk) !check_on || !pop || !empty)
    else $error("pop of an empty free list");
    a_push_held :
    assert property (@(posedge clk) !check_on || !push_free)
    else $error("index given back while free (returns %b, indices %h)", push, push_index);
    a_push_apart :
    assert property (@(posedge clk) !check_on || !push_twice)
    else $error("index given back twice in one cycle (returns %b, indices %h)", push, push_index);
    a_rewind_held :
    assert property (@(posedge clk) !check_on || !rewind_on || !mark_spent && (since_mark & pushed) == '0)
    else $error("rewind over an index given back since the mark");
    a_rewind_alone :
    assert property (@(posedge clk) !check_on || !(rewind_on && mark_on))
    else $error("mark and rewind in one cycle");
  end

endmodule
