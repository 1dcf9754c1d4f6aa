// Small queue in a ring of flops, with valid and ready on both sides.
module cps_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // PUSH SIDE
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,

    // POP SIDE
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,

    // CONTENTS
    output logic [COUNT_W-1:0]            count,
    output logic [  DEPTH-1:0]            held,   // slots that hold an entry
    output logic [  DEPTH-1:0][WIDTH-1:0] slots
);

  // Larger arrays belong in a RAM behind cps_ram_1r1w or cps_ram_1rw.
  localparam int FLOP_LIMIT = 4096;

  if (DEPTH < 2 || DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  if (WIDTH * DEPTH > FLOP_LIMIT) begin : g_size_check
    $error("%0d bits of flops, more than %0d", WIDTH * DEPTH, FLOP_LIMIT);
  end

  logic [WIDTH-1:0] ring      [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             push;
  logic             pop;

  // A push is made with push_valid alone and a pop with pop_ready alone, so the count and the
  // pointers stay off the ready paths. The user pushes only while push_ready is high and pops
  // only while pop_valid is high, as the checker asserts.
  assign push_ready = count != COUNT_W'(DEPTH);
  assign pop_valid  = count != '0;
  assign push       = push_valid;
  assign pop        = pop_ready;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      held      <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + PTR_W'(1);
      end
      if (pop) begin
        read_ptr <= read_ptr + PTR_W'(1);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (push && write_ptr == PTR_W'(slot)) begin
          held[slot] <= 1'b1;
        end else if (pop && read_ptr == PTR_W'(slot)) begin
          held[slot] <= 1'b0;
        end
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (push) begin
      ring[write_ptr] <= push_data;
    end
  end

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    assign slots[slot] = ring[slot];
  end

  assign pop_data = ring[read_ptr];

endmodule
