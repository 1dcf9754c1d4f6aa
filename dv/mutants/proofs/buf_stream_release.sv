// Read stream of one store VC, mutant copy: a slot's release flag is read only after a pop has written it.
module buf_stream_release
  import cps_pkg::*;
#(
    parameter  int ENTRIES      = HEAD_ENTRIES_VC1,
    parameter  int CELLS        = DATA_CELLS_VC1,
    localparam int ENTRY_W      = $clog2(ENTRIES),
    localparam int CELL_W       = $clog2(CELLS),
    localparam int BEAT_STORE_W = BEAT_W + BEAT_DW
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pop_valid,
    input logic        [       ENTRY_W-1:0] pop_entry,
    input cps_desc_t                        pop_desc,
    input logic                             pop_desc_par,
    input logic                             pop_release,
    input logic                             read_phase,
    input logic        [       BEATS_W-1:0] state_read_written,
    input logic        [       BEATS_W-1:0] state_read_final,
    input logic                             state_read_ended,
    input end_status_e                      state_read_status,
    input logic        [        CELL_W-1:0] state_read_first_cell,
    input logic        [        CELL_W-1:0] link_read_next,
    input logic        [  BEAT_STORE_W-1:0] head_read_beat,
    input logic        [2*BEAT_STORE_W-1:0] cell_read_data,
    input logic                             out_ready
);
  // The mutant only drops the reset of the release flags. If no flag is read
  // before a pop has written it since the last reset, the flags' reset value
  // never reaches an output or another register, and the mutant behaves as
  // the design. Only the fetch and output control is compared here, so the
  // data path drops out of the proof.
  logic        [ENTRY_W-1:0] state_read_entry;
  logic        [ CELL_W-1:0] link_read_cell;
  logic                      head_read_valid;
  logic        [ENTRY_W-1:0] head_read_entry;
  logic                      cell_read_valid;
  logic        [ CELL_W-1:0] cell_read_index;
  logic                      cell_free_valid;
  logic        [ CELL_W-1:0] cell_free_index;
  logic                      tlp_free_valid;
  logic        [ENTRY_W-1:0] tlp_free_entry;
  logic                      out_valid;
  cps_beat_t                 out_beat;
  cps_desc_t                 out_desc;
  logic                      out_desc_par;
  logic                      out_abort;

  cps_buf_stream_mutant #(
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
      .head_read_valid      (head_read_valid),
      .head_read_entry      (head_read_entry),
      .head_read_beat       (head_read_beat),
      .cell_read_valid      (cell_read_valid),
      .cell_read_index      (cell_read_index),
      .cell_read_data       (cell_read_data),
      .cell_free_valid      (cell_free_valid),
      .cell_free_index      (cell_free_index),
      .tlp_free_valid       (tlp_free_valid),
      .tlp_free_entry       (tlp_free_entry),
      .out_valid            (out_valid),
      .out_beat             (out_beat),
      .out_desc             (out_desc),
      .out_desc_par         (out_desc_par),
      .out_abort            (out_abort),
      .out_ready            (out_ready)
  );

  // RESET FIRST
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // FLAGS WRITTEN SINCE THE LAST RESET
  logic [1:0] written;

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (pop_valid) written[u_stream.pop_slot] <= 1'b1;
  end

  // READS OF THE FLAGS
  // The flags feed the sequencer's release and the TLP free, nothing else.
  always_comb begin
    if (started) begin
      if (u_stream.seq_from_slot) assert (written[u_stream.seq_slot]);
      if (u_stream.tlp_done) assert (written[u_stream.out_slot]);
    end
  end

endmodule
