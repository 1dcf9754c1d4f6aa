// Egress port: last-hop parity check, EP patch, link credits and the TX stream with its skid buffer.
module cps_tx
  import cps_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,

    // EGRESS STATE
    output logic                    idle,       // no accepted TLP is unfinished here
    output logic [BACKLOG_DW_W-1:0] backlog_dw, // dwords accepted and not yet on the link

    cps_route_if.user   route,
    cps_egress_if.sink  egr,
    cps_credit_if.owner crd,
    cps_hdr_if.src      ur_req,

    // TX STREAM
    output logic               tx_valid,
    input  logic               tx_ready,
    output logic [ BEAT_W-1:0] tx_data,
    output logic               tx_sop,
    output logic               tx_eop,
    output logic [BEAT_DW-1:0] tx_dwen,
    output logic               tx_nullify,

    // PARTNER LIMITS
    input logic [NUM_VC-1:0][    FC_HDR_W-1:0] fc_ph,
    input logic [NUM_VC-1:0][   FC_DATA_W-1:0] fc_pd,
    input logic [NUM_VC-1:0][    FC_HDR_W-1:0] fc_nph,
    input logic [NUM_VC-1:0][   FC_DATA_W-1:0] fc_npd,
    input logic [NUM_VC-1:0][    FC_HDR_W-1:0] fc_cplh,
    input logic [NUM_VC-1:0][   FC_DATA_W-1:0] fc_cpld,
    input logic [NUM_VC-1:0][NUM_FC_TYPES-1:0] fc_inf
);

  localparam int EP_BIT = 14;  // of header dword 0, in lane 0 of the sop beat
  localparam int PENDING_TLPS = 8;  // above the crossbar's egress queue and output register

  // A beat of the TX stream with the parity that stays beside it
  typedef struct packed {
    logic [BEAT_W-1:0]  data;
    logic [BEAT_DW-1:0] par;
    logic [BEAT_DW-1:0] dwen;
    logic               sop;
    logic               eop;
    logic               nullify;
    logic               np;       // sop beat of a non-posted request
  } tx_beat_t;

  // EGRESS INTERFACE
  logic               xfer;
  logic               head_charged;
  logic               head_send;
  logic [BEAT_DW-1:0] lane_err;
  logic [BEAT_DW-1:0] hdr_mask;
  logic               desc_err;
  logic               hdr_err;
  logic               pay0_err;
  logic               late_err;
  logic               ep_patch;
  logic               beat_lost;
  logic               tlp_end;
  logic               tlp_lost;
  logic               ur_end;  // the beat ends a sunk request that is to be completed with UR
  logic               ur_issue;

  // TLP STATE
  logic               tlp_send;  // the TLP at the egress interface is going out on TX
  logic               tlp_lost_q;
  logic               ur_capture;  // a sunk non-posted request waits for its good end
  logic [      127:0] sink_hdr;
  logic [ PORT_W-1:0] sink_port;
  logic               ur_free;

  // REQUESTS ON THEIR WAY OUT, oldest first
  localparam int REQS = 2;  // requests with their sop pushed and their end not yet on the link
  logic     [  REQS-1:0] req_valid;
  logic     [  REQS-1:0] req_ended;  // its last beat has been pushed
  logic     [  REQS-1:0] req_good;  // and it was not nullified
  logic     [     127:0] req_hdr                                                                      [REQS];
  logic     [PORT_W-1:0] req_port                                                                     [REQS];
  logic                  req_open;  // the newest one is still coming from the crossbar
  logic                  req_push;
  logic                  req_close;
  logic                  req_pop;
  logic                  req_ur;
  logic                  req_handover;
  logic     [  REQS-1:0] req_valid_next;

  // TX STAGE
  logic                  push;
  tx_beat_t              push_beat;
  tx_beat_t              out_beat;
  tx_beat_t              skid_beat;
  logic                  out_valid;
  logic                  skid_valid;
  logic                  out_advance;
  logic                  drain;
  logic                  stale;  // the stage or the requests hold work from before the link went down
  logic                  flushing;

  function automatic logic [127:0] header_of(input logic [127:0] data);
    logic [127:0] header;
    for (int dword = 0; dword < 4; dword++) begin
      header[127-32*dword-:32] = data[32*dword+:32];
    end
    return header;
  endfunction

  // LAST-HOP CHECK
  always_comb begin
    for (int lane = 0; lane < BEAT_DW; lane++) begin
      lane_err[lane] = egr.beat.dwen[lane] && (egr.beat.par[lane] != ^egr.beat.data[32*lane+:32]);
      hdr_mask[lane] = (lane < 3) || (lane == 3 && egr.desc.hdr4);
    end
  end

  assign desc_err = egr.desc_par != ^egr.desc;
  assign hdr_err = !egr.abort && egr.beat.sop && (desc_err || |(lane_err & hdr_mask));
  assign pay0_err = !egr.abort && egr.beat.sop && !hdr_err && |(lane_err & ~hdr_mask);
  assign late_err = !egr.abort && !egr.beat.sop && (desc_err || |lane_err);
  assign ep_patch = (egr.desc.ep || pay0_err) && !egr.beat.data[EP_BIT];

  // SEND OR SINK
  // A TLP accepted while the link was down, or from a link that has gone down, is sunk.
  // Only the beat that hands a request over waits for the UR slot. Holding every beat there would
  // let a stream blocked at this egress stall the local source's completions, which free the slot.
  assign head_send = link_up && head_charged;
  assign ur_free = !ur_req.valid || ur_req.ready;
  assign ur_end = egr.beat.eop && !egr.abort && !late_err && !hdr_err
      && (egr.beat.sop ? !head_send && egr.desc.cls == CLS_NP : ur_capture);
  assign egr.ready = (ur_free || !ur_end) && !skid_valid && (!flushing || (!out_valid && req_valid == '0));
  assign xfer = egr.valid && egr.ready;
  assign tlp_end = xfer && egr.beat.eop;

  always_comb begin
    if (egr.beat.sop) begin
      push      = xfer && head_send && !egr.abort && !hdr_err;
      beat_lost = !(head_send && !egr.abort && !hdr_err);
    end else begin
      push      = xfer && tlp_send && link_up;
      beat_lost = !tlp_send || !link_up || egr.abort || late_err;
    end
  end

  assign tlp_lost = (tlp_lost_q && !egr.beat.sop) || beat_lost;

  always_comb begin
    push_beat.data    = egr.beat.data;
    push_beat.par     = egr.beat.par;
    push_beat.dwen    = egr.beat.eop ? egr.beat.dwen : '1;
    push_beat.sop     = egr.beat.sop;
    push_beat.eop     = egr.beat.eop;
    push_beat.nullify = 1'b0;
    push_beat.np      = egr.desc.cls == CLS_NP;
    if (!egr.beat.sop && (egr.abort || late_err)) begin
      // The TLP has started on TX, so it is closed with a nullified end beat that carries no dword
      push_beat.eop     = 1'b1;
      push_beat.dwen    = '0;
      push_beat.nullify = 1'b1;
    end else if (egr.beat.sop) begin
      // A poisoned lane's parity is mended with the EP patch so that the beat stays consistent
      push_beat.par = egr.beat.par ^ (pay0_err ? lane_err & ~hdr_mask : '0);
      if (ep_patch) begin
        push_beat.data[EP_BIT] = 1'b1;
        push_beat.par[0]       = !push_beat.par[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tlp_send   <= 1'b0;
      tlp_lost_q <= 1'b0;
    end else begin
      if (!link_up) begin
        tlp_send <= 1'b0;
      end else if (xfer) begin
        tlp_send <= push && !push_beat.eop;
      end
      if (xfer) begin
        tlp_lost_q <= tlp_lost;
      end
    end
  end

  // UNSUPPORTED REQUESTS OF A DOWN LINK
  // A sunk request, or one that was on its way out when the link went down, is handed to the local
  // source only after it has ended good at the egress interface, because the ingress may still
  // nullify it. While such requests are settled, egr.ready is held, so the two sources never meet.
  // Every header handed over carries the EP patch, so a poisoned request shows as one.
  assign ur_issue = xfer && ur_end;
  assign req_push = push && push_beat.sop && push_beat.np;
  assign req_close = push && !push_beat.sop && push_beat.eop && req_open;
  assign req_handover = flushing && req_open;
  assign req_pop = req_valid[0] && (flushing ? req_ended[0] && (ur_free || !req_good[0])
                                             : tx_valid && tx_ready && out_beat.np && out_beat.eop);
  assign req_ur = flushing && req_pop && req_good[0];

  always_comb begin
    req_valid_next = req_valid;
    if (req_pop) begin
      req_valid_next = req_valid_next >> 1;
    end
    if (req_handover) begin
      req_valid_next[req_valid_next[1]] = 1'b0;
    end
    if (req_push) begin
      req_valid_next[req_valid_next[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= '0;
      req_open  <= 1'b0;
    end else begin
      req_valid <= req_valid_next;
      if (req_push) begin
        req_open <= !push_beat.eop;
      end else if (req_close || req_handover) begin
        req_open <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [REQS-1:0] ended;
    logic [REQS-1:0] good;
    logic [REQS-1:0] valid;
    logic [   127:0] hdr0;
    logic [   127:0] hdr1;
    logic [PORT_W-1:0] port0;
    logic [PORT_W-1:0] port1;
    ended = req_ended;
    good  = req_good;
    valid = req_valid;
    hdr0  = req_hdr[0];
    hdr1  = req_hdr[1];
    port0 = req_port[0];
    port1 = req_port[1];
    if (req_pop) begin
      ended = ended >> 1;
      good  = good >> 1;
      valid = valid >> 1;
      hdr0  = hdr1;
      port0 = port1;
    end
    if (req_close) begin
      ended[valid[1]] = 1'b1;
      good[valid[1]]  = !push_beat.nullify;
    end
    if (req_push) begin
      ended[valid[0]] = push_beat.eop;
      good[valid[0]]  = 1'b1;
      if (valid[0]) begin
        hdr1  = header_of(push_beat.data[127:0]);
        port1 = egr.src;
      end else begin
        hdr0  = header_of(push_beat.data[127:0]);
        port0 = egr.src;
      end
    end
    req_ended <= ended;
    req_good <= good;
    req_hdr[0] <= hdr0;
    req_hdr[1] <= hdr1;
    req_port[0] <= port0;
    req_port[1] <= port1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ur_capture   <= 1'b0;
      ur_req.valid <= 1'b0;
    end else begin
      if (xfer && egr.beat.sop) begin
        ur_capture <= !egr.beat.eop && !head_send && !egr.abort && !hdr_err && egr.desc.cls == CLS_NP;
      end else if (xfer && (egr.abort || late_err || egr.beat.eop)) begin
        ur_capture <= 1'b0;
      end else if (req_handover) begin
        ur_capture <= 1'b1;
      end
      if (ur_issue || req_ur) begin
        ur_req.valid <= 1'b1;
      end else if (ur_req.ready) begin
        ur_req.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_handover) begin
      sink_hdr  <= req_hdr[req_valid[1]];
      sink_port <= req_port[req_valid[1]];
    end else if (xfer && egr.beat.sop && !head_send && egr.desc.cls == CLS_NP) begin
      sink_hdr  <= header_of(push_beat.data[127:0]);
      sink_port <= egr.src;
    end
    if (req_ur) begin
      ur_req.hdr  <= req_hdr[0];
      ur_req.port <= req_port[0];
    end else if (ur_issue) begin
      ur_req.hdr  <= egr.beat.sop ? header_of(push_beat.data[127:0]) : sink_hdr;
      ur_req.port <= egr.beat.sop ? egr.src : sink_port;
    end
  end

  // CREDITS
  logic                    pending_none;
  logic [BACKLOG_DW_W-1:0] pending_dw;

  cps_tx_credit #(
      .PENDING_TLPS(PENDING_TLPS)
  ) u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_up     (link_up),
      .vc1_en      (route.vc1_en[PORT]),
      .acc_valid   (egr.acc_valid),
      .acc_vc      (egr.acc_vc),
      .acc_cls     (egr.acc_cls),
      .acc_dcrd    (egr.acc_dcrd),
      .tlp_end     (tlp_end),
      .tlp_lost    (tlp_lost),
      .head_charged(head_charged),
      .pending_none(pending_none),
      .pending_dw  (pending_dw),
      .fc_ph       (fc_ph),
      .fc_pd       (fc_pd),
      .fc_nph      (fc_nph),
      .fc_npd      (fc_npd),
      .fc_cplh     (fc_cplh),
      .fc_cpld     (fc_cpld),
      .fc_inf      (fc_inf),
      .crd         (crd)
  );

  // TX OUTPUT REGISTER AND SKID BUFFER
  // While the link is down the stage empties itself instead of waiting for tx_ready. It finishes
  // doing so, and settling the requests it held, even if the link is back meanwhile.
  assign flushing = !link_up || stale;
  assign drain = flushing && out_valid;
  assign out_advance = !out_valid || (flushing ? drain : tx_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= 1'b0;
    end else begin
      stale <= flushing && (skid_valid || (out_valid && !drain) || req_valid_next != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (out_advance) begin
      out_valid  <= skid_valid || push;
      skid_valid <= 1'b0;
    end else if (push) begin
      skid_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_advance) begin
      if (skid_valid) begin
        out_beat <= skid_beat;
      end else if (push) begin
        out_beat <= push_beat;
      end
    end else if (push) begin
      skid_beat <= push_beat;
    end
  end

  // EGRESS STATE
  logic [BACKLOG_DW_W-1:0] head_moved;  // dwords of the TLP at the egress interface already taken
  logic [BACKLOG_DW_W-1:0] stage_dw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_moved <= '0;
    end else if (tlp_end) begin
      head_moved <= '0;
    end else if (xfer) begin
      head_moved <= head_moved + BACKLOG_DW_W'(BEAT_DW);
    end
  end

  assign stage_dw = (out_valid ? BACKLOG_DW_W'($countones(
      out_beat.dwen
  )) : '0) + (skid_valid ? BACKLOG_DW_W'($countones(
      skid_beat.dwen
  )) : '0);
  assign backlog_dw = pending_dw - head_moved + stage_dw;
  assign idle = pending_none && !out_valid && !skid_valid;

  assign tx_valid = out_valid && !flushing;
  assign tx_data = out_beat.data;
  assign tx_sop = out_beat.sop;
  assign tx_eop = out_beat.eop;
  assign tx_dwen = out_beat.dwen;
  assign tx_nullify = out_beat.nullify;

endmodule
