// Single-port RAM with registered read data, in flops or in the platform's SRAM macros.
module cps_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);
  // MACRO SELECTION
  // Arrays above FLOP_LIMIT bits go to macros: a row of 256-bit macros and at
  // most one narrow macro for the rest, repeated in depth when needed.
  localparam int FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT;
  localparam int MACRO_DEPTH = DEPTH <= 64 ? 64 : 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int WIDE_W = 256;
  localparam int NARROW_W = MACRO_DEPTH == 64 ? 28 : 32;
  localparam int WIDE_FULL = WIDTH / WIDE_W;
  localparam int REMAINDER = WIDTH - WIDE_FULL * WIDE_W;
  localparam int WIDE_COUNT = REMAINDER > NARROW_W ? WIDE_FULL + 1 : WIDE_FULL;
  localparam int NARROW_COUNT = (REMAINDER > 0 && REMAINDER <= NARROW_W) ? 1 : 0;
  localparam int PADDED_W = WIDE_COUNT * WIDE_W + NARROW_COUNT * NARROW_W;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  // A depth of 2^n keeps every address, and so every row index, inside its
  // array, where a read past the end would give x in simulation and any value
  // in the netlist.
  if (DEPTH != 2 ** ADDR_W) begin : g_depth_check
    $error("DEPTH %0d is not a power of two", DEPTH);
  end

  if (USE_MACRO) begin : g_macro
    logic [    PADDED_W-1:0] write_padded;
    logic [    PADDED_W-1:0] row_data     [ROWS];
    logic [    PADDED_W-1:0] read_padded;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;

    assign write_padded = PADDED_W'(write_data);

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row;

      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr[MACRO_ADDR_W-1:0];

      always_ff @(posedge clk) begin
        if (enable && !write_en) begin
          read_row <= row;
        end
      end

      assign read_padded = row_data[read_row];
    end else begin : g_one_row
      assign row = '0;
      assign read_padded = row_data[0];
      assign macro_addr = MACRO_ADDR_W'(addr);
    end

    // MACROS
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;

      assign row_enable = enable && row == ROW_W'(r);

      for (genvar w = 0; w < WIDE_COUNT; w++) begin : g_wide
        if (MACRO_DEPTH == 64) begin : g_shallow
          fakeram7_64x256 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_en),
              .addr_in(macro_addr),
              .wd_in (write_padded[w*WIDE_W+:WIDE_W]),
              .rd_out(row_data[r][w*WIDE_W+:WIDE_W])
          );
        end else begin : g_deep
          fakeram7_256x256 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_en),
              .addr_in(macro_addr),
              .wd_in (write_padded[w*WIDE_W+:WIDE_W]),
              .rd_out(row_data[r][w*WIDE_W+:WIDE_W])
          );
        end
      end

      if (NARROW_COUNT == 1) begin : g_narrow
        if (MACRO_DEPTH == 64) begin : g_shallow
          fakeram7_64x28 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_en),
              .addr_in(macro_addr),
              .wd_in (write_padded[WIDE_COUNT*WIDE_W+:NARROW_W]),
              .rd_out(row_data[r][WIDE_COUNT*WIDE_W+:NARROW_W])
          );
        end else begin : g_deep
          fakeram7_256x32 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_en),
              .addr_in(macro_addr),
              .wd_in (write_padded[WIDE_COUNT*WIDE_W+:NARROW_W]),
              .rd_out(row_data[r][WIDE_COUNT*WIDE_W+:NARROW_W])
          );
        end
      end
    end

    // READ DATA
    assign read_data = read_padded[WIDTH-1:0];

    if (PADDED_W > WIDTH) begin : g_pad
      logic unused_pad;

      assign unused_pad = ^read_padded[PADDED_W-1:WIDTH];
    end
  end else begin : g_flop
    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write_en) begin
          words[addr] <= write_data;
        end else begin
          read_data <= words[addr];
        end
      end
    end
  end

endmodule
