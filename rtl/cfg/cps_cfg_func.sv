// One Type 1 function: bridge header, power management, PCI Express and AER capabilities.
module cps_cfg_func
  import cps_pkg::*;
  import cps_cfg_pkg::*;
#(
    parameter int          PORT      = 0,
    parameter logic [15:0] VENDOR_ID = 16'hCA05,
    parameter logic [15:0] DEVICE_ID = 16'h0108
) (
    input logic clk,
    input logic rst_n,
    input logic pcie_rst_n,

    // REGISTER ACCESS
    input  logic               acc_valid,
    input  reg_access_t        acc,
    output logic        [31:0] rdata,

    // BUS AND DEVICE CAPTURE, function 0 only
    input  logic       capture,
    input  logic [7:0] capture_bus,
    input  logic [4:0] capture_dev,
    output logic [7:0] captured_bus,
    output logic [4:0] captured_dev,

    // PORT STATE AND ERRORS
    input logic       [1:0] link_state,
    input cfg_event_t       events    [NUM_EVENT_SRC],

    // SERR# ENABLES OF FUNCTION 0, which pass the messages of the other functions
    input logic upstream_serr_en,
    input logic upstream_bridge_serr_en,

    // OUTPUTS
    output cps_bridge_cfg_t                   bridge,
    output logic                              sec_bus_reset,
    output logic                              uncorr_pulse,
    output logic                              corr_pulse,
    output logic                              internal_pulse,
    output logic                              serr_en,
    output logic                              bridge_serr_en,
    output logic            [NUM_ERR_MSG-1:0] msg_set
);

  localparam logic [3:0] PORT_TYPE = (PORT == 0) ? 4'h5 : 4'h6;
  localparam logic [11:0] AER_NEXT = (PORT == 0) ? 12'h140 : 12'h000;
  localparam logic [7:0] PORT_NUMBER = 8'(PORT);
  localparam logic [5:0] MAX_WIDTH = 6'(LINK_WIDTH);
  localparam logic [3:0] SPEED_16GT = 4'h4;
  localparam logic [2:0] MPS_512 = 3'd2;
  localparam logic [1:0] PM_D0 = 2'd0;
  localparam logic [1:0] PM_D3HOT = 2'd3;

  // REGISTERS
  logic        io_en_q;
  logic        mem_en_q;
  logic        bus_master_q;
  logic        parity_resp_q;
  logic        serr_en_q;
  logic        parity_detected_q;
  logic [ 7:0] cache_line_q;
  logic [ 7:0] pri_bus_q;
  logic [ 7:0] sec_bus_q;
  logic [ 7:0] sub_bus_q;
  logic [ 3:0] io_base_q;
  logic [ 3:0] io_limit_q;
  logic [11:0] mem_base_q;
  logic [11:0] mem_limit_q;
  logic [11:0] pref_base_q;
  logic [11:0] pref_limit_q;
  logic [31:0] pref_base_up_q;
  logic [31:0] pref_limit_up_q;
  logic [15:0] io_base_up_q;
  logic [15:0] io_limit_up_q;
  logic [ 7:0] int_line_q;
  logic        bc_parity_q;
  logic        bc_serr_q;
  logic        sbr_q;
  logic [ 1:0] pm_state_q;
  logic [ 3:0] err_report_q;  // UR, fatal, non-fatal, correctable reporting enables
  logic [ 2:0] mps_q;
  logic        ext_tag_q;
  logic [ 3:0] dev_status_q;  // UR, fatal, non-fatal, correctable detected
  logic [ 1:0] aspm_q;
  logic        common_clock_q;
  logic        ext_synch_q;
  logic [ 7:0] captured_bus_q;
  logic [ 4:0] captured_dev_q;

  // LINK STATUS
  logic        link_up;
  logic        link_training;
  logic [ 3:0] link_speed;
  logic [ 5:0] link_width;

  assign link_up       = link_state != LINK_DOWN;
  assign link_training = link_state == LINK_RECOVERY;
  assign link_speed    = link_up ? SPEED_16GT : 4'h0;
  assign link_width    = link_up ? MAX_WIDTH : 6'h0;

  // AER
  logic        sel;
  logic [31:0] aer_rdata;
  logic        set_correctable;
  logic        set_nonfatal;
  logic        set_fatal;
  logic        set_unsupported;
  logic        set_parity;

  assign sel = acc_valid && (acc.func == FUNC_W'(PORT));

  // A message of function p passes the upstream bridge as one forwarded from its secondary side.
  logic cor_passes;
  logic uncor_passes;

  if (PORT == 0) begin : g_upstream
    logic unused_upstream;
    assign unused_upstream = ^{upstream_serr_en, upstream_bridge_serr_en};
    assign cor_passes      = 1'b1;
    assign uncor_passes    = 1'b1;
  end else begin : g_downstream
    assign cor_passes   = upstream_bridge_serr_en;
    assign uncor_passes = upstream_bridge_serr_en && upstream_serr_en;
  end

  // Every register here reacts alike to APB and to the link.
  logic unused_source;
  assign unused_source = acc.apb;

  cps_cfg_aer #(
      .NEXT_OFFSET(AER_NEXT)
  ) u_aer (
      .clk            (clk),
      .rst_n          (rst_n),
      .events         (events),
      .report_en      (err_report_q),
      .serr_en        (serr_en_q),
      .cor_passes     (cor_passes),
      .uncor_passes   (uncor_passes),
      .sel            (sel),
      .addr           (acc.addr),
      .write          (acc.write),
      .wdata          (acc.wdata),
      .strb           (acc.strb),
      .rdata          (aer_rdata),
      .set_correctable(set_correctable),
      .set_nonfatal   (set_nonfatal),
      .set_fatal      (set_fatal),
      .set_unsupported(set_unsupported),
      .set_parity     (set_parity),
      .uncorr_pulse   (uncorr_pulse),
      .corr_pulse     (corr_pulse),
      .internal_pulse (internal_pulse),
      .msg_set        (msg_set)
  );

  // READ
  logic [31:0] header_rdata;

  always_comb begin
    header_rdata = '0;
    case (acc.addr)
      REG_ID:            header_rdata = {DEVICE_ID, VENDOR_ID};
      REG_CMD: begin
        header_rdata = {
          parity_detected_q,
          10'b0,
          1'b1,
          4'b0,
          7'b0,
          serr_en_q,
          1'b0,
          parity_resp_q,
          3'b0,
          bus_master_q,
          mem_en_q,
          io_en_q
        };
      end
      REG_CLASS:         header_rdata = 32'h0604_0000;
      REG_HDRTYPE:       header_rdata = {8'h00, 8'h01, 8'h00, cache_line_q};
      REG_BUS:           header_rdata = {8'h00, sub_bus_q, sec_bus_q, pri_bus_q};
      REG_IO:            header_rdata = {16'h0000, io_limit_q, 4'h1, io_base_q, 4'h1};
      REG_MEM:           header_rdata = {mem_limit_q, 4'h0, mem_base_q, 4'h0};
      REG_PREF:          header_rdata = {pref_limit_q, 4'h1, pref_base_q, 4'h1};
      REG_PREF_BASE_UP:  header_rdata = pref_base_up_q;
      REG_PREF_LIMIT_UP: header_rdata = pref_limit_up_q;
      REG_IO_UP:         header_rdata = {io_limit_up_q, io_base_up_q};
      REG_CAP_PTR:       header_rdata = 32'h0000_0040;
      REG_BRIDGE_CTL:    header_rdata = {9'b0, sbr_q, 4'b0, bc_serr_q, bc_parity_q, 8'h00, int_line_q};
      REG_PM_CAP:        header_rdata = 32'h0003_5001;
      REG_PM_CSR:        header_rdata = {28'b0, 1'b1, 1'b0, pm_state_q};
      REG_EXP_CAP:       header_rdata = {8'h00, PORT_TYPE, 4'h2, 16'h0010};
      REG_DEV_CAP:       header_rdata = 32'h0000_8022;
      REG_DEV_CTL:       header_rdata = {12'b0, dev_status_q, 7'b0, ext_tag_q, mps_q, 1'b0, err_report_q};
      REG_LINK_CAP: begin
        header_rdata = {PORT_NUMBER, 1'b0, 1'b1, 1'b0, 1'b1, 2'b0, 3'b010, 3'b000, 2'b10, MAX_WIDTH, SPEED_16GT};
      end
      REG_LINK_CTL: begin
        header_rdata = {
          2'b0,
          link_up,
          1'b0,
          link_training,
          1'b0,
          link_width,
          link_speed,
          8'b0,
          ext_synch_q,
          common_clock_q,
          4'b0,
          aspm_q
        };
      end
      REG_DEV_CAP2:      header_rdata = 32'h0001_0040;
      REG_LINK_CAP2:     header_rdata = 32'h0000_001E;
      REG_LINK_CTL2:     header_rdata = 32'h0000_0004;
      default:           header_rdata = '0;
    endcase
  end

  assign rdata = sel ? (header_rdata | aer_rdata) : '0;

  // WRITE
  logic        wr;
  logic [31:0] merged;

  assign wr     = sel && acc.write;
  assign merged = merge_write(header_rdata, acc.wdata, acc.strb);

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      io_en_q         <= 1'b0;
      mem_en_q        <= 1'b0;
      bus_master_q    <= 1'b0;
      parity_resp_q   <= 1'b0;
      serr_en_q       <= 1'b0;
      cache_line_q    <= '0;
      pri_bus_q       <= '0;
      sec_bus_q       <= '0;
      sub_bus_q       <= '0;
      io_base_q       <= '0;
      io_limit_q      <= '0;
      mem_base_q      <= '0;
      mem_limit_q     <= '0;
      pref_base_q     <= '0;
      pref_limit_q    <= '0;
      pref_base_up_q  <= '0;
      pref_limit_up_q <= '0;
      io_base_up_q    <= '0;
      io_limit_up_q   <= '0;
      int_line_q      <= '0;
      bc_parity_q     <= 1'b0;
      bc_serr_q       <= 1'b0;
      sbr_q           <= 1'b0;
      pm_state_q      <= PM_D0;
      err_report_q    <= '0;
      mps_q           <= '0;
      ext_tag_q       <= 1'b0;
      aspm_q          <= '0;
      common_clock_q  <= 1'b0;
      ext_synch_q     <= 1'b0;
    end else if (wr) begin
      case (acc.addr)
        REG_CMD: begin
          io_en_q       <= merged[0];
          mem_en_q      <= merged[1];
          bus_master_q  <= merged[2];
          parity_resp_q <= merged[6];
          serr_en_q     <= merged[8];
        end
        REG_HDRTYPE:       cache_line_q <= merged[7:0];
        REG_BUS: begin
          pri_bus_q <= merged[7:0];
          sec_bus_q <= merged[15:8];
          sub_bus_q <= merged[23:16];
        end
        REG_IO: begin
          io_base_q  <= merged[7:4];
          io_limit_q <= merged[15:12];
        end
        REG_MEM: begin
          mem_base_q  <= merged[15:4];
          mem_limit_q <= merged[31:20];
        end
        REG_PREF: begin
          pref_base_q  <= merged[15:4];
          pref_limit_q <= merged[31:20];
        end
        REG_PREF_BASE_UP:  pref_base_up_q <= merged;
        REG_PREF_LIMIT_UP: pref_limit_up_q <= merged;
        REG_IO_UP: begin
          io_base_up_q  <= merged[15:0];
          io_limit_up_q <= merged[31:16];
        end
        REG_BRIDGE_CTL: begin
          int_line_q  <= merged[7:0];
          bc_parity_q <= merged[16];
          bc_serr_q   <= merged[17];
          sbr_q       <= (PORT != 0) && merged[22];
        end
        REG_PM_CSR: begin
          if (merged[1:0] == PM_D0 || merged[1:0] == PM_D3HOT) begin
            pm_state_q <= merged[1:0];
          end
        end
        REG_DEV_CTL: begin
          err_report_q <= merged[3:0];
          mps_q        <= merged[7:5];
          ext_tag_q    <= merged[8];
        end
        REG_LINK_CTL: begin
          aspm_q         <= merged[1:0];
          common_clock_q <= merged[6];
          ext_synch_q    <= merged[7];
        end
        default:           ;
      endcase
    end
  end

  // STATUS BITS, a set in the cycle of a clear wins
  logic [3:0] status_set;
  logic [3:0] status_clear;
  logic       parity_clear;

  assign status_set   = {set_unsupported, set_fatal, set_nonfatal, set_correctable};
  assign status_clear = (wr && acc.addr == REG_DEV_CTL && acc.strb[2]) ? acc.wdata[19:16] : '0;
  assign parity_clear = wr && acc.addr == REG_CMD && acc.strb[3] && acc.wdata[31];

  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      parity_detected_q <= 1'b0;
      dev_status_q      <= '0;
    end else begin
      parity_detected_q <= set_parity || (parity_detected_q && !parity_clear);
      dev_status_q      <= status_set | (dev_status_q & ~status_clear);
    end
  end

  // BUS AND DEVICE NUMBER
  always_ff @(posedge clk) begin
    if (!pcie_rst_n) begin
      captured_bus_q <= '0;
      captured_dev_q <= '0;
    end else if (capture && PORT == 0) begin
      captured_bus_q <= capture_bus;
      captured_dev_q <= capture_dev;
    end
  end

  assign captured_bus = captured_bus_q;
  assign captured_dev = captured_dev_q;

  // ROUTING FIELDS
  always_comb begin
    bridge.pri_bus    = pri_bus_q;
    bridge.sec_bus    = sec_bus_q;
    bridge.sub_bus    = sub_bus_q;
    bridge.io_base    = {io_base_up_q, io_base_q, 12'h000};
    bridge.io_limit   = {io_limit_up_q, io_limit_q, 12'hFFF};
    bridge.mem_base   = {mem_base_q, 20'h00000};
    bridge.mem_limit  = {mem_limit_q, 20'hFFFFF};
    bridge.pref_base  = {pref_base_up_q, pref_base_q, 20'h00000};
    bridge.pref_limit = {pref_limit_up_q, pref_limit_q, 20'hFFFFF};
    bridge.io_en      = io_en_q;
    bridge.mem_en     = mem_en_q;
    bridge.bus_master = bus_master_q;
    bridge.mps        = (mps_q > MPS_512) ? MPS_512 : mps_q;
    bridge.d3hot      = pm_state_q == PM_D3HOT;
  end

  assign sec_bus_reset  = sbr_q;
  assign serr_en        = serr_en_q;
  assign bridge_serr_en = bc_serr_q;

endmodule
