// Top-level testbench of the switch core.
module tb_top;
  import cps_pkg::*;
  import tb_pkg::*;

  // CLOCK
  // A period of 1875 time units, read as picoseconds
  logic clk;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #937 clk = 1'b1;
      #938 clk = 1'b0;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // PINS
  logic                                                rst_n;
  logic [NUM_PORTS-1:0]                                rx_valid;
  logic [NUM_PORTS-1:0]                                rx_ready;
  logic [NUM_PORTS-1:0][ BEAT_W-1:0]                   rx_data;
  logic [NUM_PORTS-1:0]                                rx_sop;
  logic [NUM_PORTS-1:0]                                rx_eop;
  logic [NUM_PORTS-1:0][BEAT_DW-1:0]                   rx_dwen;
  logic [NUM_PORTS-1:0]                                rx_nullify;
  logic [NUM_PORTS-1:0]                                tx_valid;
  logic [NUM_PORTS-1:0]                                tx_ready;
  logic [NUM_PORTS-1:0][ BEAT_W-1:0]                   tx_data;
  logic [NUM_PORTS-1:0]                                tx_sop;
  logic [NUM_PORTS-1:0]                                tx_eop;
  logic [NUM_PORTS-1:0][BEAT_DW-1:0]                   tx_dwen;
  logic [NUM_PORTS-1:0]                                tx_nullify;
  logic [NUM_PORTS-1:0]                                rx_fc_valid;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][    FC_HDR_W-1:0] rx_fc_ph;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][   FC_DATA_W-1:0] rx_fc_pd;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][    FC_HDR_W-1:0] rx_fc_nph;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][   FC_DATA_W-1:0] rx_fc_npd;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][    FC_HDR_W-1:0] rx_fc_cplh;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][   FC_DATA_W-1:0] rx_fc_cpld;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][    FC_HDR_W-1:0] tx_fc_ph;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][   FC_DATA_W-1:0] tx_fc_pd;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][    FC_HDR_W-1:0] tx_fc_nph;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][   FC_DATA_W-1:0] tx_fc_npd;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][    FC_HDR_W-1:0] tx_fc_cplh;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][   FC_DATA_W-1:0] tx_fc_cpld;
  logic [NUM_PORTS-1:0][ NUM_VC-1:0][NUM_FC_TYPES-1:0] tx_fc_inf;
  logic [NUM_PORTS-1:0][        1:0]                   link_state;
  logic [NUM_PORTS-1:0]                                link_rst_req;
  logic [NUM_PORTS-1:0]                                l1_req;
  logic [NUM_PORTS-1:0]                                l1_ack;
  logic                                                psel;
  logic                                                penable;
  logic                                                pwrite;
  logic [         15:0]                                paddr;
  logic [         31:0]                                pwdata;
  logic [          3:0]                                pstrb;
  logic [          2:0]                                pprot;
  logic [         31:0]                                prdata;
  logic                                                pready;
  logic                                                pslverr;
  logic                                                irq;
  logic                                                fault;
  logic [         63:0]                                ptp_time_ns;

  // DESIGN
  cps_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_valid    (rx_valid),
      .rx_ready    (rx_ready),
      .rx_data     (rx_data),
      .rx_sop      (rx_sop),
      .rx_eop      (rx_eop),
      .rx_dwen     (rx_dwen),
      .rx_nullify  (rx_nullify),
      .tx_valid    (tx_valid),
      .tx_ready    (tx_ready),
      .tx_data     (tx_data),
      .tx_sop      (tx_sop),
      .tx_eop      (tx_eop),
      .tx_dwen     (tx_dwen),
      .tx_nullify  (tx_nullify),
      .rx_fc_valid (rx_fc_valid),
      .rx_fc_ph    (rx_fc_ph),
      .rx_fc_pd    (rx_fc_pd),
      .rx_fc_nph   (rx_fc_nph),
      .rx_fc_npd   (rx_fc_npd),
      .rx_fc_cplh  (rx_fc_cplh),
      .rx_fc_cpld  (rx_fc_cpld),
      .tx_fc_ph    (tx_fc_ph),
      .tx_fc_pd    (tx_fc_pd),
      .tx_fc_nph   (tx_fc_nph),
      .tx_fc_npd   (tx_fc_npd),
      .tx_fc_cplh  (tx_fc_cplh),
      .tx_fc_cpld  (tx_fc_cpld),
      .tx_fc_inf   (tx_fc_inf),
      .link_state  (link_state),
      .link_rst_req(link_rst_req),
      .l1_req      (l1_req),
      .l1_ack      (l1_ack),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .fault       (fault),
      .ptp_time_ns (ptp_time_ns)
  );

  // LINK PARTNERS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_link
    tb_link #(
        .PORT(port)
    ) u_link (
        .clk         (clk),
        .rx_valid    (rx_valid[port]),
        .rx_ready    (rx_ready[port]),
        .rx_data     (rx_data[port]),
        .rx_sop      (rx_sop[port]),
        .rx_eop      (rx_eop[port]),
        .rx_dwen     (rx_dwen[port]),
        .rx_nullify  (rx_nullify[port]),
        .tx_valid    (tx_valid[port]),
        .tx_ready    (tx_ready[port]),
        .tx_data     (tx_data[port]),
        .tx_sop      (tx_sop[port]),
        .tx_eop      (tx_eop[port]),
        .tx_dwen     (tx_dwen[port]),
        .tx_nullify  (tx_nullify[port]),
        .rx_fc_valid (rx_fc_valid[port]),
        .rx_fc_ph    (rx_fc_ph[port]),
        .rx_fc_pd    (rx_fc_pd[port]),
        .rx_fc_nph   (rx_fc_nph[port]),
        .rx_fc_npd   (rx_fc_npd[port]),
        .rx_fc_cplh  (rx_fc_cplh[port]),
        .rx_fc_cpld  (rx_fc_cpld[port]),
        .tx_fc_ph    (tx_fc_ph[port]),
        .tx_fc_pd    (tx_fc_pd[port]),
        .tx_fc_nph   (tx_fc_nph[port]),
        .tx_fc_npd   (tx_fc_npd[port]),
        .tx_fc_cplh  (tx_fc_cplh[port]),
        .tx_fc_cpld  (tx_fc_cpld[port]),
        .tx_fc_inf   (tx_fc_inf[port]),
        .link_state  (link_state[port]),
        .link_rst_req(link_rst_req[port]),
        .l1_req      (l1_req[port]),
        .l1_ack      (l1_ack[port])
    );
  end

  // PIN CHECKS
  tb_pin_checker u_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_valid    (rx_valid),
      .rx_ready    (rx_ready),
      .rx_sop      (rx_sop),
      .rx_eop      (rx_eop),
      .rx_dwen     (rx_dwen),
      .rx_nullify  (rx_nullify),
      .tx_valid    (tx_valid),
      .tx_ready    (tx_ready),
      .tx_data     (tx_data),
      .tx_sop      (tx_sop),
      .tx_eop      (tx_eop),
      .tx_dwen     (tx_dwen),
      .tx_nullify  (tx_nullify),
      .rx_fc_valid (rx_fc_valid),
      .rx_fc_ph    (rx_fc_ph),
      .rx_fc_pd    (rx_fc_pd),
      .rx_fc_nph   (rx_fc_nph),
      .rx_fc_npd   (rx_fc_npd),
      .rx_fc_cplh  (rx_fc_cplh),
      .rx_fc_cpld  (rx_fc_cpld),
      .link_state  (link_state),
      .link_rst_req(link_rst_req),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .fault       (fault)
  );

  // TESTS
  tb_tests u_tests (
      .clk         (clk),
      .rst_n       (rst_n),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .ptp_time_ns (ptp_time_ns),
      .rx_fc_valid (rx_fc_valid),
      .rx_fc_ph    (rx_fc_ph),
      .rx_fc_pd    (rx_fc_pd),
      .rx_fc_nph   (rx_fc_nph),
      .rx_fc_npd   (rx_fc_npd),
      .rx_fc_cplh  (rx_fc_cplh),
      .rx_fc_cpld  (rx_fc_cpld),
      .tx_valid    (tx_valid),
      .link_state  (link_state),
      .link_rst_req(link_rst_req),
      .irq         (irq),
      .fault       (fault)
  );

endmodule
