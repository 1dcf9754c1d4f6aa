// Power management registers of function 0, after the vendor capability.
module cps_pm_regs
  import cps_pkg::*;
  import cps_cfg_pkg::*;
  import cps_pm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER ACCESS
    input  logic               acc_valid,
    input  reg_access_t        acc,
    output logic        [31:0] rdata,

    // STATUS
    input logic [NUM_PORTS-1:0] l1_req,
    input logic [NUM_PORTS-1:0] l1_ack,
    input logic [NUM_PORTS-1:0] refused,
    input logic [NUM_PORTS-1:0] idle,

    // CONTROLS
    output logic [NUM_PORTS-1:0] l1_enable,
    output logic [   IDLE_W-1:0] idle_time,
    output logic [ WINDOW_W-1:0] l1_window
);

  // REGISTERS
  logic [NUM_PORTS-1:0] l1_enable_q;
  logic [   IDLE_W-1:0] idle_time_q;
  logic [ WINDOW_W-1:0] l1_window_q;

  // READ
  logic                 sel;
  logic [         31:0] status;
  logic [         31:0] pm_rdata;

  assign sel = acc_valid && (acc.func == '0) && (acc.addr >= PREG_HDR) && (acc.addr <= PREG_LAST);

  always_comb begin
    status                            = '0;
    status[STATUS_REQ+:NUM_PORTS]     = l1_req;
    status[STATUS_L1+:NUM_PORTS]      = l1_ack;
    status[STATUS_REFUSED+:NUM_PORTS] = refused;
    status[STATUS_IDLE+:NUM_PORTS]    = idle;
  end

  always_comb begin
    case (acc.addr)
      PREG_HDR:       pm_rdata = PM_VSEC_HDR;
      PREG_ID:        pm_rdata = PM_VSEC_ID;
      PREG_L1_ENABLE: pm_rdata = 32'(l1_enable_q);
      PREG_IDLE_TIME: pm_rdata = 32'(idle_time_q);
      PREG_L1_WINDOW: pm_rdata = 32'(l1_window_q);
      PREG_STATUS:    pm_rdata = status;
      default:        pm_rdata = '0;
    endcase
  end

  assign rdata = sel ? pm_rdata : '0;

  // WRITE, from APB and from the link alike
  logic wr;
  logic unused_apb;

  assign wr         = sel && acc.write;
  assign unused_apb = acc.apb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_enable_q <= '0;
      idle_time_q <= IDLE_TIME_RESET;
      l1_window_q <= L1_WINDOW_RESET;
    end else if (wr) begin
      if (acc.addr == PREG_L1_ENABLE && acc.strb[0]) begin
        l1_enable_q <= acc.wdata[NUM_PORTS-1:0];
      end
      if (acc.addr == PREG_IDLE_TIME) begin
        idle_time_q <= IDLE_W'(merge_write(32'(idle_time_q), acc.wdata, acc.strb));
      end
      if (acc.addr == PREG_L1_WINDOW) begin
        l1_window_q <= WINDOW_W'(merge_write(32'(l1_window_q), acc.wdata, acc.strb));
      end
    end
  end

  // OUTPUTS
  assign l1_enable = l1_enable_q;
  assign idle_time = idle_time_q;
  assign l1_window = l1_window_q;

endmodule
