// Register-file wrapper deeper than one macro, against an array model.
module ram_deep_harness #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 100,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checked
);

  localparam int ADDR_W = $clog2(DEPTH);

  // UNIT UNDER TEST
  logic              write_en;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              read_en;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;

  cps_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  // REFERENCE
  logic [WIDTH-1:0] model[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) word[bit_index+:32] = $urandom;
    return word;
  endfunction

  // STIMULUS
  // Inputs change at the falling edge, and a read is checked at the next one.
  // A read never meets a write to the same word, whose order the wrapper
  // leaves to the macro.
  initial begin
    bit               expecting;
    logic [WIDTH-1:0] expected;
    int               address;
    done = 1'b0;
    errors = 0;
    checked = 0;
    expecting = 1'b0;
    write_en = 1'b0;
    read_en = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;

    // Every word written once, so that every read has a known answer
    for (address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      model[address] = random_word();
      write_en = 1'b1;
      write_addr = ADDR_W'(address);
      write_data = model[address];
    end

    repeat (CYCLES) begin
      @(negedge clk);
      if (expecting) begin
        checked++;
        if (read_data !== expected) begin
          errors++;
          $error("ram_deep_harness: read %h, expected %h", read_data, expected);
        end
      end
      write_en = $urandom_range(99, 0) < 50;
      write_addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      write_data = random_word();
      read_en = $urandom_range(99, 0) < 60;
      read_addr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      if (write_en && read_addr == write_addr) read_addr = read_addr + 1'b1;
      expecting = read_en;
      expected = model[read_addr];
      if (write_en) model[write_addr] = write_data;
    end
    @(negedge clk);
    write_en = 1'b0;
    read_en  = 1'b0;
    done = 1'b1;
  end

endmodule
