// One store VC of an ingress buffer: its store, its queues and its read stream.
module cps_buf_vc
  import cps_pkg::*;
#(
    parameter  int PORT    = 0,
    parameter  int ENTRIES = HEAD_ENTRIES_VC0,
    parameter  int CELLS   = DATA_CELLS_VC0,
    parameter  int SPARES  = SPARE_TLPS_VC0,
    parameter  int LANES   = 1,                 // queues per egress and class
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // EGRESSES WHOSE NON-POSTED REQUESTS ARE FLUSHED
    input logic [NUM_EGRESS-1:0] flush,

    // BROADCAST TARGETS AT THE ENQUEUE, AND DOWNSTREAM PORTS REPORTED UP NOW
    input logic [NUM_EGRESS-1:0] enq_targets,
    input logic [NUM_EGRESS-1:0] up_mask,

    // BEAT WRITE
    input logic        wr_valid,
    input cps_beat_t   wr_beat,
    input cps_desc_t   wr_desc,
    input logic        wr_desc_par,
    input logic        end_valid,
    input end_status_e end_status,

    // CREDIT RETURN
    output logic [NUM_CLS-1:0][     1:0] ret_hdr,
    output logic [NUM_CLS-1:0][DCRD_W:0] ret_data,

    // ENQUEUE AND DEQUEUE REPORTS
    output logic                    enq_valid,
    output logic      [ENTRY_W-1:0] enq_entry,
    output cps_desc_t               enq_desc,
    output logic                    deq_valid,
    output logic      [ENTRY_W-1:0] deq_entry,
    output logic      [ PORT_W-1:0] deq_egress,
    output cls_e                    deq_cls,
    output logic      [   TC_W-1:0] deq_tc,
    output logic                    deq_bcast,
    output logic                    deq_killed,
    output logic                    pop_hold,

    // QUEUE HEADS
    output logic                       head_valid   [NUM_EGRESS][NUM_CLS],
    output logic      [   ENTRY_W-1:0] head_entry   [NUM_EGRESS][NUM_CLS],
    output cps_desc_t                  head_desc    [NUM_EGRESS][NUM_CLS],
    output logic                       head_stored  [NUM_EGRESS][NUM_CLS],
    output logic                       head_killed  [NUM_EGRESS][NUM_CLS],
    output logic                       bcast_valid,
    output logic      [   ENTRY_W-1:0] bcast_entry,
    output cps_desc_t                  bcast_desc,
    output logic      [NUM_EGRESS-1:0] bcast_pending,
    output logic                       bcast_stored,

    // HEADS OF THE LANES BY ENTRY
    output logic      [   ENTRIES-1:0] entry_head,
    output cps_desc_t                  entry_desc   [   ENTRIES],
    output logic      [   ENTRIES-1:0] entry_stored,
    output logic      [   ENTRIES-1:0] entry_killed,
    output logic      [   ENTRIES-1:0] entry_flush,

    // UR SET: MOVES IN, HEADER READS AND RELEASES
    output logic                      move_valid,
    output logic [       ENTRY_W-1:0] move_entry,
    input  logic                      ur_read_valid,
    input  logic [       ENTRY_W-1:0] ur_read_entry,
    output logic [BEAT_W+BEAT_DW-1:0] ur_read_beat,
    input  logic                      release_valid,
    input  logic [       ENTRY_W-1:0] release_entry,
    output logic                      release_ready,

    // ACCEPT
    input logic              acc_valid,
    input logic [PORT_W-1:0] acc_egress,
    input cls_e              acc_cls,
    input logic [  TC_W-1:0] acc_tc,
    input logic              acc_bcast,

    // STREAM
    output logic      strm_valid,
    output cps_beat_t strm_beat,
    output cps_desc_t strm_desc,
    output logic      strm_desc_par,
    output logic      strm_abort,
    input  logic      strm_ready
);
  localparam int CELL_W = $clog2(CELLS);
  localparam int BEAT_STORE_W = BEAT_W + BEAT_DW;

  // Only data and lane parity are stored. Dword enables and eop are
  // rebuilt from the descriptor on the way out.
  logic [BEAT_STORE_W-1:0] wr_data;
  logic                    unused_beat_flags;

  assign wr_data = {wr_beat.par, wr_beat.data};
  assign unused_beat_flags = ^{wr_beat.dwen, wr_beat.eop};

  // STORE TO QUEUES
  logic                             enq_desc_par;
  logic        [       ENTRY_W-1:0] desc_read_entry;
  cps_desc_t                        desc_read;
  logic                             desc_read_par;
  logic                             kill_valid;
  logic        [       ENTRY_W-1:0] kill_entry;
  logic                             kill_ready;
  logic                             voq_kill_valid;
  logic        [       ENTRY_W-1:0] voq_kill_entry;
  logic                             voq_kill_ready;
  logic                             voq_kill_good;

  // QUEUES TO STREAM
  logic                             pop_valid;
  logic        [       ENTRY_W-1:0] pop_entry;
  cps_desc_t                        pop_desc;
  logic                             pop_desc_par;
  logic                             pop_release;

  // STREAM TO STORE
  logic                             read_phase;
  logic        [       ENTRY_W-1:0] state_read_entry;
  logic        [       BEATS_W-1:0] state_read_written;
  logic        [       BEATS_W-1:0] state_read_final;
  logic                             state_read_ended;
  end_status_e                      state_read_status;
  logic        [        CELL_W-1:0] state_read_first_cell;
  logic        [        CELL_W-1:0] link_read_cell;
  logic        [        CELL_W-1:0] link_read_next;
  logic                             head_read_valid;
  logic        [       ENTRY_W-1:0] head_read_entry;
  logic        [  BEAT_STORE_W-1:0] head_read_beat;
  logic                             stream_read_valid;
  logic        [       ENTRY_W-1:0] stream_read_entry;
  logic                             cell_read_valid;
  logic        [        CELL_W-1:0] cell_read_index;
  logic        [2*BEAT_STORE_W-1:0] cell_read_data;
  logic                             cell_free_valid;
  logic        [        CELL_W-1:0] cell_free_index;
  logic                             tlp_free_valid;
  logic        [       ENTRY_W-1:0] tlp_free_entry;
  logic                             cell_free_valid_q;
  logic        [        CELL_W-1:0] cell_free_index_q;

  // UR SET ACCESS
  // A release frees the entry through the killed TLP walker, ahead of a killed head, once the
  // walker is idle. A header read takes the head store's read port, and the stream holds its
  // head read for that cycle.
  logic release_take;

  assign release_take    = release_valid && kill_ready;
  assign kill_valid      = voq_kill_valid || release_take;
  assign kill_entry      = release_valid ? release_entry : voq_kill_entry;
  assign voq_kill_ready  = kill_ready && !release_valid;
  assign release_ready   = kill_ready;
  assign head_read_valid = stream_read_valid || ur_read_valid;
  assign head_read_entry = ur_read_valid ? ur_read_entry : stream_read_entry;
  assign ur_read_beat    = head_read_beat;
  assign move_entry      = voq_kill_entry;

  // CELL FREE REGISTER
  // A cell freed by the stream reaches the free list a cycle later, while
  // the TLP's credits still return in the cycle of its free. The receive
  // unit holds a returned credit for two registers before the pins, so the
  // cell is on the list before the partner can use the credit. The spare of
  // a cut-through TLP comes back a cycle late for the same reason.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_free_valid_q <= 1'b0;
    end else begin
      cell_free_valid_q <= cell_free_valid;
    end
  end

  always_ff @(posedge clk) begin
    cell_free_index_q <= cell_free_index;
  end

  cps_buf_store #(
      .ENTRIES(ENTRIES),
      .CELLS  (CELLS),
      .SPARES (SPARES)
  ) u_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wr_valid             (wr_valid),
      .wr_sop               (wr_beat.sop),
      .wr_data              (wr_data),
      .wr_desc              (wr_desc),
      .wr_desc_par          (wr_desc_par),
      .end_valid            (end_valid),
      .end_status           (end_status),
      .enq_valid            (enq_valid),
      .enq_entry            (enq_entry),
      .enq_desc             (enq_desc),
      .enq_desc_par         (enq_desc_par),
      .entry_stored         (entry_stored),
      .entry_killed         (entry_killed),
      .desc_read_entry      (desc_read_entry),
      .desc_read            (desc_read),
      .desc_read_par        (desc_read_par),
      .kill_valid           (kill_valid),
      .kill_entry           (kill_entry),
      .kill_good            (release_take || voq_kill_good),
      .kill_ready           (kill_ready),
      .read_phase           (read_phase),
      .state_read_entry     (state_read_entry),
      .state_read_written   (state_read_written),
      .state_read_final     (state_read_final),
      .state_read_ended     (state_read_ended),
      .state_read_status    (state_read_status),
      .state_read_first_cell(state_read_first_cell),
      .link_read_cell       (link_read_cell),
      .link_read_next       (link_read_next),
      .head_read_valid      (head_read_valid),
      .head_read_entry      (head_read_entry),
      .head_read_beat       (head_read_beat),
      .cell_read_valid      (cell_read_valid),
      .cell_read_index      (cell_read_index),
      .cell_read_data       (cell_read_data),
      .cell_free_valid      (cell_free_valid_q),
      .cell_free_index      (cell_free_index_q),
      .tlp_free_valid       (tlp_free_valid),
      .tlp_free_entry       (tlp_free_entry),
      .ret_hdr              (ret_hdr),
      .ret_data             (ret_data)
  );

  cps_buf_voq #(
      .PORT   (PORT),
      .ENTRIES(ENTRIES),
      .LANES  (LANES)
  ) u_voq (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .enq_valid      (enq_valid),
      .enq_entry      (enq_entry),
      .enq_desc       (enq_desc),
      .enq_desc_par   (enq_desc_par),
      .enq_targets    (enq_targets),
      .up_mask        (up_mask),
      .entry_stored   (entry_stored),
      .entry_killed   (entry_killed),
      .desc_read_entry(desc_read_entry),
      .desc_read      (desc_read),
      .desc_read_par  (desc_read_par),
      .acc_valid      (acc_valid),
      .acc_egress     (acc_egress),
      .acc_cls        (acc_cls),
      .acc_tc         (acc_tc),
      .acc_bcast      (acc_bcast),
      .kill_valid     (voq_kill_valid),
      .kill_entry     (voq_kill_entry),
      .kill_good      (voq_kill_good),
      .kill_ready     (voq_kill_ready),
      .move_valid     (move_valid),
      .pop_hold       (pop_hold),
      .pop_valid      (pop_valid),
      .pop_entry      (pop_entry),
      .pop_desc       (pop_desc),
      .pop_desc_par   (pop_desc_par),
      .pop_release    (pop_release),
      .head_valid     (head_valid),
      .head_entry     (head_entry),
      .head_desc      (head_desc),
      .head_stored    (head_stored),
      .head_killed    (head_killed),
      .bcast_valid    (bcast_valid),
      .bcast_entry    (bcast_entry),
      .bcast_desc     (bcast_desc),
      .bcast_pending  (bcast_pending),
      .bcast_stored   (bcast_stored),
      .entry_head     (entry_head),
      .entry_desc     (entry_desc),
      .entry_flush    (entry_flush),
      .deq_valid      (deq_valid),
      .deq_entry      (deq_entry),
      .deq_egress     (deq_egress),
      .deq_cls        (deq_cls),
      .deq_tc         (deq_tc),
      .deq_bcast      (deq_bcast),
      .deq_killed     (deq_killed)
  );

  cps_buf_stream #(
      .ENTRIES(ENTRIES),
      .CELLS  (CELLS)
  ) u_stream (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pop_valid            (pop_valid),
      .pop_entry            (pop_entry),
      .pop_desc             (pop_desc),
      .pop_desc_par         (pop_desc_par),
      .pop_release          (pop_release),
      .read_phase           (read_phase),
      .state_read_entry     (state_read_entry),
      .state_read_written   (state_read_written),
      .state_read_final     (state_read_final),
      .state_read_ended     (state_read_ended),
      .state_read_status    (state_read_status),
      .state_read_first_cell(state_read_first_cell),
      .link_read_cell       (link_read_cell),
      .link_read_next       (link_read_next),
      .head_read_hold       (ur_read_valid),
      .head_read_valid      (stream_read_valid),
      .head_read_entry      (stream_read_entry),
      .head_read_beat       (head_read_beat),
      .cell_read_valid      (cell_read_valid),
      .cell_read_index      (cell_read_index),
      .cell_read_data       (cell_read_data),
      .cell_free_valid      (cell_free_valid),
      .cell_free_index      (cell_free_index),
      .tlp_free_valid       (tlp_free_valid),
      .tlp_free_entry       (tlp_free_entry),
      .out_valid            (strm_valid),
      .out_beat             (strm_beat),
      .out_desc             (strm_desc),
      .out_desc_par         (strm_desc_par),
      .out_abort            (strm_abort),
      .out_ready            (strm_ready)
  );

endmodule
