// Write side of one store VC: head and data stores, free lists, per-TLP state and credit return.
module cps_buf_store
  import cps_pkg::*;
#(
    parameter  int ENTRIES      = HEAD_ENTRIES_VC0,
    parameter  int CELLS        = DATA_CELLS_VC0,
    parameter  int SPARES       = SPARE_TLPS_VC0,
    localparam int ENTRY_W      = $clog2(ENTRIES),
    localparam int CELL_W       = $clog2(CELLS),
    localparam int BEAT_STORE_W = BEAT_W + BEAT_DW
) (
    input logic clk,
    input logic rst_n,

    // BEAT WRITE
    input logic                           wr_valid,
    input logic                           wr_sop,
    input logic        [BEAT_STORE_W-1:0] wr_data,      // lane parity above the data
    input cps_desc_t                      wr_desc,
    input logic                           wr_desc_par,
    input logic                           end_valid,
    input end_status_e                    end_status,

    // ENQUEUE
    output logic                    enq_valid,
    output logic      [ENTRY_W-1:0] enq_entry,
    output cps_desc_t               enq_desc,
    output logic                    enq_desc_par,

    // ENTRY STATE
    output logic      [ENTRIES-1:0] entry_stored,     // end arrived good
    output logic      [ENTRIES-1:0] entry_killed,     // linked at sop, then ended nullified or in error
    input  logic      [ENTRY_W-1:0] desc_read_entry,
    output cps_desc_t               desc_read,
    output logic                    desc_read_par,

    // SELF POP OF A KILLED TLP OR A BROADCAST WITH NO TARGET, OR RELEASE OF A FLUSHED REQUEST
    input  logic               kill_valid,
    input  logic [ENTRY_W-1:0] kill_entry,
    input  logic               kill_good,   // a good TLP popped unsent, whose credits go back
    output logic               kill_ready,

    // READ SIDE
    output logic                             read_phase,             // the data store reads this cycle
    input  logic        [       ENTRY_W-1:0] state_read_entry,
    output logic        [       BEATS_W-1:0] state_read_written,
    output logic        [       BEATS_W-1:0] state_read_final,
    output logic                             state_read_ended,
    output end_status_e                      state_read_status,
    output logic        [        CELL_W-1:0] state_read_first_cell,
    input  logic        [        CELL_W-1:0] link_read_cell,
    output logic        [        CELL_W-1:0] link_read_next,
    input  logic                             head_read_valid,
    input  logic        [       ENTRY_W-1:0] head_read_entry,
    output logic        [  BEAT_STORE_W-1:0] head_read_beat,
    input  logic                             cell_read_valid,
    input  logic        [        CELL_W-1:0] cell_read_index,
    output logic        [2*BEAT_STORE_W-1:0] cell_read_data,

    // FREES FROM THE STREAM
    input logic               cell_free_valid,
    input logic [ CELL_W-1:0] cell_free_index,
    input logic               tlp_free_valid,
    input logic [ENTRY_W-1:0] tlp_free_entry,

    // CREDIT RETURN
    output logic [NUM_CLS-1:0][     1:0] ret_hdr,
    output logic [NUM_CLS-1:0][DCRD_W:0] ret_data
);
  localparam int SPARE_W = $clog2(SPARES + 1);
  localparam logic [BEATS_W-1:0] FIRST_CELL_BEAT = BEATS_W'(1);

  // PER-ENTRY STATE
  cps_desc_t entry_desc[ENTRIES];
  logic entry_desc_par[ENTRIES];
  logic [CELL_W-1:0] entry_first_cell[ENTRIES];
  logic [BEATS_W-1:0] entry_written[ENTRIES];  // beats in the head or data store
  logic [BEATS_W-1:0] entry_final[ENTRIES];  // beats of the TLP, known at its end
  end_status_e entry_status[ENTRIES];
  logic [ENTRIES-1:0] entry_ended;
  logic [ENTRIES-1:0] entry_cut;  // linked at sop
  logic [ENTRIES-1:0] entry_spare;  // holds a spare
  logic [CELL_W-1:0] cell_link[CELLS];

  // WRITER STATE
  logic open_valid;
  logic [ENTRY_W-1:0] open_entry;
  logic open_linked;
  cps_desc_t open_desc;
  logic open_desc_par;
  logic [BEATS_W-1:0] open_beat;  // index of the next beat
  logic [CELL_W-1:0] open_cell;  // cell of the beat pair being filled

  // WRITE HOLDING
  logic [BEAT_STORE_W-1:0] hold_beat;  // first beat of a cell
  logic [BEAT_STORE_W-1:0] second_beat;  // second beat of a cell that waits for a write cycle
  logic pend_valid;
  logic pend_pair;
  logic [CELL_W-1:0] pend_cell;
  logic [ENTRY_W-1:0] pend_entry;

  // FREE LISTS
  logic head_alloc;
  logic [ENTRY_W-1:0] head_free_index;
  logic [ENTRY_W:0] head_free_count;
  logic head_free_empty;
  logic cell_alloc;
  logic [CELL_W-1:0] cell_new;
  logic [CELL_W:0] cell_free_count;
  logic cell_free_empty;

  // SPARES AND WALKER
  logic [SPARE_W-1:0] spare_count;
  logic walk_busy;
  logic [CELL_W-1:0] walk_cell;
  logic [BEATS_W-1:0] walk_left;
  logic walk_err;
  logic walk_spare;
  cls_e walk_cls;
  logic [DCRD_W-1:0] walk_credits;
  logic walk_push;
  logic walk_finish;

  // BEAT DECODE
  logic sop_in;
  logic cont_in;
  logic end_good;
  logic end_bad;
  logic end_open;

  assign sop_in   = wr_valid && wr_sop;
  assign cont_in  = wr_valid && !wr_sop;
  assign end_good = end_valid && end_status == END_GOOD;
  assign end_bad  = end_valid && end_status != END_GOOD;
  assign end_open = end_valid && !sop_in && open_valid;

  // ENQUEUE DECISION
  // A TLP whose end comes with its sop beat is never cut through: it is
  // linked stored when good and dropped otherwise.
  logic cut_through;
  logic link_at_sop;
  logic link_at_eop;
  logic drop_at_sop;
  logic drop_at_eop;
  logic spare_on_end;

  assign cut_through = sop_in && spare_count != '0 && !wr_desc.bcast && !end_valid;
  assign link_at_sop = sop_in && (cut_through || end_good);
  assign drop_at_sop = sop_in && end_bad;
  assign link_at_eop = end_open && end_good && !open_linked;
  assign drop_at_eop = end_open && end_bad && !open_linked;
  assign spare_on_end = end_open && end_good && open_linked;
  assign head_alloc = sop_in && !end_bad;

  assign enq_valid = link_at_sop || link_at_eop;
  assign enq_entry = sop_in ? head_free_index : open_entry;
  assign enq_desc = sop_in ? wr_desc : open_desc;
  assign enq_desc_par = sop_in ? wr_desc_par : open_desc_par;

  // CELL FILL
  // Beat 2k+1 opens cell k and beat 2k+2 completes it. A last beat that opens
  // a cell completes it alone.
  logic first_half;
  logic last_beat;
  logic complete_pair;
  logic complete_lone;
  logic complete;
  logic [CELL_W-1:0] complete_cell;

  assign first_half = open_beat[0];
  assign last_beat = end_valid || open_beat == open_desc.beats - 1'b1;
  assign cell_alloc = cont_in && first_half && !drop_at_eop;
  assign complete_pair = cont_in && !first_half && !drop_at_eop;
  assign complete_lone = cont_in && first_half && last_beat && !drop_at_eop;
  assign complete = complete_pair || complete_lone;
  assign complete_cell = complete_lone ? cell_new : open_cell;

  // DATA STORE WRITE
  // Writes use even cycles and reads odd ones. A cell completed in a read
  // cycle, or behind a pending one, waits in the holding registers.
  logic                      write_phase;
  logic                      pend_live;
  logic                      write_pend;
  logic                      write_direct;
  logic                      defer;
  logic                      cell_write;
  logic [        CELL_W-1:0] write_cell;
  logic [       ENTRY_W-1:0] write_entry;
  logic [       BEATS_W-1:0] write_count;
  logic [2*BEAT_STORE_W-1:0] write_data;

  assign write_phase = !read_phase;
  assign pend_live = pend_valid && !(drop_at_eop && pend_entry == open_entry);
  assign write_pend = write_phase && pend_live;
  assign write_direct = write_phase && !pend_live && complete;
  assign defer = complete && !write_direct;
  assign cell_write = write_pend || write_direct;
  assign write_cell = write_pend ? pend_cell : complete_cell;
  assign write_entry = write_pend ? pend_entry : open_entry;
  assign write_count = (write_pend ? pend_pair : complete_pair) ? BEATS_W'(2) : BEATS_W'(1);

  always_comb begin
    if (write_pend) begin
      write_data = {pend_pair ? second_beat : hold_beat, hold_beat};
    end else if (complete_pair) begin
      write_data = {wr_data, hold_beat};
    end else begin
      write_data = {wr_data, wr_data};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_phase <= 1'b0;
      pend_valid <= 1'b0;
    end else begin
      read_phase <= !read_phase;
      if (defer) begin
        pend_valid <= 1'b1;
      end else if (write_pend || !pend_live) begin
        pend_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cont_in && first_half) begin
      hold_beat <= wr_data;
    end
    if (defer) begin
      second_beat <= wr_data;
      pend_pair   <= complete_pair;
      pend_cell   <= complete_cell;
      pend_entry  <= open_entry;
    end
  end

  // OPEN TLP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_linked <= 1'b0;
      open_entry <= '0;
      open_beat <= '0;
      open_cell <= '0;
      open_desc <= '0;
      open_desc_par <= 1'b0;
    end else begin
      if (head_alloc && !end_valid) begin
        open_valid <= 1'b1;
        open_linked <= cut_through;
        open_entry <= head_free_index;
        open_desc <= wr_desc;
        open_desc_par <= wr_desc_par;
      end else if (end_open) begin
        open_valid <= 1'b0;
      end

      if (sop_in) begin
        open_beat <= FIRST_CELL_BEAT;
      end else if (cont_in) begin
        open_beat <= open_beat + 1'b1;
      end

      if (cell_alloc) begin
        open_cell <= cell_new;
      end
    end
  end

  // ENTRY FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_ended <= '0;
      entry_cut   <= '0;
      entry_spare <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_status[entry] <= END_GOOD;
      end
    end else begin
      if (head_alloc) begin
        entry_ended[head_free_index]  <= end_valid;
        entry_status[head_free_index] <= end_status;
        entry_cut[head_free_index]    <= cut_through;
        entry_spare[head_free_index]  <= cut_through;
      end
      if (end_open) begin
        entry_ended[open_entry]  <= 1'b1;
        entry_status[open_entry] <= end_status;
        if (end_good) begin
          entry_spare[open_entry] <= 1'b0;
        end
      end
    end
  end

  // ENTRY DATA
  // The last cell can still wait for its write when the end arrives, so the
  // end also records how many beats the TLP has.
  always_ff @(posedge clk) begin
    if (head_alloc) begin
      entry_desc[head_free_index] <= wr_desc;
      entry_desc_par[head_free_index] <= wr_desc_par;
      entry_written[head_free_index] <= BEATS_W'(1);
      entry_final[head_free_index] <= BEATS_W'(1);
    end
    if (end_open) begin
      entry_final[open_entry] <= cont_in ? open_beat + 1'b1 : open_beat;
    end
    if (cell_write) begin
      entry_written[write_entry] <= entry_written[write_entry] + write_count;
    end
    if (cell_alloc) begin
      if (open_beat == FIRST_CELL_BEAT) begin
        entry_first_cell[open_entry] <= cell_new;
      end else begin
        cell_link[open_cell] <= cell_new;
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry_state
    assign entry_stored[entry] = entry_ended[entry] && entry_status[entry] == END_GOOD;
    assign entry_killed[entry] = entry_cut[entry] && entry_ended[entry] && entry_status[entry] != END_GOOD;
  end

  // READ PORTS
  assign desc_read = entry_desc[desc_read_entry];
  assign desc_read_par = entry_desc_par[desc_read_entry];
  assign state_read_written = entry_written[state_read_entry];
  assign state_read_final = entry_final[state_read_entry];
  assign state_read_ended = entry_ended[state_read_entry];
  assign state_read_status = entry_status[state_read_entry];
  assign state_read_first_cell = entry_first_cell[state_read_entry];
  assign link_read_next = cell_link[link_read_cell];

  // HEAD STORE
  cps_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(BEAT_STORE_W)
  ) u_head_store (
      .clk       (clk),
      .write_en  (head_alloc),
      .write_addr(head_free_index),
      .write_data(wr_data),
      .read_en   (head_read_valid),
      .read_addr (head_read_entry),
      .read_data (head_read_beat)
  );

  // DATA STORE
  cps_ram_1rw #(
      .DEPTH(CELLS),
      .WIDTH(2 * BEAT_STORE_W)
  ) u_data_store (
      .clk       (clk),
      .enable    (cell_write || cell_read_valid),
      .write_en  (cell_write),
      .addr      (cell_write ? write_cell : cell_read_index),
      .write_data(write_data),
      .read_data (cell_read_data)
  );

  // FREE LISTS
  // A store-and-forward TLP that ends nullified or in error gives back its
  // head entry and cells at once, because the partner reuses the credits of
  // a nullified TLP straight away and no spare covers it.
  cps_buf_free #(
      .DEPTH  (ENTRIES),
      .RETURNS(3),
      .REWIND (1'b0)
  ) u_head_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (head_alloc),
      .pop_index (head_free_index),
      .count     (head_free_count),
      .empty     (head_free_empty),
      .push      ({drop_at_eop, kill_valid, tlp_free_valid}),
      .push_index({open_entry, kill_entry, tlp_free_entry}),
      .mark      (1'b0),
      .rewind    (1'b0)
  );

  cps_buf_free #(
      .DEPTH  (CELLS),
      .RETURNS(2),
      .REWIND (1'b1)
  ) u_cell_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .pop       (cell_alloc),
      .pop_index (cell_new),
      .count     (cell_free_count),
      .empty     (cell_free_empty),
      .push      ({walk_push, cell_free_valid}),
      .push_index({walk_cell, cell_free_index}),
      .mark      (head_alloc),
      .rewind    (drop_at_eop)
  );

  // KILLED TLP WALKER
  // A killed TLP leaves its queue at once and its cells follow one a cycle.
  // Its credits and spare come back when the last cell is on the free list.
  logic drop_return;

  assign kill_ready  = !walk_busy;
  assign walk_push   = walk_busy && walk_left != '0;
  assign walk_finish = walk_busy && walk_left == '0 && !drop_return;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy <= 1'b0;
      walk_cell <= '0;
      walk_left <= '0;
      walk_err <= 1'b0;
      walk_spare <= 1'b0;
      walk_cls <= CLS_P;
      walk_credits <= '0;
    end else if (kill_valid) begin
      walk_busy <= 1'b1;
      walk_cell <= entry_first_cell[kill_entry];
      walk_left <= entry_final[kill_entry] >> 1;
      walk_err <= entry_status[kill_entry] == END_ERR || kill_good;
      walk_spare <= entry_spare[kill_entry];
      walk_cls <= entry_desc[kill_entry].cls;
      walk_credits <= entry_desc[kill_entry].data_credits;
    end else if (walk_push) begin
      walk_cell <= cell_link[walk_cell];
      walk_left <= walk_left - 1'b1;
    end else if (walk_finish) begin
      walk_busy <= 1'b0;
    end
  end

  // SPARES
  // A spare freed by the stream counts a cycle later, with its last cell,
  // which reaches the free list through the cell free register.
  logic free_spare_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_spare_q <= 1'b0;
      spare_count  <= SPARE_W'(SPARES);
    end else begin
      free_spare_q <= tlp_free_valid && entry_spare[tlp_free_entry];
      spare_count  <= spare_count - SPARE_W'(cut_through) + SPARE_W'(spare_on_end) + SPARE_W'(free_spare_q)
          + SPARE_W'(walk_finish && walk_spare);
    end
  end

  // CREDIT RETURN
  // At most two returns a cycle: the stream's free and either a dropped
  // store-and-forward TLP or the walker, which waits a cycle for the drop.
  logic              free_return;
  logic              walk_return;
  cls_e              drop_cls;
  logic [DCRD_W-1:0] drop_credits;
  cls_e              free_cls;
  logic [DCRD_W-1:0] free_credits;

  assign drop_return = (drop_at_sop || drop_at_eop) && end_status == END_ERR;
  assign drop_cls = sop_in ? wr_desc.cls : open_desc.cls;
  assign drop_credits = sop_in ? wr_desc.data_credits : open_desc.data_credits;
  assign free_return = tlp_free_valid && entry_status[tlp_free_entry] != END_NULL;
  assign free_cls = entry_desc[tlp_free_entry].cls;
  assign free_credits = entry_desc[tlp_free_entry].data_credits;
  assign walk_return = walk_finish && walk_err;

  always_comb begin
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      ret_hdr[cls]  = '0;
      ret_data[cls] = '0;
      if (drop_return && drop_cls == cls_e'(cls)) begin
        ret_hdr[cls]  = ret_hdr[cls] + 1'b1;
        ret_data[cls] = ret_data[cls] + (DCRD_W + 1)'(drop_credits);
      end
      if (free_return && free_cls == cls_e'(cls)) begin
        ret_hdr[cls]  = ret_hdr[cls] + 1'b1;
        ret_data[cls] = ret_data[cls] + (DCRD_W + 1)'(free_credits);
      end
      if (walk_return && walk_cls == cls_e'(cls)) begin
        ret_hdr[cls]  = ret_hdr[cls] + 1'b1;
        ret_data[cls] = ret_data[cls] + (DCRD_W + 1)'(walk_credits);
      end
    end
  end

endmodule
