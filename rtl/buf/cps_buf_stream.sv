// Read stream of one store VC: fetches the beats of accepted TLPs in order and offers them to the crossbar.
module cps_buf_stream
  import cps_pkg::*;
#(
    parameter  int ENTRIES      = HEAD_ENTRIES_VC0,
    parameter  int CELLS        = DATA_CELLS_VC0,
    localparam int ENTRY_W      = $clog2(ENTRIES),
    localparam int CELL_W       = $clog2(CELLS),
    localparam int BEAT_STORE_W = BEAT_W + BEAT_DW
) (
    input logic clk,
    input logic rst_n,

    // ACCEPTED TLP
    input logic                    pop_valid,
    input logic      [ENTRY_W-1:0] pop_entry,
    input cps_desc_t               pop_desc,
    input logic                    pop_desc_par,
    input logic                    pop_release,

    // STORE READ PORTS
    input  logic                             read_phase,
    output logic        [       ENTRY_W-1:0] state_read_entry,
    input  logic        [       BEATS_W-1:0] state_read_written,
    input  logic        [       BEATS_W-1:0] state_read_final,
    input  logic                             state_read_ended,
    input  end_status_e                      state_read_status,
    input  logic        [        CELL_W-1:0] state_read_first_cell,
    output logic        [        CELL_W-1:0] link_read_cell,
    input  logic        [        CELL_W-1:0] link_read_next,
    input  logic                             head_read_hold,         // the head store is read for a UR handover
    output logic                             head_read_valid,
    output logic        [       ENTRY_W-1:0] head_read_entry,
    input  logic        [  BEAT_STORE_W-1:0] head_read_beat,
    output logic                             cell_read_valid,
    output logic        [        CELL_W-1:0] cell_read_index,
    input  logic        [2*BEAT_STORE_W-1:0] cell_read_data,

    // FREES
    output logic               cell_free_valid,
    output logic [ CELL_W-1:0] cell_free_index,
    output logic               tlp_free_valid,
    output logic [ENTRY_W-1:0] tlp_free_entry,

    // STREAM
    output logic      out_valid,
    output cps_beat_t out_beat,
    output cps_desc_t out_desc,
    output logic      out_desc_par,
    output logic      out_abort,
    input  logic      out_ready
);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_W = $clog2(FIFO_DEPTH);
  localparam int LANE_W = $clog2(BEAT_DW);

  typedef struct packed {
    logic [BEAT_DW-1:0] dwen;
    logic               sop;
    logic               eop;
  } beat_tag_t;

  typedef struct packed {
    cps_beat_t beat;
    logic      aborted;
  } out_entry_t;

  // Dword enables of the last beat from the header, payload and digest sizes
  function automatic logic [BEAT_DW-1:0] last_dwen_of(input logic [LANE_W-1:0] len_low, input logic hdr4,
                                                      input logic td);
    logic [LANE_W-1:0] used;
    used = len_low + LANE_W'(td) + (hdr4 ? LANE_W'(4) : LANE_W'(3));
    return used == '0 ? '1 : BEAT_DW'((1 << used) - 1);
  endfunction

  // The descriptor's last beat is fetched only once the end is known. It
  // keeps all dword enables when an abort beat follows it.
  function automatic beat_tag_t tag_of(input logic [BEATS_W-1:0] index, input logic [BEATS_W-1:0] beats,
                                       input logic [BEAT_DW-1:0] last_dwen, input logic good, input logic eop);
    beat_tag_t tag;
    tag.dwen = index == beats - 1'b1 && good ? last_dwen : '1;
    tag.sop  = index == '0;
    tag.eop  = eop;
    return tag;
  endfunction

  // SLOTS
  // Two TLPs at most: the one at the output and the next one.
  logic       [        1:0] slot_valid;
  logic       [        1:0] slot_fetched;  // every beat fetched
  logic       [        1:0] slot_release;
  logic       [        1:0] slot_desc_par;
  logic       [ENTRY_W-1:0] slot_entry                          [         2];
  cps_desc_t                slot_desc                           [         2];
  logic       [BEATS_W-1:0] slot_beats                          [         2];
  logic       [BEAT_DW-1:0] slot_last_dwen                      [         2];
  logic       [BEAT_DW-1:0] pop_last_dwen;
  logic                     out_slot;
  logic                     pop_slot;

  // FETCH SEQUENCER
  logic       [BEATS_W-1:0] fetch_beat;  // next beat to fetch
  logic       [ CELL_W-1:0] fetch_cell;  // cell fetched last

  // FETCH PIPELINE AND OUTPUT FIFO
  logic       [        1:0] tag_count;
  out_entry_t               fifo                                [FIFO_DEPTH];
  logic       [ FIFO_W-1:0] fifo_read;
  logic       [ FIFO_W-1:0] fifo_write;
  logic       [   FIFO_W:0] fifo_count;

  // SEQUENCER TARGET
  // The oldest TLP with beats left to fetch, or the one accepted this cycle,
  // so that beat 0 of a TLP accepted by an idle stream is read at once.
  logic                     older_open;
  logic                     younger_open;
  logic                     seq_from_slot;
  logic                     seq_from_pop;
  logic                     seq_active;
  logic                     seq_slot;
  logic       [ENTRY_W-1:0] seq_entry;
  logic       [BEATS_W-1:0] seq_beats;
  logic                     seq_release;
  logic       [BEAT_DW-1:0] seq_last_dwen;

  assign older_open = slot_valid[out_slot] && !slot_fetched[out_slot];
  assign younger_open = slot_valid[!out_slot] && !slot_fetched[!out_slot];
  assign seq_from_slot = older_open || younger_open;
  assign seq_from_pop = !seq_from_slot && pop_valid;
  assign seq_active = seq_from_slot || seq_from_pop;
  assign pop_slot = slot_valid[out_slot] && !slot_valid[!out_slot] ? !out_slot : out_slot;
  assign seq_slot = seq_from_slot ? (older_open ? out_slot : !out_slot) : pop_slot;
  assign seq_entry = seq_from_slot ? slot_entry[seq_slot] : pop_entry;
  assign seq_release = seq_from_slot ? slot_release[seq_slot] : pop_release;
  assign state_read_entry = seq_entry;
  assign pop_last_dwen = last_dwen_of(pop_desc.len_dw[LANE_W-1:0], pop_desc.hdr4, pop_desc.td);
  assign seq_beats = seq_from_slot ? slot_beats[seq_slot] : pop_desc.beats;
  assign seq_last_dwen = seq_from_slot ? slot_last_dwen[seq_slot] : pop_last_dwen;

  // FETCH DECISION
  // A beat is fetched only once written. The step that holds the last beat
  // of the descriptor waits for the end, which decides between eop and a
  // trailing abort beat and gives the final beat count. Beat 0 and the first
  // cell go in one step when the cycle allows a cell read, so that a TLP
  // accepted just in time follows the one before it with no gap.
  logic [BEATS_W-1:0] written;
  logic [BEATS_W-1:0] final_count;
  logic [ FIFO_W+1:0] space;
  logic               ended;
  logic               ended_good;
  logic [BEATS_W-1:0] cell_beat;  // first beat of the next cell
  logic               cell_two;
  logic [BEATS_W-1:0] cell_last;
  logic               head_step;
  logic               cell_ready;
  logic               cell_step;
  logic               abort_step;
  logic [        1:0] step_count;
  logic [BEATS_W-1:0] step_last;
  logic               step_final;
  logic               step_done;
  logic [ CELL_W-1:0] fetch_addr;

  assign written = state_read_written;
  assign final_count = state_read_final;
  assign ended = state_read_ended;
  assign ended_good = ended && state_read_status == END_GOOD;
  assign space = (FIFO_W + 2)'(FIFO_DEPTH) - (FIFO_W + 2)'(fifo_count) - (FIFO_W + 2)'(tag_count);
  assign cell_beat = fetch_beat == '0 ? BEATS_W'(1) : fetch_beat;
  assign cell_two = written - cell_beat >= BEATS_W'(2);
  assign cell_last = cell_beat + BEATS_W'(cell_two);

  assign head_step = seq_active && fetch_beat == '0 && space != '0 && !head_read_hold
      && (seq_beats != BEATS_W'(1) || ended);
  assign cell_ready = seq_active && read_phase && cell_beat < written
      && (ended || (cell_two && cell_last != seq_beats - 1'b1))
      && space >= (FIFO_W + 2)'(fetch_beat == '0) + (FIFO_W + 2)'(cell_two) + 1'b1;
  assign cell_step = cell_ready && (fetch_beat != '0 || head_step);
  assign abort_step = seq_active && fetch_beat != '0 && ended && fetch_beat == final_count && !ended_good
      && space != '0;

  assign step_count = abort_step ? 2'd1 : 2'(head_step) + (cell_step ? 2'd1 + 2'(cell_two) : 2'd0);
  assign step_last = cell_step ? cell_last : '0;
  assign step_final = ended && step_last == final_count - 1'b1;
  assign step_done = ((head_step || cell_step) && step_final && ended_good) || abort_step;

  assign fetch_addr = fetch_beat <= BEATS_W'(1) ? state_read_first_cell : link_read_next;
  assign link_read_cell = fetch_cell;
  assign head_read_valid = head_step;
  assign head_read_entry = seq_entry;
  assign cell_read_valid = cell_step;
  assign cell_read_index = fetch_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_beat <= '0;
      fetch_cell <= '0;
    end else begin
      if (step_done) begin
        fetch_beat <= '0;
      end else if (cell_step) begin
        fetch_beat <= cell_last + 1'b1;
      end else if (head_step) begin
        fetch_beat <= BEATS_W'(1);
      end
      if (cell_step) begin
        fetch_cell <= fetch_addr;
      end
    end
  end

  // CELL FREES
  // A cell goes back once the next one is fetched, because its link is read
  // on the way. The last cell goes back the cycle after its read, which is
  // never a read cycle.
  logic              advance_free;
  logic              last_free;
  logic [CELL_W-1:0] last_free_index;

  assign advance_free = cell_step && seq_release && fetch_beat > BEATS_W'(1);
  assign cell_free_valid = advance_free || last_free;
  assign cell_free_index = advance_free ? fetch_cell : last_free_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_free <= 1'b0;
      last_free_index <= '0;
    end else begin
      last_free <= cell_step && seq_release && step_final;
      last_free_index <= fetch_addr;
    end
  end

  // FETCH TAGS
  logic      tag_head;  // the first beat comes from the head store
  logic      tag_abort;
  beat_tag_t tag_beat                                              [3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_head  <= 1'b0;
      tag_abort <= 1'b0;
      tag_count <= '0;
      for (int beat = 0; beat < 3; beat++) begin
        tag_beat[beat] <= '0;
      end
    end else begin
      tag_head  <= head_step;
      tag_abort <= abort_step;
      tag_count <= step_count;
      for (int beat = 0; beat < 3; beat++) begin
        tag_beat[beat] <= tag_of(
            fetch_beat + BEATS_W'(beat),
            seq_beats,
            seq_last_dwen,
            ended_good,
            2'(beat) == step_count - 1'b1 && step_final && ended_good
        );
      end
    end
  end

  // INCOMING BEATS
  // The fourth entry is always empty. It only lets the shift by the bypassed beat stay inside
  // the array, because the push count leaves it unused.
  out_entry_t incoming[4];

  always_comb begin
    for (int beat = 0; beat < 3; beat++) begin
      incoming[beat] = '0;
      {incoming[beat].beat.dwen, incoming[beat].beat.sop, incoming[beat].beat.eop} = tag_beat[beat];
    end
    incoming[3] = '0;
    if (tag_head) begin
      {incoming[0].beat.par, incoming[0].beat.data} = head_read_beat;
      {incoming[1].beat.par, incoming[1].beat.data} = cell_read_data[BEAT_STORE_W-1:0];
      {incoming[2].beat.par, incoming[2].beat.data} = cell_read_data[2*BEAT_STORE_W-1:BEAT_STORE_W];
    end else begin
      {incoming[0].beat.par, incoming[0].beat.data} = cell_read_data[BEAT_STORE_W-1:0];
      {incoming[1].beat.par, incoming[1].beat.data} = cell_read_data[2*BEAT_STORE_W-1:BEAT_STORE_W];
    end
    if (tag_abort) begin
      incoming[0] = '0;
      incoming[0].beat.eop = 1'b1;
      incoming[0].aborted = 1'b1;
    end
  end

  // OUTPUT FIFO
  // The FIFO is flow-through, so a beat fetched into an empty FIFO is
  // offered in the cycle its read data arrives.
  out_entry_t       out_entry;
  logic             take;
  logic             bypass;
  logic       [1:0] push_count;

  assign out_entry = fifo_count != '0 ? fifo[fifo_read] : incoming[0];
  assign out_valid = fifo_count != '0 || tag_count != '0;
  assign out_beat = out_entry.beat;
  assign out_abort = out_entry.aborted;
  assign out_desc = slot_desc[out_slot];
  assign out_desc_par = slot_desc_par[out_slot];
  assign take = out_valid && out_ready;
  assign bypass = fifo_count == '0 && take;
  assign push_count = tag_count - 2'(bypass);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_read  <= '0;
      fifo_write <= '0;
      fifo_count <= '0;
    end else begin
      fifo_write <= fifo_write + FIFO_W'(push_count);
      if (take && !bypass) begin
        fifo_read <= fifo_read + 1'b1;
      end
      fifo_count <= fifo_count + (FIFO_W + 1)'(push_count) - (FIFO_W + 1)'(take && !bypass);
    end
  end

  always_ff @(posedge clk) begin
    for (int beat = 0; beat < 3; beat++) begin
      if (2'(beat) < push_count) begin
        fifo[fifo_write+FIFO_W'(beat)] <= incoming[2'(beat)+2'(bypass)];
      end
    end
  end

  // SLOT UPDATE
  logic tlp_done;

  assign tlp_done = take && out_beat.eop;
  assign tlp_free_valid = tlp_done && slot_release[out_slot];
  assign tlp_free_entry = slot_entry[out_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_fetched <= '0;
      slot_release <= '0;
      slot_desc_par <= '0;
      out_slot <= 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        slot_entry[slot] <= '0;
        slot_desc[slot] <= '0;
        slot_beats[slot] <= '0;
        slot_last_dwen[slot] <= '0;
      end
    end else begin
      if (tlp_done) begin
        slot_valid[out_slot] <= 1'b0;
        out_slot <= !out_slot;
      end
      if (seq_from_slot && step_done) begin
        slot_fetched[seq_slot] <= 1'b1;
      end
      if (pop_valid) begin
        slot_valid[pop_slot] <= 1'b1;
        slot_fetched[pop_slot] <= seq_from_pop && step_done;
        slot_release[pop_slot] <= pop_release;
        slot_entry[pop_slot] <= pop_entry;
        slot_desc[pop_slot] <= pop_desc;
        slot_beats[pop_slot] <= pop_desc.beats;
        slot_last_dwen[pop_slot] <= pop_last_dwen;
        slot_desc_par[pop_slot] <= pop_desc_par;
      end
    end
  end

endmodule
