// Time-aware part of one egress scheduler: slot table, look-ahead and guard band.
module cps_tas_sched
  import cps_pkg::*;
  import cps_tas_pkg::*;
#(
    parameter int EGRESS        = 0,
    parameter int GRANT_TO_PINS = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] now_ns,  // ptp_time_ns through one register

    // CONFIGURATION
    input logic                enable,
    input logic [  RATE_W-1:0] rate,
    input logic [        31:0] min_lead,
    input logic [LENGTH_W-1:0] min_slot,
    input logic [   REM_W-1:0] window,
    input logic                vc1_en,

    // REGISTER BLOCK
    input  table_cmd_t           table_cmd,
    output table_status_t        table_status,
    output table_event_t         table_events,
    output logic          [31:0] table_rdata,

    // OTHER EGRESSES
    output ahead_t        ahead,
    input  ingress_slot_t ingress_slot[NUM_PORTS],

    // EGRESS LINK AND CANDIDATES
    input  logic [BACKLOG_BYTES_W-1:0] egress_ahead,
    input  logic [         NEED_W-1:0] flight_bytes,
    input  logic [         NEED_W-1:0] flight_start,
    input  logic                       stream_late [NUM_EGRESS][NUM_VC],
    input  logic [                2:0] cand_tc     [NUM_EGRESS][NUM_VC][NUM_CLS],
    input  logic [        BEATS_W-1:0] cand_beats  [NUM_EGRESS][NUM_VC][NUM_CLS],
    input  logic                       cand_stored [NUM_EGRESS][NUM_VC][NUM_CLS],
    input  logic [         BUSY_W-1:0] stream_busy [NUM_EGRESS][NUM_VC],
    output logic [         NEED_W-1:0] cand_start  [NUM_EGRESS][NUM_VC][NUM_CLS],
    output logic                       gate        [NUM_EGRESS][NUM_VC][NUM_CLS],

    // VC1 ADMISSION FOR THE ORDERING UNITS
    cps_admit_if.sched adm,

    // LOOK-AHEAD FOR POWER MANAGEMENT
    output prot_slot_t              slot      [2],
    output logic       [TIME_W-1:0] horizon_ns
);

  // TABLE
  logic                         active;
  logic                         active_bank;
  logic        [   COUNT_W-1:0] bank_count     [2];
  logic                         pending_ready;
  logic        [    TIME_W-1:0] pending_start;
  logic                         pending_go;
  logic                         pending_stop;
  logic                         swap;
  logic        [   NAMED_W-1:0] named;
  logic        [           1:0] walk_read_en;
  logic        [SLOT_IDX_W-1:0] walk_read_index[2];
  slot_entry_t                  bank_data      [2];

  cps_tas_table u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_ns         (now_ns),
      .min_lead       (min_lead),
      .min_slot       (min_slot),
      .cmd            (table_cmd),
      .status         (table_status),
      .events         (table_events),
      .read_data      (table_rdata),
      .walk_read_en   (walk_read_en),
      .walk_read_index(walk_read_index),
      .bank_data      (bank_data),
      .active         (active),
      .active_bank    (active_bank),
      .bank_count     (bank_count),
      .pending_ready  (pending_ready),
      .pending_start  (pending_start),
      .pending_go     (pending_go),
      .pending_stop   (pending_stop),
      .swap           (swap),
      .named          (named)
  );

  // LOOK-AHEAD
  cps_tas_lookahead #(
      .RETIRE_LEAD_NS(guard_delay_ns(GRANT_TO_PINS) - 2)
  ) u_lookahead (
      .clk            (clk),
      .rst_n          (rst_n),
      .now_ns         (now_ns),
      .active         (active),
      .active_bank    (active_bank),
      .bank_count     (bank_count),
      .pending        (table_status.pending),
      .pending_ready  (pending_ready),
      .pending_start  (pending_start),
      .pending_go     (pending_go),
      .pending_stop   (pending_stop),
      .swap           (swap),
      .walk_read_en   (walk_read_en),
      .walk_read_index(walk_read_index),
      .bank_data      (bank_data),
      .slot           (slot),
      .horizon_ns     (horizon_ns)
  );

  // GUARD BAND
  logic                 slot_now;
  logic [NUM_PORTS-1:0] slot_now_ingress;
  logic [ BITMAP_W-1:0] slot_now_tc;

  cps_tas_guard #(
      .EGRESS       (EGRESS),
      .GRANT_TO_PINS(GRANT_TO_PINS)
  ) u_guard (
      .clk         (clk),
      .rst_n       (rst_n),
      .now_ns      (now_ns),
      .enable      (enable),
      .rate        (rate),
      .window      (window),
      .vc1_en      (vc1_en),
      .slot        (slot),
      .horizon_ns  (horizon_ns),
      .named       (named),
      .ahead       (ahead),
      .ingress_slot(ingress_slot),
      .egress_ahead(egress_ahead),
      .flight_bytes(flight_bytes),
      .flight_start(flight_start),
      .stream_late (stream_late),
      .cand_tc     (cand_tc),
      .cand_beats  (cand_beats),
      .cand_stored (cand_stored),
      .stream_busy (stream_busy),
      .cand_start      (cand_start),
      .gate            (gate),
      .slot_now        (slot_now),
      .slot_now_ingress(slot_now_ingress),
      .slot_now_tc     (slot_now_tc)
  );

  // VC1 ADMISSION
  // The TCs of each ingress that the gate's slot rule lets start, taken a cycle ahead of the gates
  // so that the ordering units' registered offers line up with them. What the guard band then holds
  // is reported per candidate.
  for (genvar ingress = 0; ingress < NUM_PORTS; ingress++) begin : g_admit
    for (genvar tc = 0; tc < NUM_TC; tc++) begin : g_tc
      logic in_slot;
      logic named_pair;
      assign in_slot = vc1_en && slot_now_ingress[ingress] && slot_now_tc[tc];
      assign named_pair = vc1_en && named[ingress*NUM_TC+tc];
      assign adm.admit[ingress][tc] = !enable || (slot_now ? in_slot : !named_pair);
    end
    for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
      assign adm.refuse[ingress][cls] = !gate[ingress][1][cls];
    end
  end

endmodule
