// Egress buffer: a register file behind a bypass, read ahead into a short queue of flops.
module cps_tx_buffer #(
    parameter  int DEPTH   = 64,
    parameter  int WIDTH   = 64,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // WRITE SIDE
    input logic             push,
    input logic [WIDTH-1:0] push_word,

    // READ SIDE
    output logic             head_valid,
    output logic [WIDTH-1:0] head_word,
    input  logic             pop,

    output logic [COUNT_W-1:0] count
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  // REGISTER FILE
  logic [ ADDR_W-1:0] write_addr;
  logic [ ADDR_W-1:0] read_addr;
  logic [COUNT_W-1:0] ram_count;
  logic               ram_write;
  logic               read_issue;
  logic               read_pending;  // read data arrives this cycle
  logic [  WIDTH-1:0] read_data;
  logic               bypass;

  // READ-AHEAD QUEUE
  logic [  QUEUE_W:0] queue_count;
  logic               queue_write;
  logic [  WIDTH-1:0] queue_data;

  // A beat goes straight to the queue only while nothing older waits in the register file, so
  // the order holds. A read is issued only when the queue has room for its data even if nothing
  // is popped meanwhile, which keeps the pop off the register file's read enable.
  assign bypass = push && ram_count == '0 && !read_pending && queue_count < (QUEUE_W + 1)'(QUEUE_DEPTH);
  assign ram_write = push && !bypass;
  assign read_issue = ram_count != '0 && queue_count + (QUEUE_W + 1)'(read_pending) < (QUEUE_W + 1)'(QUEUE_DEPTH);
  assign queue_write = read_pending || bypass;

  cps_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .write_en  (ram_write),
      .write_addr(write_addr),
      .write_data(push_word),
      .read_en   (read_issue),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr   <= '0;
      read_addr    <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (ram_write) begin
        write_addr <= write_addr + ADDR_W'(1);
      end
      if (read_issue) begin
        read_addr <= read_addr + ADDR_W'(1);
      end
      ram_count    <= ram_count + COUNT_W'(ram_write) - COUNT_W'(read_issue);
      read_pending <= read_issue;
    end
  end

  // QUEUE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign queue_data = read_pending ? read_data : push_word;

  cps_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_write),
      .push_ready(),
      .push_data (queue_data),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head_word),
      .count     (queue_count),
      .held      (),
      .slots     ()
  );

endmodule
