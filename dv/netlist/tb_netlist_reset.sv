// Reset of the synthesized netlist from unknown register and memory contents.
module tb_netlist_reset;
  import cps_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 64;

  // CLOCK
  logic clk;

  initial begin
    clk = 1'b0;
    forever begin
      #937 clk = 1'b1;
      #938 clk = 1'b0;
    end
  end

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

  // IDLE INPUTS
  // Links are up with idle TLP streams and infinite credits; only the reset
  // and the time move.
  initial begin
    rst_n      = 1'b0;
    rx_valid   = '0;
    rx_data    = '0;
    rx_sop     = '0;
    rx_eop     = '0;
    rx_dwen    = '0;
    rx_nullify = '0;
    tx_ready   = '1;
    tx_fc_ph   = '0;
    tx_fc_pd   = '0;
    tx_fc_nph  = '0;
    tx_fc_npd  = '0;
    tx_fc_cplh = '0;
    tx_fc_cpld = '0;
    tx_fc_inf  = '1;
    link_state = {NUM_PORTS{LINK_L0}};
    l1_ack     = '0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) ptp_time_ns <= '0;
    else ptp_time_ns <= ptp_time_ns + 64'd2;
  end

  // CONTROL OUTPUTS
  // Every output but the TLP and APB read data, which are qualified by
  // tx_valid and pready.
  int unknown_cycles;

  function automatic void check_outputs(int cycle);
    string unknown;
    unknown = "";
    if ($isunknown(rx_ready)) unknown = {unknown, " rx_ready"};
    if ($isunknown(tx_valid)) unknown = {unknown, " tx_valid"};
    if ($isunknown(tx_sop)) unknown = {unknown, " tx_sop"};
    if ($isunknown(tx_eop)) unknown = {unknown, " tx_eop"};
    if ($isunknown(tx_dwen)) unknown = {unknown, " tx_dwen"};
    if ($isunknown(tx_nullify)) unknown = {unknown, " tx_nullify"};
    if ($isunknown(rx_fc_valid)) unknown = {unknown, " rx_fc_valid"};
    if ($isunknown(rx_fc_ph)) unknown = {unknown, " rx_fc_ph"};
    if ($isunknown(rx_fc_pd)) unknown = {unknown, " rx_fc_pd"};
    if ($isunknown(rx_fc_nph)) unknown = {unknown, " rx_fc_nph"};
    if ($isunknown(rx_fc_npd)) unknown = {unknown, " rx_fc_npd"};
    if ($isunknown(rx_fc_cplh)) unknown = {unknown, " rx_fc_cplh"};
    if ($isunknown(rx_fc_cpld)) unknown = {unknown, " rx_fc_cpld"};
    if ($isunknown(link_rst_req)) unknown = {unknown, " link_rst_req"};
    if ($isunknown(l1_req)) unknown = {unknown, " l1_req"};
    if ($isunknown(pready)) unknown = {unknown, " pready"};
    if ($isunknown(pslverr)) unknown = {unknown, " pslverr"};
    if ($isunknown(irq)) unknown = {unknown, " irq"};
    if ($isunknown(fault)) unknown = {unknown, " fault"};
    if (unknown != "") begin
      unknown_cycles++;
      $error("cycle %0d after reset: unknown%s", cycle, unknown);
    end
  endfunction

  // SEQUENCE
  initial begin
    unknown_cycles = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    #100 rst_n = 1'b1;

    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs(cycle);
    end

    if (unknown_cycles == 0) $display("RESULT netlist_reset PASS %0d cycles checked", CHECK_CYCLES);
    else
      $display(
          "RESULT netlist_reset FAIL unknown outputs in %0d of %0d cycles",
          unknown_cycles,
          CHECK_CYCLES
      );
    $finish;
  end

endmodule
