// Egress buffer corruption and matching tests, included in tb_tests after the schedule and flush tests.

  // EGRESS BUFFER RAM
  // Every beat in the egress buffer's register file is one word of control bits, lane parity
  // and data, spread over 64-bit macro columns. The small build has two rows of 64 words.
  localparam string EGRESS_RAM = "tb_top.u_dut.g_port[%0d].u_tx.u_buffer.u_ram.g_macro.g_row[%0d].g_column[%0d].g_deep.u_macro.words";
  localparam int EGRESS_RAM_ROWS = (BEAT_DW == 4) ? 2 : 1;
  localparam int EGRESS_MACRO_WORDS = 64;
  localparam int EGRESS_SOP_BIT = 3;
  localparam int EGRESS_DATA_LSB = 4 + 2 * BEAT_DW;  // after the control bits, dword enables and lane parity
  localparam int EGRESS_COLUMNS = (EGRESS_DATA_LSB + 32 * BEAT_DW + 63) / 64;
  localparam int REG_CONTAIN = 'h1a0;

  import "DPI-C" function longint tb_ram_read(
    input string name,
    input int index,
    input int lane
  );
  import "DPI-C" function int tb_ram_flip(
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
        value = tb_ram_read($sformatf(EGRESS_RAM, egress, address / EGRESS_MACRO_WORDS, column),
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
    return tb_ram_flip($sformatf(EGRESS_RAM, egress, address / EGRESS_MACRO_WORDS, position / 64),
                       address % EGRESS_MACRO_WORDS, position % 64) == 0;
  endfunction

  // EGRESS RAM HEADER: a buffered write's Length flipped in the egress buffer RAM (review DR15)
  // The egress partner's data credits are fixed at exactly what the test sends, so a give-back
  // larger than the dropped TLP consumed overruns the partner, and a smaller one stalls.
  localparam int RAM_EGRESS = 1;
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
    tx_ready_pct[RAM_EGRESS] = 0;
    for (int index = 0; index < RAM_READS; index++) begin
      send_expect(other, RAM_EGRESS, make_mem(1'b0, mem_base(RAM_EGRESS) + 'h90_0000 + 'h1000 * round + 'h40 * index, 1,
                                             0, 0, own_id(other, 8 + index), round));
    end
    ram_wait_freed(other, round, "reads ahead of the write");
    victim = make_mem(1'b1, mem_base(RAM_EGRESS) + 'h94_0000 + 'h1000 * round, length, 0, 0, own_id(source, 0), round);
    send(source, victim);
    ram_wait_freed(source, round, "write to corrupt");
    repeat (20) @(negedge clk);

    damaged = victim;
    word = damaged.dw[0];
    word[field_bit] = !word[field_bit];
    damaged.dw[0] = word;
    if (!egress_ram_flip(RAM_EGRESS, victim, field_bit)) begin
      tb_error($sformatf("round %0d: the write's sop beat is not in the register file of egress %0d", round,
                         RAM_EGRESS));
    end else if (cm_tlp_damaged(RAM_EGRESS, victim.dw, damaged.dw, victim.ndw) != 0) begin
      tb_error($sformatf("round %0d: the model expects no such write at port %0d", round, RAM_EGRESS));
    end
    base = tx_good[RAM_EGRESS];
    tx_ready_pct[RAM_EGRESS] = 100;
    wait_quiet();
    if (tx_good[RAM_EGRESS] != base + RAM_READS) begin
      tb_error($sformatf("round %0d: %0d TLPs left good at port %0d, the %0d reads must and the corrupted write must not",
                         round, tx_good[RAM_EGRESS] - base, RAM_EGRESS, RAM_READS));
    end
    base = tx_good[RAM_EGRESS];

    // Exactly the partner's credit from another port: every write leaves, one more waits
    for (int index = 0; index < RAM_WRITES; index++) begin
      fresh.push_back(make_mem(1'b1, mem_base(RAM_EGRESS) + 'h98_0000 + 'h1000 * (RAM_WRITES * round + index),
                               MAX_PAYLOAD_DW, 0, 0, own_id(other, 1 + index), round));
      send_expect(other, RAM_EGRESS, fresh[index]);
    end
    extra = make_mem(1'b1, mem_base(RAM_EGRESS) + 'h9f_0000 + 'h1000 * round, MAX_PAYLOAD_DW, 0, 0, own_id(other, 7),
                     round);
    send(other, extra);
    wait_good(RAM_EGRESS, base + RAM_WRITES, 3000, $sformatf(
              "round %0d: writes on exactly the partner's credit after the corrupted one", round));
    repeat (RAM_STALL_WAIT) @(negedge clk);
    if (arrival(RAM_EGRESS, extra) >= 0) tb_error($sformatf("round %0d: a write left beyond the partner's credit", round));
    check_arrivals("write on the partner's credit after a corrupted header");

    // The partner returns the credits of every write that left, which leaves RAM_WRITES for the next round
    partner_grant[RAM_EGRESS][0][FC_PH] += RAM_WRITES + 1;
    partner_grant[RAM_EGRESS][0][FC_PD] += (RAM_WRITES + 1) * MAX_PAYLOAD_DW / 4;
    wait_good(RAM_EGRESS, base + RAM_WRITES + 1, 2000, $sformatf("round %0d: the write after a credit return", round));
    expect_arrival(RAM_EGRESS, extra, "write after a credit return");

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

  // M1 SLOW CUT: VC0 writes cut through from a slow ingress, behind and ahead of fast ones, near protected slots
  localparam int SLOW_BEAT_GAP = 2;  // idle cycles after each beat of the slow ingress

  task automatic slow_flood(input int source, input int dest, input int gap);
    traffic_streams++;
    while (!traffic_stop) begin
      @(negedge clk);
      while (link_up[source] && rx_queue[source].size() < 3) begin
        tlp_t tlp;
        tlp = vc0_tlp(source, dest, 1'b1);
        tlp.beat_gap = gap;
        rx_queue[source].push_back(tlp);
      end
    end
    traffic_streams--;
  endtask

  task automatic test_m1_slow_cut();
    localparam int EGRESS = 1;
    localparam int SLOW = 2;
    localparam int NAMED = 3;
    localparam int FAST = 0;
    int entries[NUM_PORTS][$];
    longint start;
    longint near_before;
    // The gap leaves about 180 ns in which a TLP whose tail is not stored may be granted
    one_slot_table(NAMED, TC_FIRST, 60, 440, entries[EGRESS]);
    traffic_stop = 1'b0;
    fork
      slow_flood(SLOW, EGRESS, SLOW_BEAT_GAP);
      vc0_flood(FAST, EGRESS, 1'b1);
    join_none
    // A maximum TLP at a third of the link rate, and the pipeline, fit in 256 ns
    sched_select(EGRESS);
    sched_write(EGRESS, SCHED_GUARD, 256);
    sched_install(1 << EGRESS, entries, start);
    start_injectors(1 << EGRESS);
    near_before = cm_sched_stat(SCHED_NEAR_SLOT);
    wait_ns(start + 200000);
    $display("RESULT m1_slow_cut_near_slot=%0d VC0 TLPs ended within 100 ns of a protected slot",
             cm_sched_stat(SCHED_NEAR_SLOT) - near_before);
    sched_results("m1_slow_cut", 300);
  endtask

  // M5 FLUSH UR: a downed egress holding more reads than the UR records, with the switch's
  // own completion for that port queued behind them
  localparam int M5_BOUND = 3000;  // cycles from the link going down to the last UR completion

  task automatic test_m5_flush_ur();
    localparam int EGRESS = 1;
    pending_t list[$];
    pending_t entry;
    tlp_t cause;
    taken_t taken;
    int mark_down;
    int scanned[NUM_PORTS];
    int answered;
    longint down_cycle;
    longint last_answer;
    tx_log_enable = 1'b1;
    tx_ready_pct[EGRESS] = 0;

    // As many reads from every other port as its header credits allow on both VCs
    for (int source = 0; source < NUM_PORTS; source++) begin
      int count;
      if (source == EGRESS) continue;
      count = advertised(0, int'(FC_NPH)) + advertised(1, int'(FC_NPH));
      for (int index = 0; index < count; index++) begin
        bit on_vc1;
        on_vc1 = index >= advertised(0, int'(FC_NPH));
        entry.source = source;
        entry.tlp = make_mem(1'b0, mem_base(EGRESS) + 'ha0_0000 + 'h1000 * source + 'h40 * index, 1, on_vc1 ? 7 : 0,
                             0, own_id(source, index), CFG_TAG_FIRST);
        list.push_back(entry);
      end
    end
    send_pending(list);

    // A configuration request from the egress's own link, which the switch completes with UR
    cause = make_cfg(1'b0, 1'b0, 0, 0, 0, 'h000, own_id(EGRESS, 0), CFG_TAG_FIRST + 1, 'hf, 0);
    send(EGRESS, cause);
    wait_taken(EGRESS, rx_target(EGRESS), "configuration request from the stalled port");
    repeat (200) @(negedge clk);

    note_phase($sformatf("link of port %0d down with %0d reads for it", EGRESS, list.size()));
    taken = taken_now();
    mark_down = tx_log[EGRESS].size();
    for (int port = 0; port < NUM_PORTS; port++) scanned[port] = tx_log[port].size();
    down_cycle = cycle;
    link_drop(EGRESS);
    repeat (40) @(negedge clk);
    link_restore(EGRESS);
    tx_ready_pct[EGRESS] = 100;

    // Count the UR completions of the reads as they leave
    answered = 0;
    last_answer = down_cycle;
    while (answered < list.size() && cycle - down_cycle < M5_BOUND) begin
      @(negedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        while (scanned[port] < tx_log[port].size()) begin
          tlp_t seen;
          seen = tx_log[port][scanned[port]];
          scanned[port]++;
          if (!seen.nullify && class_of(seen) == CLASS_CPL && cpl_status_of(seen) == CPL_UR &&
              tag_of(seen) == CFG_TAG_FIRST) begin
            answered++;
            last_answer = cycle;
          end
        end
      end
    end
    $display("RESULT m5_flush_ur_answered=%0d of %0d reads, the last %0d cycles after the link went down", answered,
             list.size(), last_answer - down_cycle);
    if (answered < list.size()) begin
      tb_error($sformatf("m5: %0d of %0d flushed reads completed with UR within %0d cycles of the link going down",
                         answered, list.size(), M5_BOUND));
    end
    check_flushed(EGRESS, mark_down, taken, list, "m5 flush");
  endtask

  // M7 IDLE STREAM: a port that sends only to one egress, one TLP at a time, while other ports flood it
  // A fair round robin serves the port within a few maximum-size TLPs on the egress, and the
  // bound allows 32 of them at the egress link's rate.
  localparam int STARVE_TLPS = 32;

  // An ingress that floods the egress, or alternates between it and another port
  task automatic alternate_flood(input int source, input int egress, input int avoid, input bit alternate);
    int dest;
    dest = egress;
    traffic_streams++;
    while (!traffic_stop) begin
      @(negedge clk);
      while (link_up[source] && rx_queue[source].size() < 3) begin
        rx_queue[source].push_back(vc0_tlp(source, dest, 1'b1));
        if (alternate) begin
          if (dest != egress) dest = egress;
          else begin
            dest = source;
            do dest = (dest + 1) % NUM_PORTS; while (dest == source || dest == egress || dest == avoid);
          end
        end
      end
    end
    traffic_streams--;
  endtask

  task automatic idle_stream_rounds(input int source, input int egress, input int rounds, input string name);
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
      tlp = make_mem(1'b1, mem_base(egress) + 'hb0_0000 + 'h100 * round, 32, 0, 0, own_id(source, round % 64), round);
      scanned = tx_log[egress].size();
      send(source, tlp);
      wait_taken(source, rx_target(source), "TLP of the idle stream");
      start = rx_last_sop[source];
      found = -1;
      while (found < 0 && cycle - start <= 4 * bound) begin
        @(negedge clk);
        while (found < 0 && scanned < tx_log[egress].size()) begin
          if (same_tlp(tx_log[egress][scanned], tlp)) found = scanned;
          scanned++;
        end
      end
      if (found < 0) begin
        tb_error($sformatf("%s round %0d: the idle stream's TLP has not left after %0d cycles (starved)", name, round,
                           4 * bound));
        break;
      end
      latency = int'(tx_log[egress][found].eop_cycle - start);
      if (latency > worst) worst = latency;
      if (latency > bound) begin
        tb_error($sformatf("%s round %0d: the idle stream's TLP left %0d cycles after its first beat, bound %0d", name,
                           round, latency, bound));
      end
    end
    $display("RESULT %s_max_cycles=%0d bound=%0d", name, worst, bound);
  endtask

  task automatic test_m7_idle_stream();
    localparam int EGRESS = 1;
    localparam int IDLE = 2;
    tx_log_enable = 1'b1;
    for (int phase = 0; phase < 2; phase++) begin
      note_phase(phase == 0 ? "other ports flood the egress" : "other ports alternate between the egress and others");
      traffic_stop = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port == EGRESS || port == IDLE) continue;
        fork
          automatic int flooder = port;
          automatic bit alternate = phase == 1;
          alternate_flood(flooder, EGRESS, IDLE, alternate);
        join_none
      end
      repeat (1000) @(negedge clk);
      idle_stream_rounds(IDLE, EGRESS, 24, phase == 0 ? "m7_idle_stream_flood" : "m7_idle_stream_alternate");
      stop_traffic();
      wait_quiet();
      for (int port = 0; port < NUM_PORTS; port++) tx_log[port].delete();
    end
  endtask

  // M8 SPREAD: one ingress sends to every idle egress in turn, or to one; its rate is for information
  task automatic spread_phase(input int source, input int mix, input bit spread, input int window, input string name);
    longint bytes_start;
    longint offered_start;
    longint start;
    longint bytes;
    int dest;
    int count;
    dest = source;
    count = 0;
    bytes_start = 0;
    for (int port = 0; port < NUM_PORTS; port++) bytes_start += tx_link_bytes[port];
    offered_start = rx_link_bytes[source];
    start = cycle;
    while (cycle - start < longint'(window)) begin
      @(negedge clk);
      while (rx_queue[source].size() < 4) begin
        tlp_t tlp;
        longint unsigned address;
        if (spread || dest == source) begin
          do dest = (dest + 1) % NUM_PORTS; while (dest == source);
        end
        address = pick_addr(rng_state[TEST_STREAM], dest, 0, 512);
        address[8:0] = 0;
        case (mix == 0 ? 0 : count % 3)
          0: tlp = make_mem(1'b1, address, (mix == 0) ? MAX_PAYLOAD_DW : 4, 0, 0, own_id(source, 0), count % 64);
          1: tlp = make_mem(1'b0, address, 16, 0, 0, own_id(source, 0), count % 64);
          default: tlp = make_mem(1'b1, address, 1, 0, 0, own_id(source, 0), count % 64);
        endcase
        send(source, tlp);
        count++;
      end
    end
    bytes = -bytes_start;
    for (int port = 0; port < NUM_PORTS; port++) bytes += tx_link_bytes[port];
    $display("RESULT %s_pct=%0.1f of ingress %0d's link, offered %0.1f", name,
             100.0 * real'(bytes) * 1000.0 / (real'(window) * LINK_MILLIBYTES), source,
             100.0 * real'(rx_link_bytes[source] - offered_start) * 1000.0 / (real'(window) * LINK_MILLIBYTES));
    wait_quiet();
  endtask

  // The same short TLPs to a single egress give the rate that spreading is compared with
  task automatic test_m8_spread();
    spread_phase(0, 0, 1'b1, 8000, "m8_spread_writes");
    spread_phase(0, 1, 1'b1, 8000, "m8_spread_short");
    spread_phase(0, 1, 1'b0, 8000, "m8_single_short");
    spread_phase(NUM_PORTS - 1, 1, 1'b1, 8000, "m8_spread_short_downstream");
  endtask

  // Partner credits and the watchdog of these tests, taken before the bring-up
  function automatic void setup_match_test();
    case (test_name)
      // Data credit binds, as a flipped Length changes only the data credits
      "egress_ram_header": begin
        partner_credit[RAM_EGRESS][0][FC_PD] = RAM_WRITES * MAX_PAYLOAD_DW / 4;
        credit_hold[RAM_EGRESS] = 1'b1;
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
