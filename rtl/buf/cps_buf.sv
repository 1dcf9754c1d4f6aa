// Ingress buffer of one port: a store, queues and a read stream for each store VC.
module cps_buf
  import cps_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                [ NUM_PORTS-1:0] port_up,
           cps_ingress_if.store                  ing,
           cps_voq_if.store                      voq,
           cps_accept_if.src                     acc,
           cps_stream_if.src                     strm   [NUM_VC],
           cps_hdr_if.src                        ur,               // flushed requests to the local sink
    output logic                [NUM_EGRESS-1:0] queued            // some TLP here is still to be sent to the egress
);

  logic [NUM_VC-1:0][NUM_EGRESS-1:0] vc_queued;

  // Copies of a broadcast go to the downstream ports, never back to this one
  function automatic logic [NUM_EGRESS-1:0] downstream();
    logic [NUM_EGRESS-1:0] ports;
    ports = '0;
    for (int egress = 1; egress < NUM_PORTS; egress++) begin
      if (egress != PORT) begin
        ports[egress] = 1'b1;
      end
    end
    return ports;
  endfunction

  localparam logic [NUM_EGRESS-1:0] DOWNSTREAM = downstream();

  // FLUSHED EGRESSES
  // Non-posted requests to a port that is not reported up leave their queues for the UR set.
  logic [NUM_EGRESS-1:0] flush_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= '0;
    end else begin
      flush_q <= {1'b0, ~port_up};  // the local port is never flushed
    end
  end

  // BROADCAST TARGETS
  // The route stage of a sop beat is the cycle before its write here, so flush_q holds the reports
  // that the route stage saw. A broadcast goes to the downstream ports up then and still up now.
  // A multi-beat broadcast keeps its set from the sop until it is linked at its eop, and loses a
  // port as soon as that port is not reported up.
  logic [NUM_EGRESS-1:0] up_mask;
  logic [NUM_EGRESS-1:0] enq_targets;
  logic [NUM_EGRESS-1:0] receipt_targets;

  assign up_mask = DOWNSTREAM & {1'b0, port_up};

  if (PORT == 0) begin : g_targets
    logic                  sop_in;
    logic [NUM_EGRESS-1:0] route_targets;
    logic [NUM_EGRESS-1:0] receipt_targets_q;

    assign sop_in = ing.wr_valid && ing.wr_beat.sop;
    assign route_targets = up_mask & ~flush_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        receipt_targets_q <= '0;
      end else if (sop_in) begin
        receipt_targets_q <= ing.wr_desc.bcast ? route_targets : '0;
      end else begin
        receipt_targets_q <= receipt_targets_q & up_mask;
      end
    end

    assign enq_targets     = sop_in ? route_targets : receipt_targets_q & up_mask;
    assign receipt_targets = receipt_targets_q;
  end else begin : g_no_targets
    assign enq_targets     = DOWNSTREAM;
    assign receipt_targets = DOWNSTREAM;
  end

  // UR SET
  logic [    NUM_VC-1:0]                     move_valid;
  logic [    NUM_VC-1:0][    HEAD_IDX_W-1:0] move_entry;
  logic [    NUM_VC-1:0]                     ur_read_valid;
  logic [HEAD_IDX_W-1:0]                     ur_read_entry;
  logic [    NUM_VC-1:0][BEAT_W+BEAT_DW-1:0] ur_read_beat;
  logic [    NUM_VC-1:0]                     release_valid;
  logic [HEAD_IDX_W-1:0]                     release_entry;
  logic [    NUM_VC-1:0]                     release_ready;

  cps_buf_ur #(
      .PORT(PORT)
  ) u_ur (
      .clk          (clk),
      .rst_n        (rst_n),
      .move_valid   (move_valid),
      .move_entry   (move_entry),
      .read_valid   (ur_read_valid),
      .read_entry   (ur_read_entry),
      .read_beat    (ur_read_beat),
      .release_valid(release_valid),
      .release_entry(release_entry),
      .release_ready(release_ready),
      .ur           (ur)
  );

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    localparam int ENTRIES = vc == 0 ? HEAD_ENTRIES_VC0 : HEAD_ENTRIES_VC1;
    localparam int CELLS = vc == 0 ? DATA_CELLS_VC0 : DATA_CELLS_VC1;
    localparam int SPARES = vc == 0 ? SPARE_TLPS_VC0 : SPARE_TLPS_VC1;
    localparam int LANES = vc == 0 ? 1 : NUM_TC;
    localparam int ENTRY_W = $clog2(ENTRIES);

    // INGRESS FOR THIS VC
    logic wr_valid;
    logic end_valid;

    assign wr_valid  = ing.wr_valid && ing.wr_vc == 1'(vc);
    assign end_valid = ing.end_valid && ing.end_vc == 1'(vc);

    // VC OUTPUTS
    logic      [   ENTRY_W-1:0] enq_index;
    logic      [   ENTRY_W-1:0] deq_index;
    logic      [   ENTRY_W-1:0] head_entry    [NUM_EGRESS] [NUM_CLS];
    logic      [   ENTRY_W-1:0] bcast_entry;
    logic                       head_valid    [NUM_EGRESS] [NUM_CLS];
    cps_desc_t                  head_desc     [NUM_EGRESS] [NUM_CLS];
    logic                       head_stored   [NUM_EGRESS] [NUM_CLS];
    logic                       head_killed   [NUM_EGRESS] [NUM_CLS];
    logic      [NUM_EGRESS-1:0] bcast_pending;
    logic      [   ENTRIES-1:0] entry_head;
    cps_desc_t                  entry_desc    [   ENTRIES];
    logic      [   ENTRIES-1:0] entry_stored;
    logic      [   ENTRIES-1:0] entry_killed;
    logic      [   ENTRIES-1:0] entry_flush;
    logic      [   ENTRY_W-1:0] vc_move_entry;

    cps_buf_vc #(
        .PORT   (PORT),
        .ENTRIES(ENTRIES),
        .CELLS  (CELLS),
        .SPARES (SPARES),
        .LANES  (LANES)
    ) u_vc (
        .clk          (clk),
        .rst_n        (rst_n),
        .flush        (flush_q),
        .enq_targets  (enq_targets),
        .up_mask      (up_mask),
        .wr_valid     (wr_valid),
        .wr_beat      (ing.wr_beat),
        .wr_desc      (ing.wr_desc),
        .wr_desc_par  (ing.wr_desc_par),
        .end_valid    (end_valid),
        .end_status   (ing.end_status),
        .ret_hdr      (ing.ret_hdr[vc]),
        .ret_data     (ing.ret_data[vc]),
        .enq_valid    (voq.enq_valid[vc]),
        .enq_entry    (enq_index),
        .enq_desc     (voq.enq_desc[vc]),
        .deq_valid    (voq.deq_valid[vc]),
        .deq_entry    (deq_index),
        .deq_egress   (voq.deq_egress[vc]),
        .deq_cls      (voq.deq_cls[vc]),
        .deq_tc       (voq.deq_tc[vc]),
        .deq_bcast    (voq.deq_bcast[vc]),
        .deq_killed   (voq.deq_killed[vc]),
        .pop_hold     (voq.pop_hold[vc]),
        .head_valid   (head_valid),
        .head_entry   (head_entry),
        .head_desc    (head_desc),
        .head_stored  (head_stored),
        .head_killed  (head_killed),
        .bcast_valid  (voq.bcast_valid[vc]),
        .bcast_entry  (bcast_entry),
        .bcast_desc   (voq.bcast_desc[vc]),
        .bcast_pending(bcast_pending),
        .bcast_stored (voq.bcast_stored[vc]),
        .entry_head   (entry_head),
        .entry_desc   (entry_desc),
        .entry_stored (entry_stored),
        .entry_killed (entry_killed),
        .entry_flush  (entry_flush),
        .move_valid   (move_valid[vc]),
        .move_entry   (vc_move_entry),
        .ur_read_valid(ur_read_valid[vc]),
        .ur_read_entry(ENTRY_W'(ur_read_entry)),
        .ur_read_beat (ur_read_beat[vc]),
        .release_valid(release_valid[vc]),
        .release_entry(ENTRY_W'(release_entry)),
        .release_ready(release_ready[vc]),
        .acc_valid    (acc.acc_valid[vc]),
        .acc_egress   (acc.acc_egress[vc]),
        .acc_cls      (acc.acc_cls[vc]),
        .acc_tc       (acc.acc_tc[vc]),
        .acc_bcast    (acc.acc_bcast[vc]),
        .strm_valid   (strm[vc].valid),
        .strm_beat    (strm[vc].beat),
        .strm_desc    (strm[vc].desc),
        .strm_desc_par(strm[vc].desc_par),
        .strm_abort   (strm[vc].abort),
        .strm_ready   (strm[vc].ready)
    );

    // QUEUES HOLDING A TLP PER EGRESS
    logic [NUM_EGRESS-1:0] queued_here;

    always_comb begin
      for (int egress = 0; egress < NUM_EGRESS; egress++) begin
        queued_here[egress] = bcast_pending[egress];
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          queued_here[egress] = queued_here[egress] || head_valid[egress][cls];
        end
      end
    end

    assign vc_queued[vc] = queued_here;
    assign move_entry[vc] = HEAD_IDX_W'(vc_move_entry);

    // QUEUE STATE FOR THE ORDERING UNIT
    assign voq.enq_entry[vc] = HEAD_IDX_W'(enq_index);
    assign voq.deq_entry[vc] = HEAD_IDX_W'(deq_index);
    assign voq.bcast_entry[vc] = HEAD_IDX_W'(bcast_entry);
    assign voq.bcast_pending[vc] = bcast_pending;

    for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_egress
      for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
        assign voq.head_valid[egress][vc][cls] = head_valid[egress][cls];
      end
    end

    // VC0 heads by queue, VC1 heads by entry
    if (vc == 0) begin : g_heads
      for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_egress
        for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
          assign voq.head_entry[egress][cls]  = HEAD_IDX_W'(head_entry[egress][cls]);
          assign voq.head_desc[egress][cls]   = head_desc[egress][cls];
          assign voq.head_stored[egress][cls] = head_stored[egress][cls];
          assign voq.head_killed[egress][cls] = head_killed[egress][cls];
        end
      end

      // Lanes by entry exist on VC1 only
      logic unused_entries;
      always_comb begin
        unused_entries = ^{entry_head, entry_stored, entry_killed, entry_flush};
        for (int entry = 0; entry < ENTRIES; entry++) begin
          unused_entries ^= ^entry_desc[entry];
        end
      end
    end else begin : g_entries
      assign voq.tc_head   = entry_head;
      assign voq.tc_stored = entry_stored;
      assign voq.tc_killed = entry_killed | entry_flush;
      for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
        assign voq.tc_desc[entry] = entry_desc[entry];
      end

      // Heads by queue exist on VC0 only
      logic unused_heads;
      always_comb begin
        unused_heads = 1'b0;
        for (int egress = 0; egress < NUM_EGRESS; egress++) begin
          for (int cls = 0; cls < NUM_CLS; cls++) begin
            unused_heads ^= ^{head_entry[egress][cls], head_desc[egress][cls], head_stored[egress][cls],
                              head_killed[egress][cls]};
          end
        end
      end
    end
  end

  // TLP BEING RECEIVED
  // A store-and-forward TLP is linked only at its eop, so the egress it was routed to, or the
  // target set of a broadcast, is reported from its sop on.
  logic                  receiving_q;
  logic                  receiving_bcast_q;
  logic [    PORT_W-1:0] receiving_egress_q;
  logic [NUM_EGRESS-1:0] receiving_to;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      receiving_q <= 1'b0;
    end else if (ing.wr_valid && ing.wr_beat.sop) begin
      receiving_q <= !ing.end_valid;
    end else if (ing.end_valid) begin
      receiving_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ing.wr_valid && ing.wr_beat.sop) begin
      receiving_bcast_q  <= ing.wr_desc.bcast;
      receiving_egress_q <= ing.wr_desc.egress;
    end
  end

  always_comb begin
    for (int egress = 0; egress < NUM_EGRESS; egress++) begin
      receiving_to[egress] = receiving_q && (receiving_bcast_q ? receipt_targets[egress]
                                                                  : receiving_egress_q == PORT_W'(egress));
    end
  end

  always_comb begin
    queued = receiving_to;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      queued = queued | vc_queued[vc];
    end
  end

endmodule
