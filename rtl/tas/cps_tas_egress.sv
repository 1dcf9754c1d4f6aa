// Scheduler of one egress port: the time-aware gate in front of the grant arbiter.
module cps_tas_egress
  import cps_pkg::*;
  import cps_tas_pkg::*;
#(
    parameter int EGRESS = 0,
    parameter int GRANT_TO_PINS = 6,  // cycles from the grant decision to the first beat at the pins
    parameter int ACCEPT_TO_BACKLOG = 1  // cycles from an accept until backlog_dw counts the TLP
) (
    input logic clk,
    input logic rst_n,

    // TIME AND REGISTERS
    input  logic          [TIME_W-1:0] now_ns,     // ptp_time_ns through one register
    input  sched_cfg_t                 cfg,
    input  table_cmd_t                 table_cmd,
    output sched_report_t              report,

    // OTHER EGRESSES AND INGRESS STREAMS
    output ahead_t                     ahead,
    input  ingress_slot_t              ingress_slot[ NUM_PORTS],
    input  logic          [BUSY_W-1:0] stream_busy [NUM_EGRESS][NUM_VC],
    input  logic                       stream_late [NUM_EGRESS][NUM_VC],

    // EGRESS LINK
    input logic [BACKLOG_DW_W-1:0] backlog_dw,  // dwords accepted and not yet on the link
    input logic                    link_end,    // a TLP's last beat left at the TX pins

    // POWER MANAGEMENT
    output prot_slot_t prot_slot,

    // VC1 ADMISSION
    cps_admit_if.sched adm,

    // GRANT ARBITER
    cps_cand_if.sched  cand [NUM_EGRESS],
    cps_credit_if.user crd,
    cps_route_if.user  route,
    cps_grant_if.sched gnt
);

  localparam int LAG_STAGES = ACCEPT_TO_BACKLOG > 1 ? ACCEPT_TO_BACKLOG - 1 : 1;

  if (ACCEPT_TO_BACKLOG < 1) begin : g_lag_check
    $error("cps_tas_egress: backlog_dw must count an accepted TLP no sooner than the next cycle");
  end

  // CANDIDATES
  logic [           2:0]                          cand_tc    [NUM_EGRESS][NUM_VC][NUM_CLS];
  logic [   BEATS_W-1:0]                          cand_beats [NUM_EGRESS][NUM_VC][NUM_CLS];
  logic                                           cand_stored[NUM_EGRESS][NUM_VC][NUM_CLS];
  logic [    NEED_W-1:0]                          cand_start [NUM_EGRESS][NUM_VC][NUM_CLS];
  logic                                           gate       [NUM_EGRESS][NUM_VC][NUM_CLS];
  logic [NUM_EGRESS-1:0][NUM_VC-1:0][NUM_CLS-1:0] cand_open;
  logic [NUM_EGRESS-1:0][NUM_VC-1:0][NUM_CLS-1:0][NEED_W-1:0] start_flat;

  for (genvar ingress = 0; ingress < NUM_EGRESS; ingress++) begin : g_cand
    for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
      for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
        assign cand_tc[ingress][vc][cls]     = cand[ingress].desc[EGRESS][vc][cls].tc;
        assign cand_beats[ingress][vc][cls]  = cand[ingress].desc[EGRESS][vc][cls].beats;
        assign cand_stored[ingress][vc][cls] = cand[ingress].stored[EGRESS][vc][cls];
        assign cand_open[ingress][vc][cls]   = gate[ingress][vc][cls];
        assign start_flat[ingress][vc][cls]  = cand_start[ingress][vc][cls];
      end
    end
  end

  // BACKLOG
  // What cps_tx holds: the dwords of accepted TLPs, the framing of every TLP accepted and not yet
  // ended at the pins, and accepted ones that backlog_dw does not count yet at their beats.
  logic                       accepted;
  logic [BACKLOG_BYTES_W-1:0] grant_bytes;
  logic [ PENDING_TLPS_W-1:0] pending_tlps_q;
  logic [BACKLOG_BYTES_W-1:0] lag_sum;
  logic                       lag_empty;
  logic [BACKLOG_BYTES_W+1:0] backlog_sum;

  assign accepted = gnt.gnt_valid && gnt.gnt_acc;
  assign grant_bytes = BACKLOG_BYTES_W'(gnt.gnt_beats) * BACKLOG_BYTES_W'(BEAT_BYTES);

  if (ACCEPT_TO_BACKLOG > 1) begin : g_lag
    logic [BACKLOG_BYTES_W-1:0] lag_bytes_q[LAG_STAGES];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int stage = 0; stage < LAG_STAGES; stage++) begin
          lag_bytes_q[stage] <= '0;
        end
      end else begin
        lag_bytes_q[0] <= accepted ? grant_bytes : '0;
        for (int stage = 1; stage < LAG_STAGES; stage++) begin
          lag_bytes_q[stage] <= lag_bytes_q[stage-1];
        end
      end
    end

    always_comb begin
      lag_sum   = '0;
      lag_empty = 1'b1;
      for (int stage = 0; stage < LAG_STAGES; stage++) begin
        lag_sum += lag_bytes_q[stage];
        lag_empty &= lag_bytes_q[stage] == '0;
      end
    end
  end else begin : g_no_lag
    assign lag_sum   = '0;
    assign lag_empty = 1'b1;
  end

  // The count restarts whenever the egress holds nothing, so a TLP that cps_tx drops without
  // sending cannot hold it up for long.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_tlps_q <= '0;
    end else if (backlog_dw == '0 && lag_empty) begin
      pending_tlps_q <= PENDING_TLPS_W'(accepted);
    end else if (accepted && !link_end && !(&pending_tlps_q)) begin
      pending_tlps_q <= pending_tlps_q + PENDING_TLPS_W'(1);
    end else if (!accepted && link_end && pending_tlps_q != '0) begin
      pending_tlps_q <= pending_tlps_q - PENDING_TLPS_W'(1);
    end
  end

  assign backlog_sum = (BACKLOG_BYTES_W + 2)'({backlog_dw, 2'b00})
      + (BACKLOG_BYTES_W + 2)'(pending_tlps_q) * (BACKLOG_BYTES_W + 2)'(TLP_OVERHEAD_BYTES)
      + (BACKLOG_BYTES_W + 2)'(lag_sum);

  // GRANT IN FLIGHT
  // The guard takes the grant in flight apart from the registered bound below, as its link time
  // and the earliest start on its stream that the arbiter registered with it.
  logic [NEED_W-1:0] flight_bytes;
  logic [NEED_W-1:0] flight_start;
  logic [NEED_W-1:0] winner_start;  // registered with the grant

  assign flight_bytes = gnt.gnt_valid ? NEED_W'(grant_bytes) + NEED_W'(TLP_OVERHEAD_BYTES) : '0;
  assign flight_start = gnt.gnt_valid ? winner_start : '0;

  // LINK-FREE BOUND
  // A TLP ahead may start late, because its stream was busy or its tail was not stored. Each
  // accepted grant therefore adds the bound of its own end, the later of the egress bound and its
  // stream's start plus its link time, to a bound of when the egress link is free. The bound is
  // kept in bytes of link time from the guard time with fraction bits and shrinks by what the
  // link moves in a cycle.
  //
  // The guard reads the registered egress bound, which covers every grant accepted up to the
  // cycle before. cps_tx counts an accept from the next cycle on and never by more than the
  // grant's beats, so the backlog of this cycle plus the grant accepted now bounds the next
  // cycle's backlog without waiting for it.
  localparam int FREE_W = NEED_W + AHEAD_FRAC + 1;

  logic [         FREE_W-1:0] drain_q;  // link bytes a cycle, with fraction bits
  logic [         FREE_W-1:0] free_q;  // accepted TLPs only
  logic [         FREE_W-1:0] free_drained;
  logic [         FREE_W-1:0] grant_end;
  logic [         FREE_W-1:0] grant_end_drained;
  logic [         NEED_W+1:0] free_rounded;  // up to whole bytes
  logic [BACKLOG_BYTES_W+1:0] backlog_next;
  logic [         NEED_W+1:0] ahead_next;
  logic [BACKLOG_BYTES_W-1:0] ahead_q;  // egress bound read by the guard
  logic [         NEED_W-1:0] flight_after;

  // 1.875 ns a cycle is 15/8 of the rate, rounded down so that the bound drains no faster than the
  // link. It is registered, so a rate write applies a cycle later, and the bound does not drain in
  // the first cycle after a reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= FREE_W'((RATE_W + 4)'(cfg.rate) * (RATE_W + 4)'(15) >> 3);
    end
  end

  function automatic logic [FREE_W-1:0] less_drain(input logic [FREE_W-1:0] bound, input logic [FREE_W-1:0] step);
    return (bound > step) ? bound - step : '0;
  endfunction

  assign flight_after = (NEED_W'(ahead_q) > flight_start) ? NEED_W'(ahead_q) : flight_start;
  assign grant_end = FREE_W'({(NEED_W + 1)'(flight_after) + (NEED_W + 1)'(flight_bytes), AHEAD_FRAC'(0)});
  assign free_drained = less_drain(free_q, drain_q);
  assign grant_end_drained = less_drain(grant_end, drain_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q <= '0;
    end else begin
      free_q <= (accepted && grant_end_drained > free_drained) ? grant_end_drained : free_drained;
    end
  end

  // The egress bound takes the undrained end of an accepted grant, which is whole bytes
  assign free_rounded = (NEED_W + 2)'(((FREE_W + 1)'(free_drained) + (FREE_W + 1)'({AHEAD_FRAC{1'b1}})) >> AHEAD_FRAC);
  assign backlog_next = backlog_sum + (accepted ? (BACKLOG_BYTES_W + 2)'(flight_bytes) : '0);

  always_comb begin
    ahead_next = (NEED_W + 2)'(backlog_next);
    if (free_rounded > ahead_next) begin
      ahead_next = free_rounded;
    end
    if (accepted && (NEED_W + 2)'(grant_end[FREE_W-1:AHEAD_FRAC]) > ahead_next) begin
      ahead_next = (NEED_W + 2)'(grant_end[FREE_W-1:AHEAD_FRAC]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= (|ahead_next[NEED_W+1:BACKLOG_BYTES_W]) ? '1 : ahead_next[BACKLOG_BYTES_W-1:0];
    end
  end

  // TIME-AWARE PART
  prot_slot_t              slot       [2];
  logic       [TIME_W-1:0] horizon_ns;

  cps_tas_sched #(
      .EGRESS       (EGRESS),
      .GRANT_TO_PINS(GRANT_TO_PINS)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_ns      (now_ns),
      .enable      (cfg.enable),
      .rate        (cfg.rate),
      .min_lead    (cfg.min_lead),
      .min_slot    (cfg.min_slot),
      .window      (cfg.window),
      .vc1_en      (route.vc1_en[EGRESS]),
      .table_cmd   (table_cmd),
      .table_status(report.status),
      .table_events(report.events),
      .table_rdata (report.rdata),
      .ahead       (ahead),
      .ingress_slot(ingress_slot),
      .egress_ahead(ahead_q),
      .flight_bytes(flight_bytes),
      .flight_start(flight_start),
      .stream_late (stream_late),
      .cand_tc     (cand_tc),
      .cand_beats  (cand_beats),
      .cand_stored (cand_stored),
      .stream_busy (stream_busy),
      .cand_start  (cand_start),
      .gate        (gate),
      .adm         (adm),
      .slot        (slot),
      .horizon_ns  (horizon_ns)
  );

  // LOOK-AHEAD FOR POWER MANAGEMENT
  // One slot stands for both in the look-ahead: it starts with the first, names the ingress ports
  // of both and ends at the horizon, after which any port may be named. With no slot in view the
  // horizon itself is given, naming every port.
  prot_slot_t next_slot;
  prot_slot_t prot_slot_q;

  always_comb begin
    next_slot          = '0;
    next_slot.valid    = cfg.enable && (report.status.active || report.status.pending);
    next_slot.start_ns = slot[0].valid ? slot[0].start_ns : horizon_ns;
    next_slot.end_ns   = horizon_ns;
    if (!slot[0].valid) begin
      next_slot.ingress = '1;
      next_slot.tc      = '1;
    end else begin
      next_slot.ingress = slot[0].ingress | (slot[1].valid ? slot[1].ingress : '0);
      next_slot.tc      = slot[0].tc | (slot[1].valid ? slot[1].tc : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prot_slot_q <= '0;
    end else begin
      prot_slot_q <= next_slot;
    end
  end

  assign prot_slot = prot_slot_q;

  // GRANT ARBITER
  cps_tas #(
      .EGRESS      (EGRESS),
      .WEIGHT_W    (WEIGHT_W),
      .START_W     (NEED_W),
      .CHARGE_DELAY(1)
  ) u_tas (
      .clk       (clk),
      .rst_n     (rst_n),
      .cand      (cand),
      .crd       (crd),
      .route     (route),
      .gnt       (gnt),
      .cand_open (cand_open),
      .weight    (cfg.weight),
      .cand_start(start_flat),
      .gnt_start (winner_start)
  );

endmodule
