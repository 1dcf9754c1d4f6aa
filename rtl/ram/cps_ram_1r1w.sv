// Register file with one write and one registered read port, in flops or in the platform's macros.
module cps_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_en,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);
  // MACRO SELECTION
  // Arrays above FLOP_LIMIT bits go to register-file macros tiled in width,
  // and in depth past 64 words.
  localparam int FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT;
  localparam int MACRO_DEPTH = DEPTH <= 32 ? 32 : 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACRO_W = MACRO_DEPTH == 32 ? 46 : 64;
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int PADDED_W = COLUMNS * MACRO_W;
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
    logic [    PADDED_W-1:0] row_data         [ROWS];
    logic [    PADDED_W-1:0] read_padded;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] row;

    assign write_padded = PADDED_W'(write_data);

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row;

      assign write_row = write_addr[ADDR_W-1:MACRO_ADDR_W];
      assign row = read_addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_write_addr = write_addr[MACRO_ADDR_W-1:0];
      assign macro_read_addr = read_addr[MACRO_ADDR_W-1:0];

      always_ff @(posedge clk) begin
        if (read_en) begin
          read_row <= row;
        end
      end

      assign read_padded = row_data[read_row];
    end else begin : g_one_row
      assign write_row = '0;
      assign row = '0;
      assign read_padded = row_data[0];
      assign macro_write_addr = MACRO_ADDR_W'(write_addr);
      assign macro_read_addr = MACRO_ADDR_W'(read_addr);
    end

    // MACROS
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = write_en && write_row == ROW_W'(r);
      assign row_read  = read_en && row == ROW_W'(r);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (MACRO_DEPTH == 32) begin : g_shallow
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_write_addr),
              .wdata_in (write_padded[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_read_addr),
              .rdata_out(row_data[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_deep
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_write_addr),
              .wdata_in (write_padded[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_read_addr),
              .rdata_out(row_data[r][c*MACRO_W+:MACRO_W])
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
      if (write_en) begin
        words[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= words[read_addr];
      end
    end
  end

endmodule
