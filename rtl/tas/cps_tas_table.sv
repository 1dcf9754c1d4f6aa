// Double-buffered slot table of one egress with its commit, check, cancel and swap.
module cps_tas_table
  import cps_pkg::*;
  import cps_tas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  TIME_W-1:0] now_ns,    // ptp_time_ns through one register
    input logic [        31:0] min_lead,
    input logic [LENGTH_W-1:0] min_slot,

    // REGISTER BLOCK
    input  table_cmd_t           cmd,
    output table_status_t        status,
    output table_event_t         events,    // in the cycle of their cause
    output logic          [31:0] read_data, // TABLE_DATA, in the cycle of its read

    // WALKERS, one for each bank
    input  logic        [           1:0] walk_read_en,
    input  logic        [SLOT_IDX_W-1:0] walk_read_index[2],
    output slot_entry_t                  bank_data      [2],

    // SCHEDULE STATE
    output logic               active,            // a table is in force
    output logic               active_bank,
    output logic [COUNT_W-1:0] bank_count   [2],
    output logic               pending_ready,     // a commit is pending and its table passed the check
    output logic [ TIME_W-1:0] pending_start,
    output logic               pending_go,        // walk the pending bank from pending_start
    output logic               pending_stop,      // stop the walk of the pending bank, same cycle
    output logic               swap,              // the pending bank is in force from the next cycle
    output logic [NAMED_W-1:0] named              // ingress and TC pairs of the active table's protected slots
);

  localparam int HALF_W = TIME_W / 2;

  // REGISTERS
  logic                  active_q;
  logic                  bank_q;  // active bank
  logic                  pending_q;
  logic                  ready_q;
  logic [    TIME_W-1:0] start_q;
  logic [   COUNT_W-1:0] count_q                                                      [2];
  logic [SLOT_IDX_W-1:0] index_q;
  logic                  go_q;
  logic [   NAMED_W-1:0] named_active_q;
  logic [   NAMED_W-1:0] named_pending_q;

  // WRITE TIME OF A COMMIT
  // The lead test and the start's high half are prepared a cycle ahead, so a commit is decided
  // with two compares and no add.
  logic [    TIME_W-1:0] write_ns_q;
  logic [    HALF_W-1:0] lead_end_q;  // write time plus the minimum lead, modulo 2^32
  logic                  lead_wrap_q;
  logic [    HALF_W-1:0] high_inc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ns_q  <= '0;
      lead_end_q  <= '0;
      lead_wrap_q <= 1'b0;
      high_inc_q  <= HALF_W'(1);
    end else begin
      write_ns_q                <= now_ns;
      {lead_wrap_q, lead_end_q} <= {1'b0, now_ns[HALF_W-1:0]} + {1'b0, min_lead};
      high_inc_q                <= now_ns[TIME_W-1:HALF_W] + HALF_W'(1);
    end
  end

  logic [HALF_W-1:0] commit_low;
  logic              commit_same_high;
  logic              lead_short;
  logic [TIME_W-1:0] commit_start;
  logic              shadow_for_commit;
  logic              count_bad;

  assign commit_low = cmd.data;
  assign commit_same_high = commit_low >= write_ns_q[HALF_W-1:0];
  assign lead_short = lead_wrap_q ? (commit_same_high || commit_low < lead_end_q)
                                  : (commit_same_high && commit_low < lead_end_q);
  assign commit_start = {commit_same_high ? write_ns_q[TIME_W-1:HALF_W] : high_inc_q, commit_low};

  // TABLE CHECK
  // The check reads the committed bank once, while software may no longer write it, and
  // collects the ingress and TC pairs that its protected slots name.
  logic                      scanning_q;
  logic        [COUNT_W-1:0] scan_issued_q;
  logic                      scan_inflight_q;
  logic                      scan_short_q;
  logic        [NAMED_W-1:0] scan_named_q;
  logic                      scan_issue;
  logic                      scan_drop;  // the check ends without a result this cycle
  logic                      scan_done;
  logic                      pending_bank;
  slot_entry_t               scan_entry;

  assign pending_bank = !bank_q;
  assign scan_issue = scanning_q && scan_issued_q < count_q[pending_bank] && !walk_read_en[pending_bank] && !scan_drop;
  assign scan_done = scanning_q && scan_issued_q == count_q[pending_bank] && !scan_inflight_q;
  assign scan_entry = bank_data[pending_bank];

  function automatic logic [NAMED_W-1:0] pairs_of(input logic [BITMAP_W-1:0] ingress_map,
                                                  input logic [BITMAP_W-1:0] tc_map);
    logic [NAMED_W-1:0] pairs;
    for (int ingress = 0; ingress < BITMAP_W; ingress++) begin
      for (int tc = 0; tc < NUM_TC; tc++) begin
        pairs[ingress*NUM_TC+tc] = ingress_map[ingress] && tc_map[tc];
      end
    end
    return pairs;
  endfunction

  // SWAP AND LATE START
  logic time_reached;
  logic late;

  assign time_reached = now_ns >= start_q;
  assign swap = pending_q && ready_q && time_reached;
  assign late = pending_q && !ready_q && time_reached;
  assign scan_drop = late || (cmd.valid && cmd.op == TOP_CANCEL);

  // SOFTWARE ACCESS TO THE SHADOW BANK
  logic sw_write;
  logic sw_read;
  logic sw_refuse;
  logic sw_busy;

  assign sw_busy   = pending_q || walk_read_en[!bank_q];
  assign sw_refuse = cmd.valid && (cmd.op == TOP_WRITE || cmd.op == TOP_READ || cmd.op == TOP_COUNT) && sw_busy;
  assign sw_write  = cmd.valid && cmd.op == TOP_WRITE && !sw_busy;
  assign sw_read   = cmd.valid && cmd.op == TOP_READ && !sw_busy;

  // NEXT STATE
  logic         next_active;
  logic         next_bank;
  logic         next_pending;
  logic         next_ready;
  logic         next_scanning;
  logic         next_go;
  logic         next_stop;
  logic         scan_restart;
  logic         take_named;
  table_event_t next_events;

  // A commit in the cycle of a swap takes the bank that has just left service
  assign shadow_for_commit = swap ? bank_q : !bank_q;
  assign count_bad = count_q[shadow_for_commit] == '0 || count_q[shadow_for_commit] > COUNT_W'(SLOT_ENTRIES);

  always_comb begin
    next_active   = active_q;
    next_bank     = bank_q;
    next_pending  = pending_q;
    next_ready    = ready_q;
    next_scanning = scanning_q;
    next_go       = 1'b0;
    next_stop     = 1'b0;
    scan_restart  = 1'b0;
    take_named    = 1'b0;
    next_events   = '0;

    // Time and the check act first, then the register access of this cycle
    if (swap) begin
      next_active  = 1'b1;
      next_bank    = !bank_q;
      next_pending = 1'b0;
      next_ready   = 1'b0;
    end else if (late) begin
      next_pending       = 1'b0;
      next_scanning      = 1'b0;
      next_stop          = 1'b1;
      next_events.reject = 1'b1;
      next_events.cause  = REJECT_LATE;
    end else if (scan_done) begin
      next_scanning = 1'b0;
      if (scan_short_q) begin
        next_pending       = 1'b0;
        next_events.reject = 1'b1;
        next_events.cause  = REJECT_SHORT;
      end else begin
        next_ready = 1'b1;
        next_go    = 1'b1;
        take_named = 1'b1;
      end
    end

    if (cmd.valid) begin
      case (cmd.op)
        TOP_COMMIT: begin
          if (lead_short) begin
            next_events.reject = 1'b1;
            next_events.cause  = REJECT_LEAD;
          end else if (count_bad) begin
            next_events.reject = 1'b1;
            next_events.cause  = REJECT_COUNT;
          end else if (!next_pending) begin
            next_pending  = 1'b1;
            next_ready    = 1'b0;
            next_scanning = 1'b1;
            scan_restart  = 1'b1;
          end else if (next_ready) begin
            next_go = 1'b1;
          end
        end
        TOP_CANCEL: begin
          if (next_pending) begin
            next_pending           = 1'b0;
            next_ready             = 1'b0;
            next_scanning          = 1'b0;
            next_go                = 1'b0;
            next_stop              = 1'b1;
            next_events.cancel_hit = 1'b1;
          end else begin
            next_events.cancel_miss = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
    next_events.refuse = sw_refuse;
  end

  // SHADOW PREFETCH
  // The register port takes read data in the cycle of the access, one cycle sooner than a bank
  // can answer, so the shadow bank's output is kept on the entry at TABLE_INDEX. It is read again
  // after every access that moves the index, a write, a swap and every other use of the bank.
  logic                  next_shadow;
  logic [SLOT_IDX_W-1:0] next_index;
  logic                  fresh_q;  // the shadow bank's output is the entry at index_q
  logic                  shadow_used;
  logic                  prefetch;

  always_comb begin
    next_index = index_q;
    if (cmd.valid && cmd.op == TOP_INDEX) begin
      next_index = cmd.data[SLOT_IDX_W-1:0];
    end else if (sw_write || sw_read) begin
      next_index = index_q + SLOT_IDX_W'(1);
    end
  end

  assign next_shadow = !next_bank;
  assign shadow_used = walk_read_en[next_shadow] || (scan_issue && pending_bank == next_shadow) || sw_write;
  assign prefetch = !next_pending && !shadow_used && (!fresh_q || next_index != index_q || swap);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= prefetch || (fresh_q && !next_pending && !shadow_used && next_index == index_q && !swap);
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      bank_q     <= 1'b0;
      pending_q  <= 1'b0;
      ready_q    <= 1'b0;
      scanning_q <= 1'b0;
      go_q       <= 1'b0;
      start_q    <= '0;
      index_q    <= '0;
      count_q[0] <= '0;
      count_q[1] <= '0;
    end else begin
      active_q   <= next_active;
      bank_q     <= next_bank;
      pending_q  <= next_pending;
      ready_q    <= next_ready;
      scanning_q <= next_scanning;
      go_q       <= next_go;
      if (cmd.valid && cmd.op == TOP_COMMIT && !lead_short && !count_bad) begin
        start_q <= commit_start;
      end
      index_q <= next_index;
      if (cmd.valid && cmd.op == TOP_COUNT && !sw_busy) begin
        count_q[!bank_q] <= cmd.data[COUNT_W-1:0];
      end
    end
  end

  // CHECK REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_issued_q   <= '0;
      scan_inflight_q <= 1'b0;
      scan_short_q    <= 1'b0;
      scan_named_q    <= '0;
    end else if (scan_restart) begin
      scan_issued_q   <= '0;
      scan_inflight_q <= 1'b0;
      scan_short_q    <= 1'b0;
      scan_named_q    <= '0;
    end else begin
      scan_inflight_q <= scan_issue;
      if (scan_issue) begin
        scan_issued_q <= scan_issued_q + COUNT_W'(1);
      end
      if (scan_inflight_q) begin
        if (scan_entry.length < min_slot) begin
          scan_short_q <= 1'b1;
        end
        if (|scan_entry.ingress && |scan_entry.tc) begin
          scan_named_q <= scan_named_q | pairs_of(scan_entry.ingress, scan_entry.tc);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      named_active_q  <= '0;
      named_pending_q <= '0;
    end else begin
      if (take_named) begin
        named_pending_q <= scan_named_q;
      end
      if (swap) begin
        named_active_q <= named_pending_q;
      end
    end
  end

  // BANKS
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic                  enable;
    logic                  write_en;
    logic [SLOT_IDX_W-1:0] addr;
    logic                  scan_here;
    logic                  sw_here;
    logic                  prefetch_here;
    logic [   ENTRY_W-1:0] word;

    assign scan_here = scan_issue && pending_bank == 1'(bank);
    assign sw_here = sw_write && bank_q != 1'(bank);
    assign prefetch_here = prefetch && next_shadow == 1'(bank);
    assign enable = walk_read_en[bank] || scan_here || sw_here || prefetch_here;
    assign write_en = sw_here;
    assign addr = walk_read_en[bank] ? walk_read_index[bank] :
                  scan_here ? scan_issued_q[SLOT_IDX_W-1:0] :
                  prefetch_here ? next_index : index_q;

    cps_ram_1rw #(
        .DEPTH(SLOT_ENTRIES),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk       (clk),
        .enable    (enable),
        .write_en  (write_en),
        .addr      (addr),
        .write_data(cmd.data),
        .read_data (word)
    );

    assign bank_data[bank] = slot_entry_t'(word);
  end

  // SOFTWARE READ DATA
  assign read_data = sw_read ? bank_data[!bank_q] : '0;

  // OUTPUTS
  always_comb begin
    status              = '0;
    status.pending      = pending_q;
    status.active       = active_q;
    status.active_bank  = bank_q;
    status.index        = index_q;
    status.shadow_count = count_q[!bank_q];
    status.active_count = count_q[bank_q];
    status.start_ns     = start_q;
  end

  assign events        = next_events;
  assign active        = active_q;
  assign active_bank   = bank_q;
  assign bank_count[0] = count_q[0];
  assign bank_count[1] = count_q[1];
  assign pending_ready = pending_q && ready_q;
  assign pending_start = start_q;
  assign pending_go    = go_q;
  assign pending_stop  = next_stop;
  assign named         = named_active_q;

endmodule
