// Read stream of one store VC against its mutant copy, from a reset onwards, under any inputs.
module buf_stream_miter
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

  // OUTPUTS OF BOTH COPIES
  typedef struct packed {
    logic [ENTRY_W-1:0] state_read_entry;
    logic [CELL_W-1:0]  link_read_cell;
    logic               head_read_valid;
    logic [ENTRY_W-1:0] head_read_entry;
    logic               cell_read_valid;
    logic [CELL_W-1:0]  cell_read_index;
    logic               cell_free_valid;
    logic [CELL_W-1:0]  cell_free_index;
    logic               tlp_free_valid;
    logic [ENTRY_W-1:0] tlp_free_entry;
    logic               out_valid;
    cps_beat_t          out_beat;
    cps_desc_t          out_desc;
    logic               out_desc_par;
    logic               out_abort;
  } side_t;

  side_t gold;
  side_t gate;

  cps_buf_stream #(
      .ENTRIES(ENTRIES),
      .CELLS  (CELLS)
  ) u_gold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pop_valid            (pop_valid),
      .pop_entry            (pop_entry),
      .pop_desc             (pop_desc),
      .pop_desc_par         (pop_desc_par),
      .pop_release          (pop_release),
      .read_phase           (read_phase),
      .state_read_entry     (gold.state_read_entry),
      .state_read_written   (state_read_written),
      .state_read_final     (state_read_final),
      .state_read_ended     (state_read_ended),
      .state_read_status    (state_read_status),
      .state_read_first_cell(state_read_first_cell),
      .link_read_cell       (gold.link_read_cell),
      .link_read_next       (link_read_next),
      .head_read_hold       (1'b0),
      .head_read_valid      (gold.head_read_valid),
      .head_read_entry      (gold.head_read_entry),
      .head_read_beat       (head_read_beat),
      .cell_read_valid      (gold.cell_read_valid),
      .cell_read_index      (gold.cell_read_index),
      .cell_read_data       (cell_read_data),
      .cell_free_valid      (gold.cell_free_valid),
      .cell_free_index      (gold.cell_free_index),
      .tlp_free_valid       (gold.tlp_free_valid),
      .tlp_free_entry       (gold.tlp_free_entry),
      .out_valid            (gold.out_valid),
      .out_beat             (gold.out_beat),
      .out_desc             (gold.out_desc),
      .out_desc_par         (gold.out_desc_par),
      .out_abort            (gold.out_abort),
      .out_ready            (out_ready)
  );

  cps_buf_stream_mutant #(
      .ENTRIES(ENTRIES),
      .CELLS  (CELLS)
  ) u_gate (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pop_valid            (pop_valid),
      .pop_entry            (pop_entry),
      .pop_desc             (pop_desc),
      .pop_desc_par         (pop_desc_par),
      .pop_release          (pop_release),
      .read_phase           (read_phase),
      .state_read_entry     (gate.state_read_entry),
      .state_read_written   (state_read_written),
      .state_read_final     (state_read_final),
      .state_read_ended     (state_read_ended),
      .state_read_status    (state_read_status),
      .state_read_first_cell(state_read_first_cell),
      .link_read_cell       (gate.link_read_cell),
      .link_read_next       (link_read_next),
      .head_read_hold       (1'b0),
      .head_read_valid      (gate.head_read_valid),
      .head_read_entry      (gate.head_read_entry),
      .head_read_beat       (head_read_beat),
      .cell_read_valid      (gate.cell_read_valid),
      .cell_read_index      (gate.cell_read_index),
      .cell_read_data       (cell_read_data),
      .cell_free_valid      (gate.cell_free_valid),
      .cell_free_index      (gate.cell_free_index),
      .tlp_free_valid       (gate.tlp_free_valid),
      .tlp_free_entry       (gate.tlp_free_entry),
      .out_valid            (gate.out_valid),
      .out_beat             (gate.out_beat),
      .out_desc             (gate.out_desc),
      .out_desc_par         (gate.out_desc_par),
      .out_abort            (gate.out_abort),
      .out_ready            (out_ready)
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
      assert (gold.out_valid == gate.out_valid);
      assert (gold.tlp_free_valid == gate.tlp_free_valid);
      assert (gold.cell_free_valid == gate.cell_free_valid);
      assert (gold.head_read_valid == gate.head_read_valid);
      assert (gold.cell_read_valid == gate.cell_read_valid);
      assert (gold.state_read_entry == gate.state_read_entry);
      assert (gold.link_read_cell == gate.link_read_cell);
      if (gold.out_valid) begin
        assert (gold.out_beat == gate.out_beat);
        assert (gold.out_desc == gate.out_desc);
        assert (gold.out_desc_par == gate.out_desc_par);
        assert (gold.out_abort == gate.out_abort);
      end
      if (gold.tlp_free_valid) assert (gold.tlp_free_entry == gate.tlp_free_entry);
      if (gold.cell_free_valid) assert (gold.cell_free_index == gate.cell_free_index);
      if (gold.head_read_valid) assert (gold.head_read_entry == gate.head_read_entry);
      if (gold.cell_read_valid) assert (gold.cell_read_index == gate.cell_read_index);
    end
  end

endmodule
