// Every single-port RAM of the build, at the sizes the design instantiates.
module ram_1rw_uses
  import cps_pkg::*;
  import cps_tas_pkg::*;
#(
    localparam int CELL_STORE_W = 2 * (BEAT_W + BEAT_DW),
    localparam int VC0_ADDR_W   = $clog2(DATA_CELLS_VC0),
    localparam int VC1_ADDR_W   = $clog2(DATA_CELLS_VC1)
) (
    input  logic                    clk,
    input  logic                    vc0_enable,
    input  logic                    vc0_write_en,
    input  logic [  VC0_ADDR_W-1:0] vc0_addr,
    input  logic [CELL_STORE_W-1:0] vc0_write_data,
    output logic [CELL_STORE_W-1:0] vc0_read_data,
    input  logic                    vc1_enable,
    input  logic                    vc1_write_en,
    input  logic [  VC1_ADDR_W-1:0] vc1_addr,
    input  logic [CELL_STORE_W-1:0] vc1_write_data,
    output logic [CELL_STORE_W-1:0] vc1_read_data,
    input  logic                    slot_enable,
    input  logic                    slot_write_en,
    input  logic [  SLOT_IDX_W-1:0] slot_addr,
    input  slot_entry_t             slot_write_data,
    output slot_entry_t             slot_read_data
);

  // INGRESS DATA STORES
  cps_ram_1rw #(
      .DEPTH(DATA_CELLS_VC0),
      .WIDTH(CELL_STORE_W)
  ) u_vc0 (
      .clk       (clk),
      .enable    (vc0_enable),
      .write_en  (vc0_write_en),
      .addr      (vc0_addr),
      .write_data(vc0_write_data),
      .read_data (vc0_read_data)
  );

  cps_ram_1rw #(
      .DEPTH(DATA_CELLS_VC1),
      .WIDTH(CELL_STORE_W)
  ) u_vc1 (
      .clk       (clk),
      .enable    (vc1_enable),
      .write_en  (vc1_write_en),
      .addr      (vc1_addr),
      .write_data(vc1_write_data),
      .read_data (vc1_read_data)
  );

  // SLOT TABLE BANK
  cps_ram_1rw #(
      .DEPTH(SLOT_ENTRIES),
      .WIDTH($bits(slot_entry_t))
  ) u_slot (
      .clk       (clk),
      .enable    (slot_enable),
      .write_en  (slot_write_en),
      .addr      (slot_addr),
      .write_data(slot_write_data),
      .read_data (slot_read_data)
  );

endmodule
