// Assertions on one store VC of the ingress buffer, bound into cps_buf_vc.
module cps_buf_checker
  import cps_pkg::*;
#(
    parameter  int PORT       = 0,
    parameter  int ENTRIES    = HEAD_ENTRIES_VC0,
    parameter  int CELLS      = DATA_CELLS_VC0,
    parameter  int SPARES     = SPARE_TLPS_VC0,
    parameter  int FIFO_DEPTH = 4,
    parameter  int LANES      = 1,
    localparam int NUM_LISTS  = NUM_EGRESS * NUM_CLS * LANES + 1,
    localparam int LIST_W     = $clog2(NUM_LISTS),
    localparam int ENTRY_W    = $clog2(ENTRIES),
    localparam int CELL_W     = $clog2(CELLS),
    localparam int SPARE_W    = $clog2(SPARES + 1),
    localparam int FIFO_W     = $clog2(FIFO_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // INGRESS
    input logic        wr_valid,
    input cps_beat_t   wr_beat,
    input cps_desc_t   wr_desc,
    input logic        wr_desc_par,
    input logic        end_valid,
    input end_status_e end_status,

    // WRITER
    input logic               open_valid,
    input logic [BEATS_W-1:0] open_beat,
    input logic [BEATS_W-1:0] open_beats,
    input logic [  LEN_W-1:0] open_len_dw,
    input logic               open_hdr4,
    input logic               open_td,
    input logic               defer,
    input logic               pend_live,
    input logic               write_pend,
    input logic               pend_valid,
    input logic [ CELL_W-1:0] pend_cell,

    // FREE LISTS
    input logic               head_alloc,
    input logic               head_free_empty,
    input logic [  ENTRY_W:0] head_free_count,
    input logic               cell_alloc,
    input logic               cell_free_empty,
    input logic [   CELL_W:0] cell_free_count,
    input logic               cell_free_held,   // a freed cell in the free register
    input logic               walk_push,
    input logic [ CELL_W-1:0] walk_cell,
    input logic [SPARE_W-1:0] spare_count,

    // FREE BITMAPS
    input logic [ENTRIES-1:0]              head_free_map,
    input logic                            head_pick_valid,
    input logic [ENTRY_W-1:0]              head_pick_index,
    input logic [        2:0]              head_push,
    input logic [        2:0][ENTRY_W-1:0] head_push_index,
    input logic [  CELLS-1:0]              cell_free_map,
    input logic                            cell_pick_valid,
    input logic [ CELL_W-1:0]              cell_pick_index,
    input logic [  CELLS-1:0]              cell_taken_map,
    input logic [        1:0]              cell_push,
    input logic [        1:0][ CELL_W-1:0] cell_push_index,
    input logic                            cell_rewind,
    input logic                            cell_mark,
    input logic [ CELL_W-1:0]              cell_new,
    input logic [ENTRY_W-1:0]              open_entry,
    input logic                            kill_valid,
    input logic [ENTRY_W-1:0]              kill_entry,
    input logic                            kill_ready,

    // STORE ACCESS
    input logic               read_phase,
    input logic               cell_write,
    input logic               cell_read,
    input logic               head_read,
    input logic [ENTRY_W-1:0] head_read_entry,
    input logic [ENTRY_W-1:0] head_write_entry,

    // CREDIT RETURN
    input logic [NUM_CLS-1:0][     1:0] ret_hdr,
    input logic [NUM_CLS-1:0][DCRD_W:0] ret_data,

    // QUEUES
    input logic                  acc_valid,
    input logic [    PORT_W-1:0] acc_egress,
    input logic                  acc_bcast,
    input logic                  acc_queue_valid,
    input logic                  bcast_valid,
    input logic [NUM_EGRESS-1:0] bcast_pending,
    input logic                  deq_killed,
    input logic                  move_valid,
    input logic                  move_stored,
    input logic                  move_np,
    input logic                  move_flushed,
    input logic                  enq_valid,
    input logic [    LIST_W-1:0] enq_list,
    input logic [    LIST_W-1:0] acc_list,
    input logic [    LIST_W-1:0] pop_list,
    input logic                  pop_list_valid,
    input logic [(1<<LIST_W)-1:0] pop_sel,
    input logic                  pop_deep,
    input logic [   ENTRY_W-1:0] pop_second,
    input logic [   ENTRY_W-1:0] pop_link,

    // BROADCAST TARGETS AND SELF POPS
    input logic [NUM_EGRESS-1:0] up_mask,
    input logic [   ENTRY_W-1:0] enq_entry,
    input logic                  bcast_loaded,
    input logic [   ENTRY_W-1:0] bcast_entry,
    input logic                  bcast_stored,
    input logic [NUM_EGRESS-1:0] entry_targets [ENTRIES],
    input logic                  deq_valid,
    input logic                  deq_bcast,
    input logic [    PORT_W-1:0] deq_egress,
    input logic                  self_found,
    input logic                  voq_kill_valid,
    input logic                  release_take,
    input logic                  pop_hold,

    // STREAM
    input logic                 pop_valid,
    input logic      [     1:0] slot_valid,
    input logic                 tlp_done,
    input logic                 tlp_free_valid,
    input logic                 tlp_free_ended,
    input logic      [FIFO_W:0] fifo_count,
    input logic                 bypass,
    input logic      [     1:0] tag_count,
    input logic                 strm_valid,
    input cps_beat_t            strm_beat,
    input cps_desc_t            strm_desc,
    input logic                 strm_desc_par,
    input logic                 strm_abort,
    input logic                 strm_ready
);
  // Assertions wait for the first reset, because the state before it is random. The checker is
  // never synthesized, so its flag may start from an initial value.
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic               sop_in;
  logic               cont_in;
  logic [BEAT_DW-1:0] expected_dwen;

  assign sop_in  = wr_valid && wr_beat.sop;
  assign cont_in = wr_valid && !wr_beat.sop;

  // Dword enables of a written beat: all lanes but in the descriptor's last beat
  function automatic logic [BEAT_DW-1:0] dwen_of(input logic [BEATS_W-1:0] beats, input logic [LEN_W-1:0] len_dw,
                                                 input logic hdr4, input logic td, input logic [BEATS_W-1:0] index);
    int used;
    used = (int'(len_dw) + int'(td) + (hdr4 ? 4 : 3)) % BEAT_DW;
    if (index != beats - 1'b1 || used == 0) begin
      return '1;
    end
    return BEAT_DW'((1 << used) - 1);
  endfunction

  assign expected_dwen = sop_in ? dwen_of(
      wr_desc.beats, wr_desc.len_dw, wr_desc.hdr4, wr_desc.td, '0
  ) : dwen_of(
      open_beats, open_len_dw, open_hdr4, open_td, open_beat
  );

  // INGRESS PROTOCOL
  a_sop_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sop_in |-> !open_valid)
  else $error("cps_buf: sop while a TLP of this VC is still open");

  a_beat_when_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cont_in |-> open_valid)
  else $error("cps_buf: continuation beat with no open TLP");

  a_end_when_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) end_valid && !sop_in |-> open_valid)
  else $error("cps_buf: end with no open TLP");

  a_beat_in_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cont_in |-> open_beat < open_beats)
  else $error("cps_buf: beat past the descriptor's beat count");

  a_late_end_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) end_valid && !wr_valid |-> open_beat == open_beats)
  else $error("cps_buf: end without a beat before every beat was written");

  a_eop_with_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wr_valid |-> wr_beat.eop == end_valid)
  else $error("cps_buf: eop beat without its end, or end on a beat without eop");

  // A TLP whose eop comes early or late carries the link's enables on its
  // last written beat and ends in error or nullified, so they are not checked.
  logic last_written;

  assign last_written = sop_in ? wr_desc.beats == BEATS_W'(1) : open_beat == open_beats - 1'b1;

  a_dwen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wr_valid && !(wr_beat.eop && end_status != END_GOOD) && !(last_written && !wr_beat.eop)
      |-> wr_beat.dwen == expected_dwen)
  else $error("cps_buf: dword enables do not match the descriptor");

  a_end_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) end_valid |-> end_status inside {END_GOOD, END_NULL, END_ERR})
  else $error("cps_buf: unknown end status");

  a_desc_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sop_in |-> wr_desc_par == desc_parity(wr_desc))
  else $error("cps_buf: descriptor parity error at the write");

  a_lane_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wr_valid |-> wr_beat.par == beat_parity(
      wr_beat.data
  ))
  else $error("cps_buf: lane parity error at the write");

  a_desc_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sop_in |-> wr_desc.beats == beats_of(
      wr_desc.hdr4, wr_desc.len_dw, wr_desc.td
  ))
  else $error("cps_buf: descriptor beat count does not match its length");

  a_desc_egress :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sop_in && !wr_desc.bcast |-> int'(wr_desc.egress) < NUM_EGRESS)
  else $error("cps_buf: descriptor names no egress");

  // FREE LISTS
  a_head_alloc_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_alloc |-> !head_free_empty)
  else $error("cps_buf: head entry allocated from an empty free list");

  a_cell_alloc_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cell_alloc |-> !cell_free_empty)
  else $error("cps_buf: cell allocated from an empty free list");

  a_head_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(head_free_count) <= ENTRIES)
  else $error("cps_buf: head free list holds more entries than exist");

  a_cell_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(cell_free_count) <= CELLS)
  else $error("cps_buf: cell free list holds more cells than exist");

  // A cell waiting in the free register is on no list yet
  a_cell_free_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(cell_free_count) + int'(cell_free_held) <= CELLS)
  else $error("cps_buf: a cell in the free register is also on the free list");

  a_spare_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(spare_count) <= SPARES)
  else $error("cps_buf: more spares free than exist");

  // FREE BITMAPS
  // A shadow of which TLP holds each cell and entry follows every pop and
  // return, so that a cell on the bitmap and held, or on neither, is caught
  // in the cycle it happens.
  localparam int NO_HOLDER = -1;

  int          cell_holder        [  CELLS];
  bit          entry_held         [ENTRIES];
  int          walk_entry;
  int          cell_map_errors;
  int          entry_map_errors;
  logic        cell_holder_fault;
  logic        entry_holder_fault;
  logic        cell_pick_on_map;
  logic        head_pick_on_map;
  logic [31:0] cell_population;
  logic [31:0] head_population;

  always @(posedge clk) begin
    cell_holder_fault  <= 1'b0;
    entry_holder_fault <= 1'b0;
    if (!rst_n) begin
      for (int index = 0; index < CELLS; index++) cell_holder[index] <= NO_HOLDER;
      for (int entry = 0; entry < ENTRIES; entry++) entry_held[entry] <= 1'b0;
      walk_entry <= NO_HOLDER;
    end else if (reset_seen) begin
      // Cell returns and the rewind
      for (int port = 0; port < 2; port++) begin
        if (cell_push[port]) begin
          if (cell_holder[cell_push_index[port]] == NO_HOLDER) begin
            cell_holder_fault <= 1'b1;
            $error("cps_buf: cell %0d returned while free", cell_push_index[port]);
          end else if (port == 1 && cell_holder[cell_push_index[port]] != walk_entry) begin
            cell_holder_fault <= 1'b1;
            $error("cps_buf: walker returns cell %0d of entry %0d while walking entry %0d", cell_push_index[port],
                   cell_holder[cell_push_index[port]], walk_entry);
          end
          cell_holder[cell_push_index[port]] <= NO_HOLDER;
        end
      end
      if (cell_rewind) begin
        for (int index = 0; index < CELLS; index++) begin
          if (cell_taken_map[index]) begin
            if (cell_holder[index] != int'(open_entry)) begin
              cell_holder_fault <= 1'b1;
              $error("cps_buf: rewind returns cell %0d held by %0d, not the open entry %0d", index, cell_holder[index],
                     open_entry);
            end
            cell_holder[index] <= NO_HOLDER;
          end
        end
      end

      // Cell pop
      if (cell_alloc) begin
        if (cell_holder[cell_new] != NO_HOLDER) begin
          cell_holder_fault <= 1'b1;
          $error("cps_buf: cell %0d taken while entry %0d holds it", cell_new, cell_holder[cell_new]);
        end
        cell_holder[cell_new] <= int'(open_entry);
      end

      // Entry returns and pop
      for (int port = 0; port < 3; port++) begin
        if (head_push[port]) begin
          if (!entry_held[head_push_index[port]]) begin
            entry_holder_fault <= 1'b1;
            $error("cps_buf: entry %0d returned while free", head_push_index[port]);
          end
          entry_held[head_push_index[port]] <= 1'b0;
        end
      end
      if (head_alloc) begin
        if (entry_held[head_pick_index]) begin
          entry_holder_fault <= 1'b1;
          $error("cps_buf: entry %0d taken while held", head_pick_index);
        end
        entry_held[head_pick_index] <= 1'b1;
      end
      if (kill_valid) begin
        walk_entry <= int'(kill_entry);
      end
    end
  end

  // Every cell and entry is on its bitmap, offered as the pick, or held, and only one of them
  always_comb begin
    cell_map_errors = 0;
    cell_population = '0;
    for (int index = 0; index < CELLS; index++) begin
      cell_population = cell_population + 32'(cell_free_map[index]);
      if ((cell_free_map[index] || (cell_pick_valid && cell_pick_index == CELL_W'(index)))
          == (cell_holder[index] != NO_HOLDER)) begin
        cell_map_errors++;
      end
    end
    entry_map_errors = 0;
    head_population  = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      head_population = head_population + 32'(head_free_map[entry]);
      if ((head_free_map[entry] || (head_pick_valid && head_pick_index == ENTRY_W'(entry))) == entry_held[entry]) begin
        entry_map_errors++;
      end
    end
  end

  assign cell_pick_on_map = cell_pick_valid && cell_free_map[cell_pick_index];
  assign head_pick_on_map = head_pick_valid && head_free_map[head_pick_index];

  a_cell_free_or_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cell_map_errors == 0 && !cell_holder_fault)
  else $error("cps_buf: %0d cells both free and held or neither", $sampled(cell_map_errors));

  a_entry_free_or_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) entry_map_errors == 0 && !entry_holder_fault)
  else $error("cps_buf: %0d head entries both free and held or neither", $sampled(entry_map_errors));

  a_cell_count_population :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(cell_free_count) == cell_population + 32'(cell_pick_valid))
  else $error("cps_buf: cell free count %0d, bitmap holds %0d", $sampled(cell_free_count), $sampled(cell_population));

  a_head_count_population :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(head_free_count) == head_population + 32'(head_pick_valid))
  else $error("cps_buf: head free count %0d, bitmap holds %0d", $sampled(head_free_count), $sampled(head_population));

  a_cell_pick_off_map :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !cell_pick_on_map)
  else $error("cps_buf: offered cell still on the free bitmap");

  a_head_pick_off_map :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !head_pick_on_map)
  else $error("cps_buf: offered entry still on the free bitmap");

  a_rewind_without_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cell_rewind |-> !cell_alloc && !cell_mark)
  else $error("cps_buf: cell taken or marked in the cycle of a rewind");

  // The walker takes a killed head or a released flushed request only while it is idle
  a_kill_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) kill_valid |-> kill_ready)
  else $error("cps_buf: entry %0d given to the walker while it is busy", $sampled(kill_entry));

  a_walk_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) walk_push |-> !(pend_valid && pend_cell == walk_cell))
  else $error("cps_buf: killed TLP cell freed before its write");

  // STORE ACCESS
  a_single_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) defer |-> !pend_live || write_pend)
  else $error("cps_buf: a second cell write pending");

  a_write_on_even :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cell_write |-> !read_phase)
  else $error("cps_buf: data store write in a read cycle");

  a_read_on_odd :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cell_read |-> read_phase)
  else $error("cps_buf: data store read in a write cycle");

  a_head_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) head_read && head_alloc |-> head_read_entry != head_write_entry)
  else $error("cps_buf: head store read of the entry being written");

  // CREDIT RETURN
  logic [3:0] ret_count;

  always_comb begin
    ret_count = '0;
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      ret_count = ret_count + 4'(ret_hdr[cls]);
    end
  end

  a_two_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ret_count <= 4'd2)
  else $error("cps_buf: more than two credit returns in a cycle");

  a_data_with_header :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ret_hdr == '0 |-> ret_data == '0)
  else $error("cps_buf: data credits returned without a header");

  // QUEUES
  a_accept_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) acc_valid && !acc_bcast |-> acc_queue_valid)
  else $error("cps_buf: accept for an empty queue");

  a_accept_bcast :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acc_valid && acc_bcast |-> bcast_valid && bcast_pending[acc_egress])
  else $error("cps_buf: broadcast accept for a copy that is not pending");

  // Only a stored request to a flushed egress leaves its queue for the UR set
  a_move_flushed_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) move_valid |-> deq_killed && move_stored && move_np
      && move_flushed)
  else $error("cps_buf: a TLP moved to the UR set that is not a stored request to a flushed egress");

  a_kill_without_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) deq_killed |-> !acc_valid)
  else $error("cps_buf: self pop in a cycle with an accept");

  // ONE POP A CYCLE
  // An accept, a self pop and a move into the UR set exclude each other, and the walker takes
  // one job at a time.
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0({acc_valid, voq_kill_valid, move_valid}))
  else $error("cps_buf: two pops of one VC in a cycle");

  a_one_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(voq_kill_valid && release_take))
  else $error("cps_buf: a self pop and a UR release take the walker in one cycle");

  // SELF POP HOLD
  // The hold rises once a self pop has waited POP_WAIT cycles in a row behind accepts. The
  // ordering unit registers it and clears the eligibility it loads next, so the last grant is
  // made from eligibility loaded in the cycle of the rise, and its accept arrives two cycles
  // later. No accept comes from the third cycle of the hold, and the self pop goes then at the
  // latest, so the hold is never high for more than four cycles in a row.
  localparam int POP_WAIT = 8;
  localparam int HOLD_CYCLES = 4;

  int blocked_run;
  int hold_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_run <= 0;
      hold_run    <= 0;
    end else begin
      blocked_run <= self_found && acc_valid ? blocked_run + 1 : 0;
      hold_run    <= pop_hold ? hold_run + 1 : 0;
    end
  end

  a_hold_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_hold == (blocked_run >= POP_WAIT))
  else
    $error("cps_buf: pop_hold %0b after %0d cycles of a blocked self pop", $sampled(pop_hold), $sampled(blocked_run));

  a_hold_stops_accepts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_hold && hold_run >= HOLD_CYCLES - 1 |-> !acc_valid)
  else $error("cps_buf: accept in the fourth cycle of pop_hold");

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_hold |-> hold_run < HOLD_CYCLES)
  else $error("cps_buf: self pop still waiting after %0d cycles of pop_hold", HOLD_CYCLES);

  // BROADCAST TARGET SETS
  if (PORT == 0) begin : g_targets
    logic [NUM_EGRESS-1:0] up_mask_q;
    logic [NUM_EGRESS-1:0] pending_q;
    logic                  loaded_q;
    logic                  bcast_valid_q;
    logic [   ENTRIES-1:0] linked;
    logic                  bcast_enq;
    logic                  bcast_leaves;

    assign bcast_enq = enq_valid && int'(enq_list) == NUM_LISTS - 1;
    assign bcast_leaves = deq_valid && deq_bcast
        && (deq_killed || (bcast_pending & ~(NUM_EGRESS'(1) << deq_egress)) == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        up_mask_q     <= '0;
        pending_q     <= '0;
        loaded_q      <= 1'b0;
        bcast_valid_q <= 1'b0;
        linked        <= '0;
      end else begin
        up_mask_q     <= up_mask;
        pending_q     <= bcast_pending;
        loaded_q      <= bcast_loaded;
        bcast_valid_q <= bcast_valid;
        if (bcast_leaves) linked[bcast_entry] <= 1'b0;
        if (bcast_enq) linked[enq_entry] <= 1'b1;
      end
    end

    // The head's pending set is its target set from the cycle it becomes the head
    a_pending_from_targets :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) loaded_q |-> bcast_valid
        && bcast_pending == entry_targets[bcast_entry])
    else
      $error(
          "cps_buf: broadcast head loaded pending %b, its target set is %b",
          $sampled(
              bcast_pending
          ),
          $sampled(
              entry_targets[bcast_entry]
          )
      );

    // A pending bit for a port that is not reported up was set before the port went down
    a_pending_loaded_up :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) loaded_q |-> (bcast_pending & ~up_mask_q) == '0)
    else $error("cps_buf: broadcast head loaded a copy for a port not reported up");

    a_pending_only_clears :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bcast_valid && bcast_valid_q && !loaded_q |-> (bcast_pending & ~pending_q) == '0)
    else $error("cps_buf: pending bit set without a new broadcast head");

    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      a_targets_up :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          linked[entry] |-> (entry_targets[entry] & ~up_mask_q) == '0)
      else $error("cps_buf: linked broadcast in entry %0d keeps a port not reported up", entry);
    end

    // Only a stored broadcast head with no copy pending is popped unsent
    a_empty_self_pop :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) deq_valid && deq_bcast && deq_killed |->
        bcast_valid && bcast_stored && bcast_pending == '0 && !acc_valid)
    else $error("cps_buf: broadcast popped unsent with copies pending");
  end else begin : g_no_targets
    // Target sets exist at the upstream port only
    logic unused_targets;
    always_comb begin
      unused_targets = ^{up_mask, enq_entry, bcast_loaded, bcast_entry, bcast_stored, deq_egress};
      for (int entry = 0; entry < ENTRIES; entry++) unused_targets ^= ^entry_targets[entry];
    end

    a_no_bcast_self_pop :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(deq_valid && deq_bcast && deq_killed))
    else $error("cps_buf: broadcast popped unsent at a downstream port");
  end

  // STREAM
  a_two_tlps :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_valid |-> slot_valid != 2'b11 || tlp_done)
  else $error("cps_buf: accept while the stream holds two TLPs");

  a_free_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tlp_free_valid |-> tlp_free_ended)
  else $error("cps_buf: TLP freed before its end arrived");

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(fifo_count) <= FIFO_DEPTH)
  else $error("cps_buf: stream FIFO overflow");

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) strm_valid && !strm_ready |=> strm_valid && $stable(
      strm_beat
  ) && $stable(
      strm_abort
  ) && $stable(
      strm_desc
  ) && $stable(
      strm_desc_par
  ))
  else $error("cps_buf: stream beat changed while stalled");

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) strm_valid && strm_ready && !strm_beat.eop |=> $stable(
      strm_desc
  ) && $stable(
      strm_desc_par
  ))
  else $error("cps_buf: stream descriptor changed inside a TLP");

  a_abort_is_eop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) strm_valid && strm_abort |-> strm_beat.eop)
  else $error("cps_buf: abort beat without eop");

  a_out_lane_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) strm_valid |-> strm_beat.par == beat_parity(
      strm_beat.data
  ))
  else $error("cps_buf: lane parity error at the stream");

  a_out_desc_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) strm_valid |-> strm_desc_par == desc_parity(
      strm_desc
  ))
  else $error("cps_buf: descriptor parity error at the stream");

  // LIST INDEXES
  a_enq_list_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) enq_valid |-> int'(enq_list) < NUM_LISTS)
  else $error("enqueue names list %0d of %0d", enq_list, NUM_LISTS);

  a_acc_list_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) acc_valid |-> int'(acc_list) < NUM_LISTS)
  else $error("accept names list %0d of %0d", acc_list, NUM_LISTS);

  // The one-hot select of a pop names the same list as its index
  a_pop_select :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop_list_valid |-> pop_sel == (1 << LIST_W)'(1) << pop_list)
  else $error("cps_buf: pop selects lists %b for list %0d", $sampled(pop_sel), $sampled(pop_list));

  // The entry kept behind a popped head is the one its link names
  a_second_is_link :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_deep |-> pop_second == pop_link)
  else $error("cps_buf: entry %0d kept behind a popped head, link %0d", $sampled(pop_second), $sampled(pop_link));

  // The bypassed beat is always one of the fetched ones, so the shifted read stays in the tags.
  a_bypass_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bypass |-> tag_count != '0)
  else $error("bypass without a fetched beat");

endmodule
