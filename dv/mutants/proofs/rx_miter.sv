// Ingress pipeline of one port against its mutant copy, from a reset onwards, under any inputs.
module rx_miter
  import cps_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            rx_valid,
    input logic            [                   BEAT_W-1:0] rx_data,
    input logic                                            rx_sop,
    input logic                                            rx_eop,
    input logic            [                  BEAT_DW-1:0] rx_dwen,
    input logic                                            rx_nullify,
    input logic            [                NUM_PORTS-1:0] port_up,
    input cps_bridge_cfg_t [                NUM_PORTS-1:0] bridge,
    input logic            [                   NUM_TC-1:0] tc_vc1,
    input logic            [                   NUM_TC-1:0] tc_en,
    input logic            [                NUM_PORTS-1:0] vc1_en,
    input logic            [                NUM_PORTS-1:0] fwd_block,
    input logic            [                NUM_PORTS-1:0] serr_en,
    input logic            [                NUM_PORTS-1:0] bridge_serr_en,
    input logic            [NUM_VC-1:0][NUM_CLS-1:0][ 1:0] ret_hdr,
    input logic            [NUM_VC-1:0][NUM_CLS-1:0][DCRD_W:0] ret_data
);

  // SHARED INPUTS
  cps_route_if route ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bridge
    assign route.bridge[port] = bridge[port];
  end
  assign route.tc_vc1 = tc_vc1;
  assign route.tc_en = tc_en;
  assign route.vc1_en = vc1_en;
  assign route.fwd_block = fwd_block;
  assign route.serr_en = serr_en;
  assign route.bridge_serr_en = bridge_serr_en;

  // BOTH COPIES
  cps_ingress_if gold_ing ();
  cps_ingress_if gate_ing ();
  cps_event_if gold_event ();
  cps_event_if gate_event ();

  assign gold_ing.ret_hdr  = ret_hdr;
  assign gold_ing.ret_data = ret_data;
  assign gate_ing.ret_hdr  = ret_hdr;
  assign gate_ing.ret_data = ret_data;

  logic gold_ready;
  logic gate_ready;
  logic gold_fc_valid;
  logic gate_fc_valid;
  logic [NUM_VC-1:0][ FC_HDR_W-1:0] gold_ph;
  logic [NUM_VC-1:0][FC_DATA_W-1:0] gold_pd;
  logic [NUM_VC-1:0][ FC_HDR_W-1:0] gold_nph;
  logic [NUM_VC-1:0][FC_DATA_W-1:0] gold_npd;
  logic [NUM_VC-1:0][ FC_HDR_W-1:0] gold_cplh;
  logic [NUM_VC-1:0][FC_DATA_W-1:0] gold_cpld;
  logic [NUM_VC-1:0][ FC_HDR_W-1:0] gate_ph;
  logic [NUM_VC-1:0][FC_DATA_W-1:0] gate_pd;
  logic [NUM_VC-1:0][ FC_HDR_W-1:0] gate_nph;
  logic [NUM_VC-1:0][FC_DATA_W-1:0] gate_npd;
  logic [NUM_VC-1:0][ FC_HDR_W-1:0] gate_cplh;
  logic [NUM_VC-1:0][FC_DATA_W-1:0] gate_cpld;

  cps_rx #(
      .PORT(PORT)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (rx_valid),
      .rx_ready  (gold_ready),
      .rx_data   (rx_data),
      .rx_sop    (rx_sop),
      .rx_eop    (rx_eop),
      .rx_dwen   (rx_dwen),
      .rx_nullify(rx_nullify),
      .fc_valid  (gold_fc_valid),
      .fc_ph     (gold_ph),
      .fc_pd     (gold_pd),
      .fc_nph    (gold_nph),
      .fc_npd    (gold_npd),
      .fc_cplh   (gold_cplh),
      .fc_cpld   (gold_cpld),
      .port_up   (port_up),
      .route     (route),
      .ing       (gold_ing),
      .err_event (gold_event)
  );

  cps_rx_mutant #(
      .PORT(PORT)
  ) u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (rx_valid),
      .rx_ready  (gate_ready),
      .rx_data   (rx_data),
      .rx_sop    (rx_sop),
      .rx_eop    (rx_eop),
      .rx_dwen   (rx_dwen),
      .rx_nullify(rx_nullify),
      .fc_valid  (gate_fc_valid),
      .fc_ph     (gate_ph),
      .fc_pd     (gate_pd),
      .fc_nph    (gate_nph),
      .fc_npd    (gate_npd),
      .fc_cplh   (gate_cplh),
      .fc_cpld   (gate_cpld),
      .port_up   (port_up),
      .route     (route),
      .ing       (gate_ing),
      .err_event (gate_event)
  );

  // RESET FIRST
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // EQUAL OUTPUTS
  // Both copies start from unrelated register contents, so a field is compared
  // only where its valid makes it meaningful.
  always_comb begin
    if (started) begin
      assert (gold_ready == gate_ready);
      assert (gold_fc_valid == gate_fc_valid);
      assert ({gold_ph, gold_pd, gold_nph, gold_npd, gold_cplh, gold_cpld}
          == {gate_ph, gate_pd, gate_nph, gate_npd, gate_cplh, gate_cpld});
      assert (gold_ing.wr_valid == gate_ing.wr_valid);
      assert (gold_ing.end_valid == gate_ing.end_valid);
      assert (gold_event.valid == gate_event.valid);
      if (gold_ing.wr_valid) begin
        assert (gold_ing.wr_beat == gate_ing.wr_beat);
        assert (gold_ing.wr_vc == gate_ing.wr_vc);
        if (gold_ing.wr_beat.sop) begin
          assert (gold_ing.wr_desc == gate_ing.wr_desc);
          assert (gold_ing.wr_desc_par == gate_ing.wr_desc_par);
        end
      end
      if (gold_ing.end_valid) begin
        assert (gold_ing.end_vc == gate_ing.end_vc);
        assert (gold_ing.end_status == gate_ing.end_status);
      end
      if (gold_event.valid) begin
        assert (gold_event.kind == gate_event.kind);
        assert (gold_event.hdr == gate_event.hdr);
      end
    end
  end

  // STATE OF BOTH COPIES
  // The copies start from the same register contents, whatever they are. The
  // lemmas below are proved along with the outputs, so that induction does not
  // start from states in which the copies have drifted apart.
  logic same_state;
  logic same_loaded;
  logic gold_loaded_current;
  logic gate_loaded_current;

  assign same_state =
    u_gold.in_valid == u_gate.in_valid &&
    u_gold.in_sop == u_gate.in_sop &&
    u_gold.in_eop == u_gate.in_eop &&
    u_gold.in_nullify == u_gate.in_nullify &&
    u_gold.in_data == u_gate.in_data &&
    u_gold.in_dwen == u_gate.in_dwen &&
    u_gold.open == u_gate.open &&
    u_gold.index == u_gate.index &&
    u_gold.s2_valid == u_gate.s2_valid &&
    u_gold.s2_sop == u_gate.s2_sop &&
    u_gold.s2_eop == u_gate.s2_eop &&
    u_gold.s2_nullify == u_gate.s2_nullify &&
    u_gold.s2_index == u_gate.s2_index &&
    u_gold.s2_data == u_gate.s2_data &&
    u_gold.s2_par == u_gate.s2_par &&
    u_gold.s2_dwen == u_gate.s2_dwen &&
    u_gold.s2_tlp == u_gate.s2_tlp &&
    u_gold.s2_addr == u_gate.s2_addr &&
    u_gold.s2_bus == u_gate.s2_bus &&
    u_gold.s3_valid == u_gate.s3_valid &&
    u_gold.s3_sop == u_gate.s3_sop &&
    u_gold.s3_eop == u_gate.s3_eop &&
    u_gold.s3_nullify == u_gate.s3_nullify &&
    u_gold.s3_keep == u_gate.s3_keep &&
    u_gold.s3_len_err == u_gate.s3_len_err &&
    u_gold.s3_data == u_gate.s3_data &&
    u_gold.s3_par == u_gate.s3_par &&
    u_gold.s3_dwen == u_gate.s3_dwen &&
    u_gold.u_credit.alloc_data == u_gate.u_credit.alloc_data &&
    u_gold.u_credit.alloc_hdr == u_gate.u_credit.alloc_hdr &&
    u_gold.u_credit.drop_data == u_gate.u_credit.drop_data &&
    u_gold.u_credit.drop_hdr == u_gate.u_credit.drop_hdr &&
    u_gold.u_credit.free_data == u_gate.u_credit.free_data &&
    u_gold.u_credit.free_hdr == u_gate.u_credit.free_hdr &&
    u_gold.u_credit.give_data == u_gate.u_credit.give_data &&
    u_gold.u_credit.give_hdr == u_gate.u_credit.give_hdr &&
    u_gold.u_credit.held == u_gate.u_credit.held &&
    u_gold.u_credit.held_cls == u_gate.u_credit.held_cls &&
    u_gold.u_credit.held_need == u_gate.u_credit.held_need &&
    u_gold.u_credit.held_vc == u_gate.u_credit.held_vc &&
    u_gold.u_route.bus_in == u_gate.u_route.bus_in &&
    u_gold.u_route.err_cor_passes == u_gate.u_route.err_cor_passes &&
    u_gold.u_route.err_uncor_passes == u_gate.u_route.err_uncor_passes &&
    u_gold.u_route.bus_sec == u_gate.u_route.bus_sec &&
    u_gold.u_route.io_hit == u_gate.u_route.io_hit &&
    u_gold.u_route.mem_hit == u_gate.u_route.mem_hit &&
    u_gold.u_route.own_master == u_gate.u_route.own_master &&
    u_gold.u_route.pref_hit == u_gate.u_route.pref_hit &&
    u_gold.u_route.up_io_en == u_gate.u_route.up_io_en &&
    u_gold.u_route.up_master == u_gate.u_route.up_master &&
    u_gold.u_route.up_mem_en == u_gate.u_route.up_mem_en &&
    u_gold.u_write.event_held == u_gate.u_write.event_held &&
    u_gold.u_write.forward_held == u_gate.u_write.forward_held &&
    u_gold.u_write.kind_held == u_gate.u_write.kind_held &&
    u_gold.u_write.silent_held == u_gate.u_write.silent_held &&
    u_gold.u_write.header_held == u_gate.u_write.header_held &&
    gold_ing.wr_valid == gate_ing.wr_valid &&
    gold_ing.wr_beat == gate_ing.wr_beat &&
    gold_ing.wr_vc == gate_ing.wr_vc &&
    gold_ing.wr_desc == gate_ing.wr_desc &&
    gold_ing.wr_desc_par == gate_ing.wr_desc_par &&
    gold_ing.end_valid == gate_ing.end_valid &&
    gold_ing.end_vc == gate_ing.end_vc &&
    gold_ing.end_status == gate_ing.end_status &&
    gold_event.valid == gate_event.valid &&
    gold_event.kind == gate_event.kind &&
    gold_event.hdr == gate_event.hdr;

  assign same_loaded =
    u_gold.s3_fields == u_gate.s3_fields &&
    u_gold.s3_dest == u_gate.s3_dest &&
    u_gold.s3_malformed == u_gate.s3_malformed &&
    u_gold.s3_overflow == u_gate.s3_overflow &&
    u_gold.s3_fields_par == u_gate.s3_fields_par;

  // The fields loaded at route stage 1 are those of the TLP in the decode register
  assign gold_loaded_current =
    u_gold.s3_fields == u_gold.s2_tlp.fields &&
    u_gold.s3_dest == u_gold.s2_tlp.dest &&
    u_gold.s3_malformed == u_gold.s2_tlp.malformed &&
    u_gold.s3_overflow == u_gold.s2_tlp.overflow &&
    u_gold.s3_fields_par == u_gold.fields_par;

  assign gate_loaded_current =
    u_gate.s3_fields == u_gate.s2_tlp.fields &&
    u_gate.s3_dest == u_gate.s2_tlp.dest &&
    u_gate.s3_malformed == u_gate.s2_tlp.malformed &&
    u_gate.s3_overflow == u_gate.s2_tlp.overflow &&
    u_gate.s3_fields_par == u_gate.fields_par;

  always_comb begin
    if (!started) assume (same_state && same_loaded);
  end

  // A first beat has passed route stage 1 since the last reset
  logic synced = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) synced <= 1'b0;
    else if (u_gold.s2_valid && u_gold.s2_sop) synced <= 1'b1;
  end

  always_comb begin
    if (started) begin
      assert (same_state);
      if (synced) assert (same_loaded);
      if (synced && !(u_gold.s2_valid && u_gold.s2_sop)) begin
        assert (gold_loaded_current);
        assert (gate_loaded_current);
      end
      if (u_gold.s3_valid) assert (synced);
      if (u_gold.s2_valid) assert (synced || u_gold.s2_sop);
      if (u_gold.open) assert (synced || (u_gold.s2_valid && u_gold.s2_sop));
    end
  end

endmodule
