// Egress buffer corruption and matching tests, included in tb_tests after the schedule and flush tests.

  // EGRESS BUFFER RAM
  // Every beat in the egress buffer's register file is one word of control bits, lane parity
  // and data, spread over 64-bit macro columns. The small build has two rows of 64 words.
  localparam string EGRESS_RAM = {
    "tb_top.u_dut.g_port[%0d].u_tx.u_buffer.u_ram.g_macro.g_row[%0d].g_column[%0d]", ".g_deep.u_macro.words"
  };
  localparam int EGRESS_RAM_ROWS = (BEAT_DW == 4) ? 2 : 1;
  localparam int EGRESS_MACRO_WORDS = 64;
  localparam int EGRESS_SOP_BIT = 3;
  localparam int EGRESS_DATA_LSB = 4 + 2 * BEAT_DW;  // after the control bits, dword enables and lane parity
  localparam int EGRESS_COLUMNS = (EGRESS_DATA_LSB + 32 * BEAT_DW + 63) / 64;

  import "DPI-C" function longint tb_ram_lane(
    input string name,
    input int index,
    input int lane
  );
  import "DPI-C" function int tb_ram_invert(
    input string name,
    input int index,
    input int bit_index
  );

  // A stored word of the egress's buffer; known is clear when a macro is missing or a bit unknown
  function automatic logic [64*EGRESS_COLUMNS-1:0] egress_word(input int egress, input int address, output bit known);
    logic [64*EGRESS_COLUMNS-1:0] word;
    known = 1'b1;
    word  = '0;
    for (int column = 0; column < EGRESS_COLUMNS; column++) begin
      for (int half = 0; half < 2; half++) begin
        longint value;
        value = tb_ram_lane($sformatf(EGRESS_RAM, egress, address / EGRESS_MACRO_WORDS, column),
                           address % EGRESS_MACRO_WORDS, half);
        if (value < 0) known = 1'b0;
        else word[64*column+32*half+:32] = value[31:0];
      end
    end
    return word;
  endfunction

  // Buffer address of the sop beat of tlp, or -1
  function automatic int egress_ram_find(input int egress, input tlp_t tlp);
    for (int address = 0; address < EGRESS_RAM_ROWS * EGRESS_MACRO_WORDS; address++) begin
      logic [64*EGRESS_COLUMNS-1:0] word;
      bit known;
      bit same;
      word = egress_word(egress, address, known);
      same = known && word[EGRESS_SOP_BIT];
      for (int lane = 0; lane < 3; lane++) same &= word[EGRESS_DATA_LSB+32*lane+:32] == tlp.dw[lane];
      if (same) return address;
    end
    return -1;
  endfunction

  // Inverts bit field_bit of dword 0 of the TLP's sop beat, leaving its lane parity as it was
  function automatic bit egress_ram_flip(input int egress, input tlp_t tlp, input int field_bit);
    int address;
    int position;
    address = egress_ram_find(egress, tlp);
    if (address < 0) return 1'b0;
    position = EGRESS_DATA_LSB + field_bit;
    return tb_ram_invert($sformatf(EGRESS_RAM, egress, address / EGRESS_MACRO_WORDS, position / 64),
                       address % EGRESS_MACRO_WORDS, position % 64) == 0;
  endfunction

  // EGRESS RAM HEADER: a buffered write's Length flipped in the egress buffer RAM (review DR15)
  // The egress partner's data credits are fixed at exactly what the test sends, so a give-back
  // larger than the dropped TLP consumed overruns the partner, and a smaller one stalls.
  localparam int HEADER_EGRESS = 1;
  localparam int RAM_WRITES = 2;  // writes the partner's credit allows after each drop
  localparam int RAM_READS = 8;  // reads ahead of the write fill the buffer's read-ahead, so the write is in the RAM
  localparam int RAM_STALL_WAIT = 400;

  // Every TLP the port received has been freed, so its credits are back
  function automatic bit port_credits_back(input int port);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      for (int kind = 0; kind < NUM_FC_TYPES; kind++) begin
        if (allocated_now(port, vc, kind) != ((advertised(vc, kind) + rx_good_credits[port][vc][kind]) & fc_mask(kind)))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic ram_wait_freed(input int port, input int round, input string what);
    longint start;
    wait_taken(port, rx_target(port), what);
    start = cycle;
    while (!port_credits_back(port)) begin
      @(negedge clk);
      if (cycle - start > 2000) begin
        tb_error($sformatf("round %0d: port %0d never freed the %s for the stalled egress", round, port, what));
        break;
      end
    end
  endtask

  task automatic ram_round(input int round, input int source, input int length, input int field_bit);
    tlp_t victim;
    tlp_t damaged;
    tlp_t fresh[$];
    tlp_t extra;
    longint base;
    logic [31:0] word;
    int other;
    note_phase($sformatf("egress RAM round %0d: Length bit %0d of a %0d-byte write from port %0d", round, field_bit,
                         4 * length, source));
    other = (source == 0) ? NUM_PORTS - 1 : 0;

    // Reads from another port, then the write, wait in the egress buffer behind tx_ready
    tx_ready_pct[HEADER_EGRESS] = 0;
    for (int index = 0; index < RAM_READS; index++) begin
      longint unsigned address;
      address = mem_base(HEADER_EGRESS) + 'h90_0000 + 'h1000 * longint'(round) + 'h40 * longint'(index);
      send_expect(other, HEADER_EGRESS, make_mem(1'b0, address, 1, 0, 0, own_id(other, 8 + index), round));
    end
    ram_wait_freed(other, round, "reads ahead of the write");
    victim = make_mem(1'b1, mem_base(HEADER_EGRESS) + 'h94_0000 + 'h1000 * longint'(round), length, 0, 0, own_id(
                      source, 0), round);
    send(source, victim);
    ram_wait_freed(source, round, "write to corrupt");
    repeat (20) @(negedge clk);

    damaged = victim;
    word = damaged.dw[0];
    word[field_bit] = !word[field_bit];
    damaged.dw[0] = word;
    if (!egress_ram_flip(HEADER_EGRESS, victim, field_bit)) begin
      tb_error($sformatf("round %0d: the write's sop beat is not in the register file of egress %0d", round,
                         HEADER_EGRESS));
    end else if (cm_tlp_damaged(HEADER_EGRESS, victim.dw, damaged.dw, victim.ndw) != 0) begin
      tb_error($sformatf("round %0d: the model expects no such write at port %0d", round, HEADER_EGRESS));
    end
    base = tx_good[HEADER_EGRESS];
    tx_ready_pct[HEADER_EGRESS] = 100;
    wait_quiet();
    if (tx_good[HEADER_EGRESS] != base + longint'(RAM_READS)) begin
      tb_error($sformatf("round %0d: %0d TLPs left good at port %0d, where only the %0d reads may", round,
                         tx_good[HEADER_EGRESS] - base, HEADER_EGRESS, RAM_READS));
    end
    base = tx_good[HEADER_EGRESS];

    // Exactly the partner's credit from another port: every write leaves, one more waits
    for (int index = 0; index < RAM_WRITES; index++) begin
      int page;
      page = RAM_WRITES * round + index;
      fresh.push_back(make_mem(1'b1, mem_base(HEADER_EGRESS) + 'h98_0000 + 'h1000 * longint'(page),
                               MAX_PAYLOAD_DW, 0, 0, own_id(other, 1 + index), round));
      send_expect(other, HEADER_EGRESS, fresh[index]);
    end
    extra = make_mem(1'b1, mem_base(HEADER_EGRESS) + 'h9f_0000 + 'h1000 * longint'(round), MAX_PAYLOAD_DW, 0, 0, own_id(
                     other, 7), round);
    send(other, extra);
    wait_good(HEADER_EGRESS, base + longint'(RAM_WRITES), 3000, $sformatf(
              "round %0d: writes on exactly the partner's credit after the corrupted one", round));
    repeat (RAM_STALL_WAIT) @(negedge clk);
    if (arrival(HEADER_EGRESS, extra) >= 0) begin
      tb_error($sformatf("round %0d: a write left beyond the partner's credit", round));
    end
    check_arrivals("write on the partner's credit after a corrupted header");

    // The partner returns the credits of every write that left, which leaves RAM_WRITES for the next round
    partner_grant[HEADER_EGRESS][0][FC_PH] += RAM_WRITES + 1;
    partner_grant[HEADER_EGRESS][0][FC_PD] += (RAM_WRITES + 1) * MAX_PAYLOAD_DW / 4;
    wait_good(HEADER_EGRESS, base + longint'(RAM_WRITES) + 1, 2000, $sformatf(
              "round %0d: the write after a credit return", round));
    expect_arrival(HEADER_EGRESS, extra, "write after a credit return");

    // A header error contains its ingress port, which is released for the next round
    apb_write(reg_address(0, REG_CONTAIN), 1 << source);
    repeat (10) @(negedge clk);
  endtask


  task automatic test_egress_ram_header();
    tx_log_enable = 1'b1;
    // Length 128 to 384, 96 to 32 and 128 to 0 (1024 dwords)
    ram_round(0, 2, MAX_PAYLOAD_DW, 8);
    ram_round(1, NUM_PORTS - 1, 96, 6);
    ram_round(2, 2, MAX_PAYLOAD_DW, 7);
  endtask

  // M1 SLOW CUT: a stream cutting a write through to an idle port from a slow link, with a write
  // to a loaded egress accepted behind it
  // Large build: port 1 sends, port 4 loads egress 3 and port 5 has the protected slot. The small
  // build has no ports 4 and 5, so port 0 loads egress 3 and port 2 has the slot.
  localparam int CUT_STREAM = 1;
  localparam int CUT_IDLE = 2;
  localparam int CUT_EGRESS = 3;
  localparam int CUT_LOAD = (NUM_PORTS == 8) ? 4 : 0;
  localparam int CUT_NAMED = (NUM_PORTS == 8) ? 5 : 2;
  localparam int CUT_ROUNDS = 200;
  localparam int CUT_GAP = 8;  // idle cycles at the egress that count as a gap

  longint cut_gap_longest;
  longint cut_gaps;
  bit cut_watch;

  // TX idle cycles of the egress while a TLP from the loading port has been received whole and not sent
  task automatic cut_gap_monitor();
    longint left;
    longint received_base;
    int scanned;
    longint idle;
    left = 0;
    received_base = rx_tlps[CUT_LOAD];
    scanned = tx_log[CUT_EGRESS].size();
    idle = 0;
    while (cut_watch) begin
      @(negedge clk);
      while (scanned < tx_log[CUT_EGRESS].size()) begin
        if (req_id_of(tx_log[CUT_EGRESS][scanned]) == endpoint_id(CUT_LOAD)) left++;
        scanned++;
      end
      if (tx_valid[CUT_EGRESS] !== 1'b1 && rx_tlps[CUT_LOAD] - received_base > left) idle++;
      else begin
        if (idle >= longint'(CUT_GAP)) cut_gaps++;
        idle = 0;
      end
      if (idle > cut_gap_longest) cut_gap_longest = idle;
    end
  endtask

  // A write to the loaded egress, then a slow write to the idle port, 200 times with the
  // slow write's start swept over 32 cycles
  task automatic cut_rounds(input int first);
    for (int round = first; round < first + CUT_ROUNDS; round++) begin
      tlp_t loaded;
      tlp_t slow;
      longint base;
      longint unsigned offset;
      int page;
      page = round % 1024;
      offset = 'h1000 * longint'(page);
      base = tx_good[CUT_IDLE];
      loaded = make_mem(1'b1, mem_base(CUT_EGRESS) + 'hc0_0000 + offset, MAX_PAYLOAD_DW, 0, 0, own_id(CUT_STREAM, 0),
                        round % CFG_TAG_FIRST);
      slow = make_mem(1'b1, mem_base(CUT_IDLE) + 'hc0_0000 + offset, MAX_PAYLOAD_DW, 0, 0, own_id(CUT_STREAM, 1),
                      round % CFG_TAG_FIRST);
      slow.beat_gap = 1;
      slow.idle_before = round % 32;
      send_expect(CUT_STREAM, CUT_EGRESS, loaded);
      send_expect(CUT_STREAM, CUT_IDLE, slow);
      wait_taken(CUT_STREAM, rx_target(CUT_STREAM), "writes of the cutting stream");
      wait_good(CUT_IDLE, base + 1, 2000, "slow write to the idle port");
      repeat (60) @(negedge clk);
    end
    cut_wait_arrivals();
  endtask

  // The last writes to the loaded egress take their turn behind the loading port
  task automatic cut_wait_arrivals();
    longint start;
    start = cycle;
    while (cycle - start < 3000) begin
      bit all_left;
      all_left = 1'b1;
      for (int index = check_sent.size() - 2; index < check_sent.size(); index++) begin
        if (index >= 0 && arrival(check_port[index], check_sent[index]) < 0) all_left = 1'b0;
      end
      if (all_left) break;
      repeat (50) @(negedge clk);
    end
  endtask

  task automatic test_m1_slow_cut();
    int entries[NUM_PORTS][$];
    longint start;
    tx_log_enable = 1'b1;
    traffic_stop = 1'b0;
    fork
      vc0_flood(CUT_LOAD, CUT_EGRESS, 1'b1);
    join_none
    repeat (500) @(negedge clk);

    // Idle cycles at the loaded egress, for information
    note_phase("slow cut-through beside a loaded egress");
    cut_gap_longest = 0;
    cut_gaps = 0;
    cut_watch = 1'b1;
    fork
      cut_gap_monitor();
    join_none
    cut_rounds(0);
    cut_watch = 1'b0;
    $display("RESULT m1_slow_cut_idle_max_cycles=%0d at egress %0d with a TLP received and waiting", cut_gap_longest,
             CUT_EGRESS);
    $display("STAT m1_slow_cut: %0d idle times of %0d cycles or more", cut_gaps, CUT_GAP);
    check_arrivals("write of the cutting stream");

    // A protected slot on the loaded egress, its period unrelated to the rounds', so its
    // start falls at every point of the slow write's tail over the rounds
    note_phase("the same with a protected slot on the loaded egress");
    one_slot_table(CUT_NAMED, TC_FIRST, 60, 440, entries[CUT_EGRESS]);
    sched_select(CUT_EGRESS);
    // A maximum TLP at half the link rate, and the pipeline, fit in 256 ns
    sched_write(CUT_EGRESS, SCHED_GUARD, 256);
    sched_install(1 << CUT_EGRESS, entries, start);
    start_injectors(1 << CUT_EGRESS);
    wait_ns(start + 500);
    cut_rounds(CUT_ROUNDS);
    check_arrivals("write of the cutting stream near a protected slot");
    sched_results("m1_slow_cut", 50);
  endtask

  // M5 FLUSH UR: a downed egress holds reads for the UR records while the port of their
  // requester is stalled and the switch's own completion for the downed port waits
  // Port 2 goes down, port 0 sends the reads and is stalled, port 1 keeps port 0's egress
  // full, and in later rounds port 3 goes down soon after port 2 with reads of its own.
  localparam int FLUSH_DOWN = 2;
  localparam int FLUSH_REQUESTER = 0;
  localparam int FLUSH_FILLER = 1;
  localparam int FLUSH_SECOND = 3;
  localparam int FLUSH_READS = 24;
  localparam int FLUSH_BOUND = 3000;  // cycles for the requester's TX to move and the UR completions to leave

  task automatic filler_writes(input int source, input int dest);
    int count;
    count = 0;
    traffic_streams++;
    while (!traffic_stop) begin
      @(negedge clk);
      while (link_up[source] && rx_queue[source].size() < 3) begin
        int line;
        line = count % 'h1_0000;
        send(source, make_mem(1'b1, UP_MEM + 'h40 * longint'(line), 16, 0, 0, endpoint_id(source),
                              count % CFG_TAG_FIRST));
        count++;
      end
    end
    traffic_streams--;
  endtask

  // Returns 0 when the switch is stuck, so the later rounds are left out
  task automatic flush_ur_round(input int round, input int second_offset, output bit moving);
    pending_t list[$];
    pending_t entry;
    taken_t taken;
    tlp_t cause;
    tlp_t fresh;
    int mark_down;
    int scanned;
    int answered;
    longint down_cycle;
    longint resume_cycle;
    longint good_before;
    moving = 1'b1;
    note_phase($sformatf("flush round %0d, port %0d down%s", round, FLUSH_DOWN, (second_offset >= 0) ? $sformatf(
                         ", port %0d %0d cycles later", FLUSH_SECOND, second_offset) : ""));
    tx_ready_pct[FLUSH_DOWN] = 0;
    for (int index = 0; index < FLUSH_READS; index++) begin
      longint unsigned address;
      entry.source = FLUSH_REQUESTER;
      address = mem_base(FLUSH_DOWN) + 'hd0_0000 + 'h1000 * longint'(round) + 'h40 * longint'(index);
      entry.tlp = make_mem(1'b0, address, 1, 0, 0, own_id(FLUSH_REQUESTER, index), CFG_TAG_FIRST + round);
      list.push_back(entry);
    end
    send_pending(list);
    if (second_offset >= 0) begin
      for (int index = 0; index < 4; index++) begin
        send(FLUSH_SECOND, make_mem(1'b0, mem_base(FLUSH_DOWN) + 'hd8_0000 + 'h1000 * longint'(round) + 'h40 * longint'(
             index), 1, 0, 0, own_id(FLUSH_SECOND, index), CFG_TAG_FIRST + round));
      end
      wait_taken(FLUSH_SECOND, rx_target(FLUSH_SECOND), "reads of the second port");
    end
    cause = make_cfg(1'b0, 1'b0, 0, 0, 0, 'h000, own_id(FLUSH_DOWN, 0), CFG_TAG_FIRST + round, 'hf, 0);
    send(FLUSH_DOWN, cause);
    wait_taken(FLUSH_DOWN, rx_target(FLUSH_DOWN), "configuration request of the stalled port");
    tx_ready_pct[FLUSH_REQUESTER] = 0;
    repeat (100) @(negedge clk);

    taken = taken_now();
    mark_down = tx_log[FLUSH_DOWN].size();
    scanned = tx_log[FLUSH_REQUESTER].size();
    link_hold_down[FLUSH_DOWN] = 1'b1;
    wait_link(FLUSH_DOWN, LINK_DOWN);
    down_cycle = cycle;
    if (second_offset >= 0) begin
      repeat (second_offset) @(negedge clk);
      link_hold_down[FLUSH_SECOND] = 1'b1;
    end
    while (cycle - down_cycle < 40) @(negedge clk);
    link_hold_down[FLUSH_DOWN] = 1'b0;
    link_hold_down[FLUSH_SECOND] = 1'b0;
    tx_ready_pct[FLUSH_DOWN] = 100;
    while (cycle - down_cycle < 200) @(negedge clk);
    tx_ready_pct[FLUSH_REQUESTER] = 100;
    resume_cycle = cycle;

    // The requester's TX moves again and every read is completed with UR
    good_before = tx_good[FLUSH_REQUESTER];
    answered = 0;
    while (answered < FLUSH_READS && cycle - resume_cycle < longint'(FLUSH_BOUND)) begin
      @(negedge clk);
      while (scanned < tx_log[FLUSH_REQUESTER].size()) begin
        tlp_t seen;
        seen = tx_log[FLUSH_REQUESTER][scanned];
        scanned++;
        if (!seen.nullify && class_of(seen) == CLASS_CPL && cpl_status_of(seen) == CPL_UR &&
            tag_of(seen) == CFG_TAG_FIRST + round)
          answered++;
      end
    end
    $display("RESULT m5_flush_ur_round%0d_answered=%0d of %0d reads, %0d cycles after port %0d's TX resumed", round,
             answered, FLUSH_READS, cycle - resume_cycle, FLUSH_REQUESTER);
    if (tx_good[FLUSH_REQUESTER] == good_before) begin
      tb_error($sformatf("round %0d: port %0d's TX carried nothing for %0d cycles after its tx_ready returned", round,
                         FLUSH_REQUESTER, FLUSH_BOUND));
      moving = 1'b0;
    end
    if (answered < FLUSH_READS) begin
      tb_error($sformatf("round %0d: %0d of %0d flushed reads completed with UR within %0d cycles", round, answered,
                         FLUSH_READS, FLUSH_BOUND));
      moving = 1'b0;
    end
    check_flushed(FLUSH_DOWN, mark_down, taken, list, $sformatf("m5 round %0d", round));
    if (!moving) return;

    // A write to the returned port leaves once it is reported up
    if (link_state[FLUSH_DOWN] != LINK_L0) wait_link(FLUSH_DOWN, LINK_L0);
    if (link_state[FLUSH_SECOND] != LINK_L0) wait_link(FLUSH_SECOND, LINK_L0);
    settle_after_return();
    good_before = tx_good[FLUSH_DOWN];
    fresh = make_mem(1'b1, mem_base(FLUSH_DOWN) + 'hdc_0000 + 'h1000 * longint'(round), 8, 0, 0, own_id(
                     FLUSH_REQUESTER, 30), CFG_TAG_FIRST + round);
    send_expect(FLUSH_REQUESTER, FLUSH_DOWN, fresh);
    wait_good(FLUSH_DOWN, good_before + 1, 2048, $sformatf("round %0d: write to the returned port", round));
    if (tx_good[FLUSH_DOWN] == good_before) moving = 1'b0;
    check_arrivals("write to the returned port");
  endtask

  // Reads from every other port, as many as their header credits allow on both VCs, fill the stalled
  // egress of port 1, and port 1's partner sends a configuration read, before port 1 goes down
  task automatic flush_fill_round(output bit moving);
    localparam int EGRESS = 1;
    pending_t list[$];
    pending_t entry;
    tlp_t cause;
    taken_t taken;
    int mark_down;
    int scanned[NUM_PORTS];
    int answered;
    longint down_cycle;
    note_phase($sformatf("flush with the reads of every port, port %0d down", EGRESS));
    tx_ready_pct[EGRESS] = 0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      int count;
      if (source == EGRESS) continue;
      count = advertised(0, int'(FC_NPH)) + advertised(1, int'(FC_NPH));
      for (int index = 0; index < count; index++) begin
        bit on_vc1;
        int offset;
        on_vc1 = index >= advertised(0, int'(FC_NPH));
        offset = 'h1000 * source + 'h40 * index;
        entry.source = source;
        entry.tlp = make_mem(1'b0, mem_base(EGRESS) + 'ha0_0000 + longint'(offset), 1, on_vc1 ? 7 : 0, 0, own_id(
                             source, index), CFG_TAG_FIRST + 8);
        list.push_back(entry);
      end
    end
    send_pending(list);
    cause = make_cfg(1'b0, 1'b0, 0, 0, 0, 'h000, own_id(EGRESS, 0), CFG_TAG_FIRST + 9, 'hf, 0);
    send(EGRESS, cause);
    wait_taken(EGRESS, rx_target(EGRESS), "configuration request from the stalled port");
    repeat (200) @(negedge clk);

    taken = taken_now();
    mark_down = tx_log[EGRESS].size();
    for (int port = 0; port < NUM_PORTS; port++) scanned[port] = tx_log[port].size();
    down_cycle = cycle;
    link_drop(EGRESS);
    repeat (40) @(negedge clk);
    link_restore(EGRESS);
    tx_ready_pct[EGRESS] = 100;
    answered = 0;
    while (answered < list.size() && cycle - down_cycle < longint'(FLUSH_BOUND)) begin
      @(negedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        while (scanned[port] < tx_log[port].size()) begin
          tlp_t seen;
          seen = tx_log[port][scanned[port]];
          scanned[port]++;
          if (!seen.nullify && class_of(seen) == CLASS_CPL && cpl_status_of(seen) == CPL_UR &&
              tag_of(seen) == CFG_TAG_FIRST + 8)
            answered++;
        end
      end
    end
    $display("RESULT m5_flush_ur_fill_answered=%0d of %0d reads, %0d cycles after the link went down", answered,
             list.size(), cycle - down_cycle);
    moving = answered == list.size();
    if (!moving) begin
      tb_error($sformatf("m5: %0d of %0d flushed reads completed with UR within %0d cycles of the link going down",
                         answered, list.size(), FLUSH_BOUND));
    end
    check_flushed(EGRESS, mark_down, taken, list, "m5 fill");
    settle_after_return();
  endtask

  task automatic test_m5_flush_ur();
    bit moving;
    tx_log_enable = 1'b1;
    flush_fill_round(moving);
    if (!moving) return;
    traffic_stop = 1'b0;
    fork
      filler_writes(FLUSH_FILLER, FLUSH_REQUESTER);
    join_none
    repeat (300) @(negedge clk);
    flush_ur_round(0, -1, moving);
    for (int round = 1; round < 5 && moving; round++) flush_ur_round(round, 5 * (round - 1), moving);
    stop_traffic();
  endtask

  // M7 IDLE STREAM: a port that sends only to one egress while two others alternate between that
  // egress and another port
  // A stream sending one TLP at a time must see it leave within 32 maximum-size TLPs at the
  // egress's link rate. One that offers continuously must get one third of the egress, less the
  // 3 points of the wrr test, as the weights are equal, and never wait 3,000 cycles.
  localparam int IDLE_SOURCE = 1;
  localparam int IDLE_EGRESS = 3;
  localparam int STARVE_TLPS = 32;
  localparam int SHARE_WINDOW = 20000;
  localparam int SHARE_TOLERANCE_PCT = 3;
  localparam int SHARE_WAIT = 3000;

  // The two other ports and the port each alternates with
  function automatic int flooder(input int index);
    return (NUM_PORTS == 8) ? 2 + 2 * index : 2 - 2 * index;
  endfunction

  function automatic int flooder_other(input int index);
    return (NUM_PORTS == 8) ? 5 + index : 1 + index;
  endfunction

  task automatic alternate_flood(input int source, input int egress, input int other);
    int dest;
    dest = egress;
    traffic_streams++;
    while (!traffic_stop) begin
      @(negedge clk);
      while (link_up[source] && rx_queue[source].size() < 3) begin
        rx_queue[source].push_back(vc0_tlp(source, dest, 1'b1));
        if (other >= 0) dest = (dest == egress) ? other : egress;
      end
    end
    traffic_streams--;
  endtask

  task automatic start_flooders(input bit alternate);
    traffic_stop = 1'b0;
    for (int index = 0; index < 2; index++) begin
      fork
        automatic int source = flooder(index);
        automatic int other = alternate ? flooder_other(index) : -1;
        alternate_flood(source, IDLE_EGRESS, other);
      join_none
    end
  endtask

  task automatic idle_stream_rounds(input int rounds, input string name);
    int bound;
    int worst;
    bound = STARVE_TLPS * (1000 * (4 * (4 + MAX_PAYLOAD_DW) + FRAME_BYTES) / LINK_MILLIBYTES);
    worst = 0;
    for (int round = 0; round < rounds; round++) begin
      tlp_t tlp;
      int scanned;
      int found;
      longint start;
      int latency;
      repeat (rnd_range(TEST_STREAM, 20, 200)) @(negedge clk);
      tlp = make_mem(1'b1, mem_base(IDLE_EGRESS) + 'hb0_0000 + 'h100 * longint'(round), 32, 0, 0, own_id(IDLE_SOURCE,
                     round % 64), round);
      scanned = tx_log[IDLE_EGRESS].size();
      send(IDLE_SOURCE, tlp);
      wait_taken(IDLE_SOURCE, rx_target(IDLE_SOURCE), "TLP of the idle stream");
      start = rx_last_sop[IDLE_SOURCE];
      found = -1;
      while (found < 0 && cycle - start <= longint'(4 * bound)) begin
        @(negedge clk);
        while (found < 0 && scanned < tx_log[IDLE_EGRESS].size()) begin
          if (same_tlp(tx_log[IDLE_EGRESS][scanned], tlp)) found = scanned;
          scanned++;
        end
      end
      if (found < 0) begin
        tb_error($sformatf("%s round %0d: the idle stream's TLP has not left after %0d cycles (starved)", name, round,
                           4 * bound));
        worst = int'(cycle - start);
        break;
      end
      latency = int'(tx_log[IDLE_EGRESS][found].eop_cycle - start);
      if (latency > worst) worst = latency;
      if (latency > bound) begin
        tb_error($sformatf("%s round %0d: the idle stream's TLP left %0d cycles after its first beat, bound %0d", name,
                           round, latency, bound));
      end
    end
    $display("RESULT %s_max_cycles=%0d bound=%0d", name, worst, bound);
  endtask

  // Byte shares of the egress by ingress while the stream offers continuously
  task automatic idle_stream_share();
    longint bytes[3];
    longint total;
    longint last_sop;
    longint longest_wait;
    int sources[3];
    int scanned;
    sources = '{IDLE_SOURCE, flooder(0), flooder(1)};
    fork
      vc0_flood(IDLE_SOURCE, IDLE_EGRESS, 1'b1);
    join_none
    repeat (2000) @(negedge clk);
    for (int k = 0; k < 3; k++) bytes[k] = 0;
    total = 0;
    scanned = tx_log[IDLE_EGRESS].size();
    last_sop = cycle;
    longest_wait = 0;
    repeat (SHARE_WINDOW) begin
      @(negedge clk);
      while (scanned < tx_log[IDLE_EGRESS].size()) begin
        tlp_t seen;
        seen = tx_log[IDLE_EGRESS][scanned];
        scanned++;
        if (seen.nullify) continue;
        for (int k = 0; k < 3; k++) begin
          if (req_id_of(seen) == endpoint_id(sources[k])) begin
            bytes[k] += longint'(4 * seen.ndw);
            total += longint'(4 * seen.ndw);
          end
        end
        if (req_id_of(seen) == endpoint_id(IDLE_SOURCE)) last_sop = seen.sop_cycle;
      end
      if (cycle - last_sop > longest_wait) longest_wait = cycle - last_sop;
    end
    for (int k = 0; k < 3; k++) begin
      $display("RESULT m7_idle_stream_share_pct=%0.1f ingress=%0d", (total == 0) ? 0.0 : 100.0 * real'(bytes[k]) /
               real'(total), sources[k]);
    end
    $display("RESULT m7_idle_stream_longest_wait=%0d cycles between TLPs of ingress %0d", longest_wait, IDLE_SOURCE);
    if (total == 0 || 100.0 * real'(bytes[0]) / real'(total) < 100.0 / 3.0 - SHARE_TOLERANCE_PCT) begin
      tb_error($sformatf("m7: ingress %0d has %0.1f %% of egress %0d, equal weights give 33.3 %% (tolerance %0d)",
                         IDLE_SOURCE, (total == 0) ? 0.0 : 100.0 * real'(bytes[0]) / real'(total), IDLE_EGRESS,
                         SHARE_TOLERANCE_PCT));
    end
    if (longest_wait > longint'(SHARE_WAIT)) begin
      tb_error($sformatf("m7: ingress %0d offered continuously and had no TLP leave egress %0d for %0d cycles",
                         IDLE_SOURCE, IDLE_EGRESS, longest_wait));
    end
  endtask

  task automatic test_m7_idle_stream();
    tx_log_enable = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      case (phase)
        0: note_phase("two ports flood the egress, one TLP at a time from the stream");
        1: note_phase("two ports alternate between the egress and another, one TLP at a time from the stream");
        default: note_phase("two ports alternate, the stream offers continuously");
      endcase
      start_flooders(phase != 0);
      repeat (1000) @(negedge clk);
      case (phase)
        0: idle_stream_rounds(24, "m7_idle_stream_flood");
        1: idle_stream_rounds(24, "m7_idle_stream_alternate");
        default: idle_stream_share();
      endcase
      stop_traffic();
      wait_quiet();
      for (int port = 0; port < NUM_PORTS; port++) tx_log[port].delete();
    end
  endtask

  // M8 SPREAD: one ingress sends to every idle egress in turn, or to one
  // The egresses together must carry 90 % of what port 0's pins can offer, which is its link
  // rate, or one TLP a beat where a TLP takes less link time than its beats.
  localparam int SPREAD_WINDOW = 20000;
  localparam real SPREAD_TARGET_PCT = 90.0;

  // kind 0: 64-byte writes, 1: one-dword reads
  task automatic spread_phase(input int kind, input bit spread, input string name);
    longint bytes_start;
    longint offered_start;
    longint start;
    longint bytes;
    int dest;
    int count;
    int tlp_dw;
    int pin_millibytes;
    real carried;
    dest = 0;
    count = 0;
    bytes_start = 0;
    for (int port = 1; port < NUM_PORTS; port++) bytes_start += tx_link_bytes[port];
    offered_start = rx_link_bytes[0];
    start = cycle;
    while (cycle - start < longint'(SPREAD_WINDOW)) begin
      @(negedge clk);
      while (rx_queue[0].size() < 4) begin
        longint unsigned address;
        int line;
        if (spread || dest == 0) dest = (dest % 3) + 1;
        line = count % 'h1_0000;
        address = mem_base(dest) + 'he0_0000 + 'h40 * longint'(line);
        if (kind == 0) send(0, make_mem(1'b1, address, 16, 0, 0, own_id(0, 0), count % CFG_TAG_FIRST));
        else send(0, make_mem(1'b0, address, 1, 0, 0, own_id(0, 0), count % CFG_TAG_FIRST));
        count++;
      end
    end
    bytes = -bytes_start;
    for (int port = 1; port < NUM_PORTS; port++) bytes += tx_link_bytes[port];
    tlp_dw = (kind == 0) ? 3 + 16 : 3;
    pin_millibytes = 1000 * (4 * tlp_dw + FRAME_BYTES) / ((tlp_dw + BEAT_DW - 1) / BEAT_DW);
    if (pin_millibytes > LINK_MILLIBYTES) pin_millibytes = LINK_MILLIBYTES;
    carried = 100.0 * real'(bytes) * 1000.0 / (real'(SPREAD_WINDOW) * pin_millibytes);
    $display("RESULT %s_pct=%0.1f of port 0's link, counted with 8 bytes a TLP, offered %0.1f", name,
             100.0 * real'(bytes) * 1000.0 / (real'(SPREAD_WINDOW) * LINK_MILLIBYTES),
             100.0 * real'(rx_link_bytes[0] - offered_start) * 1000.0 / (real'(SPREAD_WINDOW) * LINK_MILLIBYTES));
    $display("RESULT %s_pin_pct=%0.1f of what port 0's pins can offer (%0.2f bytes a cycle)", name, carried,
             real'(pin_millibytes) / 1000.0);
    if (carried < SPREAD_TARGET_PCT) begin
      tb_error($sformatf("%s: the egresses carried %0.1f %% of what port 0 can offer, target %0.0f %%", name, carried,
                         SPREAD_TARGET_PCT));
    end
    wait_quiet();
  endtask

  // The same writes to one egress give the rate that spreading is compared with
  task automatic test_m8_spread();
    spread_phase(0, 1'b1, "m8_spread_writes64");
    spread_phase(0, 1'b0, "m8_single_writes64");
    spread_phase(1, 1'b1, "m8_spread_reads");
  endtask

  // Partner credits and the watchdog of these tests, taken before the bring-up
  function automatic void setup_match_test();
    case (test_name)
      // Data credit binds, as a flipped Length changes only the data credits
      "egress_ram_header": begin
        partner_credit[HEADER_EGRESS][0][FC_PD] = RAM_WRITES * MAX_PAYLOAD_DW / 4;
        credit_hold[HEADER_EGRESS] = 1'b1;
      end
      "m1_slow_cut": setup_sched_test();
      "m8_spread": begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int kind = 0; kind < NUM_FC_TYPES; kind++) partner_infinite[port][0][kind] = 1'b1;
        end
      end
      default: ;
    endcase
    // A hang ends in the watchdog
    if (test_name inside {"egress_ram_header", "m1_slow_cut", "m5_flush_ur", "m7_idle_stream", "m8_spread"} &&
        !$test$plusargs("MAX_CYCLES"))
      max_cycles = 400000;
  endfunction
