// Free list of buffer indices, a bitmap with a registered pick of the lowest free index.
module cps_buf_free #(
    parameter  int DEPTH   = 64,
    parameter  int RETURNS = 2,
    parameter  bit REWIND  = 1'b0,
    localparam int INDEX_W = $clog2(DEPTH),
    localparam int COUNT_W = INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input  logic               pop,
    output logic [INDEX_W-1:0] pop_index,
    output logic [COUNT_W-1:0] count,
    output logic               empty,

    // RETURNS
    input logic [RETURNS-1:0]              push,
    input logic [RETURNS-1:0][INDEX_W-1:0] push_index,

    // CHECKPOINT
    input logic mark,   // forget the indices popped before this cycle
    input logic rewind  // give back every index popped since the mark
);
  localparam int GROUP_W = INDEX_W / 2;
  localparam int GROUP = 2 ** GROUP_W;
  localparam int GROUPS = DEPTH / GROUP;

  if (DEPTH != 2 ** INDEX_W) begin : g_depth_check
    $error("DEPTH %0d is not a power of two", DEPTH);
  end

  // STATE
  // The picked index leaves the bitmap as it is registered, so the bitmap
  // holds the free indices other than the one offered.
  logic [  DEPTH-1:0] free_map;
  logic               pick_valid;
  logic [INDEX_W-1:0] pick_index;
  logic [  DEPTH-1:0] taken_map;  // popped since the mark
  logic [COUNT_W-1:0] taken_count;
  logic [COUNT_W-1:0] free_count;

  assign pop_index = pick_index;
  assign empty = !pick_valid;
  assign count = free_count;

  // FIND FIRST
  // The lowest free index in two levels, groups first and then the index
  // inside the first group that has one, all from OR terms of the bitmap.
  logic [ GROUPS-1:0] group_any;
  logic [ GROUPS-1:0] group_first;
  logic [  DEPTH-1:0] first;
  logic [INDEX_W-1:0] first_index;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |free_map[group*GROUP+:GROUP];
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_first[group] = group_any[group] && (group_any & GROUPS'((1 << group) - 1)) == '0;
    end
    for (int index = 0; index < DEPTH; index++) begin
      first[index] = free_map[index] && group_first[index/GROUP]
          && (free_map[(index/GROUP)*GROUP+:GROUP] & GROUP'((1 << (index % GROUP)) - 1)) == '0;
    end
    for (int bit_index = 0; bit_index < INDEX_W; bit_index++) begin
      first_index[bit_index] = 1'b0;
      for (int index = 0; index < DEPTH; index++) begin
        if (index[bit_index]) begin
          first_index[bit_index] = first_index[bit_index] || first[index];
        end
      end
    end
  end

  // RETURNED INDICES
  logic [DEPTH-1:0] return_map;

  always_comb begin
    return_map = '0;
    for (int port = 0; port < RETURNS; port++) begin
      if (push[port]) begin
        return_map[push_index[port]] = 1'b1;
      end
    end
    if (REWIND && rewind) begin
      return_map = return_map | taken_map;
    end
  end

  // BITMAP AND PICK
  logic load;

  assign load = !pick_valid || pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_map   <= {{(DEPTH - 1) {1'b1}}, 1'b0};
      pick_valid <= 1'b1;
      pick_index <= '0;
    end else begin
      free_map <= (free_map & ~(load ? first : '0)) | return_map;
      if (load) begin
        pick_valid <= group_any != '0;
        pick_index <= first_index;
      end
    end
  end

  // FREE COUNT
  logic [COUNT_W-1:0] return_count;

  always_comb begin
    return_count = '0;
    for (int port = 0; port < RETURNS; port++) begin
      return_count = return_count + COUNT_W'(push[port]);
    end
    if (REWIND && rewind) begin
      return_count = return_count + taken_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= COUNT_W'(DEPTH);
    end else begin
      free_count <= free_count + return_count - COUNT_W'(pop);
    end
  end

  // CHECKPOINT
  if (REWIND) begin : g_rewind
    logic [DEPTH-1:0] pop_map;

    always_comb begin
      pop_map = '0;
      pop_map[pick_index] = pop;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken_map   <= '0;
        taken_count <= '0;
      end else if (rewind) begin
        taken_map   <= '0;
        taken_count <= '0;
      end else if (mark) begin
        taken_map   <= pop_map;
        taken_count <= COUNT_W'(pop);
      end else if (pop) begin
        taken_map   <= taken_map | pop_map;
        taken_count <= taken_count + 1'b1;
      end
    end
  end else begin : g_no_rewind
    logic unused_checkpoint;

    assign taken_map = '0;
    assign taken_count = '0;
    assign unused_checkpoint = ^{mark, rewind};
  end

endmodule
