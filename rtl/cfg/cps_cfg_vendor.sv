// Vendor-specific extended capability of function 0: VC map, VC1 enables, schedules, safety registers and interrupt.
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

    // CONTAINMENT, INJECTION AND PARITY ERROR COUNTS
    input  logic        [NUM_PORTS-1:0]                 contain_set,
    output logic        [NUM_PORTS-1:0]                 contained,
    output inject_cmd_t                                 inject,
    input  logic                                        inject_made,
    input  logic                                        made_tag,
    input  logic        [ NUM_HOPS-1:0][NUM_EGRESS-1:0] found_hdr,
    input  logic        [ NUM_HOPS-1:0][NUM_EGRESS-1:0] found_pay,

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
  localparam logic [REG_ADDR_W-1:0] REG_CONTAIN = 10'h068;
  localparam logic [REG_ADDR_W-1:0] REG_INJECT = 10'h069;
  localparam logic [REG_ADDR_W-1:0] REG_COUNT_XBAR_IN = 10'h06A;  // then the crossbar output and the egress port
  localparam int COUNT_W = 16;
  localparam int FOUND_W = $clog2(NUM_EGRESS + 1);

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

  logic [31:0] safety_rdata;  // of the registers below

  assign rdata = (sel ? vendor_rdata : '0) | sched_rdata | safety_rdata;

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
  // FAULT is also set from the parity error counts, whose path a hot reset does not clear,
  // because the error log of a hot reset's first cycles can lose the event.
  logic                       found_any_q;
  logic [NUM_SAFETY_BITS-1:0] status_set;
  logic [NUM_SAFETY_BITS-1:0] status_clear;

  always_comb begin
    status_set                = '0;
    status_set[SAFETY_FAULT]  = fault_set || found_any_q;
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

  // CONTAINMENT
  // A port contained in the cycle of its release stays contained.
  logic [NUM_PORTS-1:0] contain_q;
  logic [NUM_PORTS-1:0] contain_clear;

  assign contain_clear = (wr_apb && acc.addr == REG_CONTAIN && acc.strb[0]) ? acc.wdata[NUM_PORTS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contain_q <= '0;
    end else begin
      contain_q <= contain_set | (contain_q & ~contain_clear);
    end
  end

  // INJECTION
  // Every write that leaves an injection armed counts as a new arming, so a report
  // of one made before the write, whose tag is the old one, leaves it armed.
  inject_cmd_t        inject_q;
  logic               inject_write;
  hop_e               write_hop;
  inject_kind_e       write_kind;
  logic         [2:0] write_port;
  logic               write_request;  // the write leaves INJECT_ARM set
  logic               write_arm;
  logic               inject_refused_q;

  assign inject_write = wr_apb && acc.addr == REG_INJECT;
  assign write_hop = acc.strb[0] ? hop_e'(acc.wdata[1:0]) : inject_q.hop;
  assign write_kind = acc.strb[0] ? inject_kind_e'(acc.wdata[3:2]) : inject_q.kind;
  assign write_port = acc.strb[0] ? acc.wdata[6:4] : inject_q.port;
  assign write_request = acc.strb[1] ? acc.wdata[8] : inject_q.armed;
  assign write_arm = write_request && write_hop != HOP_NONE && write_kind != INJECT_NONE
      && {1'b0, write_port} < 4'(NUM_PORTS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_q <= '{armed: 1'b0, fresh: 1'b0, tag: 1'b0, hop: HOP_XBAR_IN, kind: INJECT_HDR, port: '0};
    end else begin
      inject_q.fresh <= 1'b0;
      if (inject_write) begin
        inject_q.hop   <= write_hop;
        inject_q.kind  <= write_kind;
        inject_q.port  <= write_port;
        inject_q.armed <= write_arm;
        if (write_arm) begin
          inject_q.fresh <= 1'b1;
          inject_q.tag   <= !inject_q.tag;
        end
      end else if (inject_made && made_tag == inject_q.tag) begin
        inject_q.armed <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_refused_q <= 1'b0;
    end else if (inject_write && write_request) begin
      inject_refused_q <= !write_arm;
    end
  end

  // PARITY ERROR COUNTERS
  // The TLPs found in one cycle are added up a cycle before they are counted.
  logic [NUM_HOPS-1:0][FOUND_W-1:0] hdr_found_q;
  logic [NUM_HOPS-1:0][FOUND_W-1:0] pay_found_q;
  logic [NUM_HOPS-1:0]              count_clear;
  logic [NUM_HOPS-1:0][COUNT_W-1:0] hdr_count_q;
  logic [NUM_HOPS-1:0][COUNT_W-1:0] pay_count_q;

  function automatic logic [FOUND_W-1:0] ones(input logic [NUM_EGRESS-1:0] found);
    logic [FOUND_W-1:0] total;
    total = '0;
    for (int index = 0; index < NUM_EGRESS; index++) begin
      total += FOUND_W'(found[index]);
    end
    return total;
  endfunction

  function automatic logic [COUNT_W-1:0] saturate(input logic [COUNT_W-1:0] count, input logic [FOUND_W-1:0] found);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(found);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  for (genvar hop = 0; hop < NUM_HOPS; hop++) begin : g_count
    assign count_clear[hop] = wr_apb && acc.addr == REG_COUNT_XBAR_IN + REG_ADDR_W'(hop);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hdr_found_q[hop] <= '0;
        pay_found_q[hop] <= '0;
        hdr_count_q[hop] <= '0;
        pay_count_q[hop] <= '0;
      end else begin
        hdr_found_q[hop] <= ones(found_hdr[hop]);
        pay_found_q[hop] <= ones(found_pay[hop]);
        hdr_count_q[hop] <= saturate(count_clear[hop] ? '0 : hdr_count_q[hop], hdr_found_q[hop]);
        pay_count_q[hop] <= saturate(count_clear[hop] ? '0 : pay_count_q[hop], pay_found_q[hop]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_any_q <= 1'b0;
    end else begin
      found_any_q <= |{hdr_found_q, pay_found_q};
    end
  end

  // SAFETY REGISTER READ
  always_comb begin
    safety_rdata = '0;
    if (sel) begin
      case (acc.addr)
        REG_CONTAIN: safety_rdata = 32'(contain_q);
        REG_INJECT:
        safety_rdata = {22'h0, inject_refused_q, inject_q.armed, 1'b0, inject_q.port, inject_q.kind, inject_q.hop};
        default: begin
          for (int hop = 0; hop < NUM_HOPS; hop++) begin
            if (acc.addr == REG_COUNT_XBAR_IN + REG_ADDR_W'(hop)) begin
              safety_rdata = {pay_count_q[hop], hdr_count_q[hop]};
            end
          end
        end
      endcase
    end
  end

  // OUTPUTS
  assign tc_vc1 = tc_vc1_q;
  assign tc_en  = tc_en_q;
  assign vc1_en = vc1_en_q;
  assign irq    = (irq_q || sched_irq) && rst_n;
  assign fault  = safety_status_q[SAFETY_FAULT] && rst_n;
  assign contained = contain_q;
  assign inject = inject_q;

endmodule
