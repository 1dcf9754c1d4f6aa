// Vendor-specific extended capability of function 0: VC map, VC1 enables, schedules, safety status and interrupt.
module cps_cfg_vendor
  import cps_pkg::*;
  import cps_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pcie_rst_n,

    // REGISTER ACCESS
    input  logic               acc_valid,
    input  reg_access_t        acc,
    output logic        [31:0] rdata,

    // STATUS SOURCES
    input logic fault_set,
    input logic uncorr_set,
    input logic corr_set,

    // CONTROLS AND INTERRUPT
    output logic [   NUM_TC-1:0] tc_vc1,
    output logic [   NUM_TC-1:0] tc_en,
    output logic [NUM_PORTS-1:0] vc1_en,
    output logic                 irq,
    output logic                 fault,

    // EGRESS SCHEDULERS
    output cps_tas_pkg::table_cmd_t    sched_cmd   [NUM_PORTS],
    output cps_tas_pkg::sched_cfg_t    sched_cfg   [NUM_PORTS],
    input  cps_tas_pkg::sched_report_t sched_report[NUM_PORTS]
);

  localparam logic [NUM_TC-1:0] TC_VC1_RESET = 8'hC0;
  localparam logic [11:0] VSEC_LENGTH = 12'h0C0;

  // REGISTERS
  logic [         NUM_TC-1:0] tc_vc1_q;
  logic [         NUM_TC-1:0] tc_en_q;
  logic [      NUM_PORTS-1:0] vc1_en_q;
  logic [NUM_SAFETY_BITS-1:0] safety_status_q;
  logic [NUM_SAFETY_BITS-1:0] int_enable_q;
  logic                       irq_q;

  // READ
  logic                       sel;
  logic [               31:0] vendor_rdata;

  assign sel = acc_valid && (acc.func == '0) && (acc.addr >= REG_VSEC_HDR) && (acc.addr <= REG_VSEC_LAST);

  always_comb begin
    case (acc.addr)
      REG_VSEC_HDR:      vendor_rdata = 32'h2001_000B;
      REG_VSEC_ID:       vendor_rdata = {VSEC_LENGTH, 4'h0, 16'h0001};
      REG_VC_MAP:        vendor_rdata = {16'h0000, tc_en_q, tc_vc1_q};
      REG_VC1_ENABLE:    vendor_rdata = 32'(vc1_en_q);
      REG_SAFETY_STATUS: vendor_rdata = 32'(safety_status_q);
      REG_INT_ENABLE:    vendor_rdata = 32'(int_enable_q);
      default:           vendor_rdata = '0;
    endcase
  end

  // SCHEDULER REGISTERS, reset with the VC controls
  logic        sched_access;
  logic [31:0] sched_rdata;
  logic        sched_irq;

  assign sched_access = acc_valid && acc.func == '0;

  cps_tas_regs u_sched_regs (
      .clk      (clk),
      .rst_n    (pcie_rst_n),
      .req_valid(sched_access),
      .req_write(acc.write),
      .req_addr (acc.addr),
      .req_wdata(acc.wdata),
      .req_strb (acc.strb),
      .rsp_rdata(sched_rdata),
      .table_cmd(sched_cmd),
      .report   (sched_report),
      .cfg      (sched_cfg),
      .irq      (sched_irq)
  );

  assign rdata = (sel ? vendor_rdata : '0) | sched_rdata;

  // WRITE
  logic wr;
  logic wr_apb;

  assign wr     = sel && acc.write;
  assign wr_apb = wr && acc.apb;

  // VC CONTROL, cleared by a hot reset
  // TC0 stays on VC0 and stays enabled, so configuration requests always get through.
  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      tc_vc1_q <= TC_VC1_RESET;
      tc_en_q  <= '1;
      vc1_en_q <= '1;
    end else if (wr) begin
      if (acc.addr == REG_VC_MAP && acc.strb[0]) begin
        tc_vc1_q <= {acc.wdata[7:1], 1'b0};
      end
      if (acc.addr == REG_VC_MAP && acc.strb[1]) begin
        tc_en_q <= {acc.wdata[15:9], 1'b1};
      end
      if (acc.addr == REG_VC1_ENABLE && acc.strb[0]) begin
        vc1_en_q <= acc.wdata[NUM_PORTS-1:0];
      end
    end
  end

  // SAFETY REGISTERS, kept through a hot reset
  logic [NUM_SAFETY_BITS-1:0] status_set;
  logic [NUM_SAFETY_BITS-1:0] status_clear;

  always_comb begin
    status_set                = '0;
    status_set[SAFETY_FAULT]  = fault_set;
    status_set[SAFETY_UNCORR] = uncorr_set;
    status_set[SAFETY_CORR]   = corr_set;
  end

  assign status_clear = (wr_apb && acc.addr == REG_SAFETY_STATUS && acc.strb[0]) ? acc.wdata[NUM_SAFETY_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      safety_status_q <= '0;
      int_enable_q    <= '0;
      irq_q           <= 1'b0;
    end else begin
      safety_status_q <= status_set | (safety_status_q & ~status_clear);
      if (wr_apb && acc.addr == REG_INT_ENABLE && acc.strb[0]) begin
        int_enable_q <= acc.wdata[NUM_SAFETY_BITS-1:0];
      end
      irq_q <= |(safety_status_q & int_enable_q);
    end
  end

  // OUTPUTS
  assign tc_vc1 = tc_vc1_q;
  assign tc_en  = tc_en_q;
  assign vc1_en = vc1_en_q;
  assign irq    = (irq_q || sched_irq) && rst_n;
  assign fault  = safety_status_q[SAFETY_FAULT] && rst_n;

endmodule
