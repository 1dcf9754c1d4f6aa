// Free list bitmap against a set model, with the last index popped while others come back.
module free_list_harness #(
    parameter int DEPTH   = 256,
    parameter int RETURNS = 2,
    parameter bit REWIND  = 1'b1,
    parameter int CYCLES  = 6000,
    parameter int SEED    = 1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checked,
    output int   last_with_return  // last free index popped in a cycle with a return
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int COUNT_W = INDEX_W + 1;

  // UNIT UNDER TEST
  logic                            rst_n;
  logic                            pop;
  logic [RETURNS-1:0]              push;
  logic [RETURNS-1:0][INDEX_W-1:0] push_index;
  logic                            mark;
  logic                            rewind;
  logic [INDEX_W-1:0]              pop_index;
  logic [COUNT_W-1:0]              count;
  logic                            empty;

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

  // REFERENCE
  // Free and held indices, those taken since the mark, and those that came
  // back at the last edge, which the registered pick cannot offer yet.
  bit model_free[DEPTH];
  int model_count;
  int held[$];
  int taken[$];
  int recent[$];
  longint unsigned rng;

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[63:32];
  endfunction

  function automatic bit chance(input int percent);
    return int'(next_random() % 100) < percent;
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR free_list_harness %0d: %s", DEPTH, message);
  endtask

  task automatic clear_inputs();
    pop = 1'b0;
    push = '0;
    push_index = '0;
    mark = 1'b0;
    rewind = 1'b0;
  endtask

  // Outputs after an edge against the model
  task automatic check_outputs();
    bit only_recent;
    checked++;
    if (int'(count) != model_count) begin
      fail($sformatf("count %0d, model holds %0d free", count, model_count));
    end
    only_recent = 1'b1;
    for (int index = 0; index < DEPTH; index++) begin
      if (model_free[index] && !(index inside {recent})) only_recent = 1'b0;
    end
    if (empty !== only_recent) begin
      fail($sformatf("empty %0b with %0d free, %0d of them back at the last edge", empty, model_count, recent.size()));
    end
    if (!empty && !model_free[pop_index]) begin
      fail($sformatf("offers index %0d, which is held", pop_index));
    end
  endtask

  // Inputs for the next edge, applied to the model as the edge takes them
  task automatic drive(input bit want_pop, input int returns, input bit want_mark, input bit want_rewind);
    int pick;
    int index;
    clear_inputs();
    recent.delete();
    if (want_rewind && REWIND) begin
      rewind = 1'b1;
      while (taken.size() != 0) begin
        index = taken.pop_front();
        model_free[index] = 1'b1;
        model_count++;
        recent.push_back(index);
        foreach (held[i]) begin
          if (held[i] == index) begin
            held.delete(i);
            break;
          end
        end
      end
    end
    if (want_mark && !rewind) begin
      mark = 1'b1;
      taken.delete();
    end
    for (int port = 0; port < RETURNS && port < returns; port++) begin
      if (held.size() <= taken.size()) break;
      pick  = int'(next_random() % unsigned'(held.size()));
      index = held[pick];
      if (index inside {taken}) continue;
      push[port] = 1'b1;
      push_index[port] = INDEX_W'(index);
      held.delete(pick);
      model_free[index] = 1'b1;
      model_count++;
      recent.push_back(index);
    end
    if (want_pop && !empty && !rewind) begin
      pop = 1'b1;
      index = int'(pop_index);
      model_free[index] = 1'b0;
      model_count--;
      held.push_back(index);
      if (REWIND) taken.push_back(index);
      if (model_count == recent.size() && recent.size() != 0) last_with_return++;
    end
  endtask

  task automatic cycle_once(input bit want_pop, input int returns, input bit want_mark, input bit want_rewind);
    drive(want_pop, returns, want_mark, want_rewind);
    @(negedge clk);
    check_outputs();
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checked = 0;
    last_with_return = 0;
    rng = 64'h2545f4914f6cdd1d ^ longint'(SEED) ^ longint'(DEPTH);
    clear_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int index = 0; index < DEPTH; index++) model_free[index] = 1'b1;
    model_count = DEPTH;
    held.delete();
    taken.delete();
    recent.delete();
    check_outputs();

    // Down to one free index, then pop it while every port returns one. A
    // mark with every pop keeps the popped indices free to return.
    while (model_count > 1) cycle_once(1'b1, 0, 1'b1, 1'b0);
    cycle_once(1'b1, RETURNS, 1'b1, 1'b0);
    repeat (3) cycle_once(1'b0, 0, 1'b0, 1'b0);

    // The last index popped with nothing coming back, then one return
    while (model_count > 0) cycle_once(1'b1, 0, 1'b1, 1'b0);
    repeat (3) cycle_once(1'b1, 0, 1'b1, 1'b0);
    cycle_once(1'b0, 1, 1'b1, 1'b0);
    repeat (2) cycle_once(1'b1, 0, 1'b1, 1'b0);

    // Returns on every port and a rewind in one cycle
    while (model_count < DEPTH / 2) cycle_once(1'b0, RETURNS, 1'b0, 1'b0);
    cycle_once(1'b1, 0, 1'b1, 1'b0);
    repeat (5) cycle_once(1'b1, 0, 1'b0, 1'b0);
    cycle_once(1'b0, RETURNS, 1'b0, 1'b1);
    repeat (3) cycle_once(1'b0, 0, 1'b0, 1'b0);

    // Random pops, returns, marks and rewinds, held near empty half the time
    for (int step = 0; step < CYCLES; step++) begin
      bit low;
      low = (step / 500) % 2 == 1;
      cycle_once(chance(low ? 80 : 50), chance(low ? 30 : 50) ? int'(next_random() % (RETURNS + 1)) : 0, chance(10),
                 chance(5));
    end

    // Everything back
    cycle_once(1'b0, 0, 1'b1, 1'b0);
    while (held.size() != 0) cycle_once(1'b0, RETURNS, 1'b0, 1'b0);
    repeat (2) cycle_once(1'b0, 0, 1'b0, 1'b0);
    if (model_count != DEPTH) fail($sformatf("model holds %0d of %0d at the end", model_count, DEPTH));
    done = 1'b1;
  end

endmodule
