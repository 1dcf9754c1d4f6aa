// Time-aware schedule tests, included inside module tb_tests.

  // SCHEDULE REGISTERS IN FUNCTION 0
  localparam int SCHED_SELECT = 'h158;
  localparam int SCHED_ENABLE = 'h15c;
  localparam int SCHED_STATUS = 'h160;
  localparam int SCHED_INDEX = 'h164;
  localparam int SCHED_DATA = 'h168;
  localparam int SCHED_COUNT = 'h16c;
  localparam int SCHED_COMMIT = 'h170;
  localparam int SCHED_START_HIGH = 'h174;
  localparam int SCHED_CANCEL = 'h178;
  localparam int SCHED_LINK_RATE = 'h17c;
  localparam int SCHED_WEIGHTS = 'h180;
  localparam int SCHED_MIN_LEAD = 'h188;
  localparam int SCHED_MIN_SLOT = 'h18c;
  localparam int SCHED_GUARD = 'h190;
  localparam int SCHED_INT_STATUS = 'h194;
  localparam int SCHED_INT_ENABLE = 'h198;

  localparam int STATUS_REJECTED = 'h100;
  localparam int STATUS_REFUSED = 'h200;
  localparam int MIN_LEAD_RESET = 'h2000;

  // STIMULUS CONSTANTS
  localparam int TC_FIRST = 6;  // TCs of the protected slots, both on VC1
  localparam int TC_SECOND = 7;
  localparam int SLOT_NS = 100;
  localparam int GAP_NS = 150;
  localparam longint LEAD_NS = 250;  // a VC1 TLP is queued this long before its slot
  localparam longint COMMIT_LEAD_NS = 12000;
  localparam int WRR_TOLERANCE_PCT = 3;
  localparam int JITTER_TARGET = 8;  // cycles

  int sched_selected;
  bit sched_stop;
  int sched_streams;
  longint vc1_sent;

  // Tables the test has committed, as stimulus: the slots the injectors aim at
  longint plan_start[NUM_PORTS][$];
  int plan_first[NUM_PORTS][$];
  int plan_count[NUM_PORTS][$];
  int plan_pool[$];
  int vc1_length[NUM_PORTS];  // payload dwords of the injected VC1 TLPs, 0 for random

  // REGISTER ACCESS
  function automatic int slot_entry(input int ingress_mask, input int tc_mask, input int length_ns);
    return {16'(length_ns), 8'(tc_mask), 8'(ingress_mask)};
  endfunction

  function automatic bit per_egress(input int offset);
    return offset >= SCHED_ENABLE && offset <= SCHED_GUARD;
  endfunction

  task automatic sched_select(input int egress);
    if (sched_selected != egress) begin
      apb_write(reg_address(0, SCHED_SELECT), egress);
      sched_selected = egress;
    end
  endtask

  task automatic sched_write(input int egress, input int offset, input int value, input int strobe = 'hf);
    if (per_egress(offset)) sched_select(egress);
    apb_write(reg_address(0, offset), value, strobe);
  endtask

  // The model checks the value as the access completes
  task automatic sched_read(input int egress, input int offset, output int value);
    int id;
    if (per_egress(offset)) sched_select(egress);
    id = apb_submit(1'b0, reg_address(0, offset), 0, 0, 0);
    while (apb_completed < id) @(negedge clk);
    value = apb_values[id];
    apb_values.delete(id);
  endtask

  task automatic sched_check(input int egress, input int offset);
    int value;
    sched_read(egress, offset, value);
  endtask

  task automatic sched_load(input int egress, input int entries[$]);
    sched_write(egress, SCHED_INDEX, 0);
    foreach (entries[index]) sched_write(egress, SCHED_DATA, entries[index]);
    sched_write(egress, SCHED_COUNT, entries.size());
  endtask

  function automatic longint ptp_now();
    return cm_sched_ptp(cycle);
  endfunction

  // Writes COMMIT with the setup phase in a known cycle, so the start is
  // exactly lead after the write time. Returns that start.
  task automatic sched_commit_lead(input int egress, input longint lead, output longint start);
    longint setup;
    int id;
    sched_select(egress);
    setup = cycle + 8;
    start = cm_sched_ptp(setup - 1) + lead;
    id = apb_submit(1'b1, reg_address(0, SCHED_COMMIT), int'(start[31:0]), 'hf, setup);
    apb_sync(id);
  endtask

  task automatic sched_commit_at(input int egress, input longint start);
    sched_write(egress, SCHED_COMMIT, int'(start[31:0]));
  endtask

  // PLAN OF COMMITTED TABLES
  // A table committed for start replaces every planned one from that start on.
  function automatic void plan_table(input int egress, input longint start, input int entries[$]);
    while (plan_start[egress].size() != 0 && plan_start[egress][$] >= start) begin
      void'(plan_start[egress].pop_back());
      void'(plan_first[egress].pop_back());
      void'(plan_count[egress].pop_back());
    end
    plan_start[egress].push_back(start);
    plan_first[egress].push_back(plan_pool.size());
    plan_count[egress].push_back(entries.size());
    foreach (entries[index]) plan_pool.push_back(entries[index]);
  endfunction

  // Start of the first protected slot at or after after_ns, -1 for none within 200 us
  function automatic longint next_slot(input int egress, input longint after_ns, output int entry);
    entry = 0;
    for (int table_index = 0; table_index < plan_start[egress].size(); table_index++) begin
      longint start;
      longint cut;
      longint length;
      longint time_ns;
      int first;
      int count;
      start = plan_start[egress][table_index];
      cut = (table_index + 1 < plan_start[egress].size()) ? plan_start[egress][table_index+1] : after_ns + 200000;
      first = plan_first[egress][table_index];
      count = plan_count[egress][table_index];
      if (cut <= after_ns) continue;
      length = 0;
      for (int k = 0; k < count; k++) length += longint'(plan_pool[first+k] >>> 16) & 'hffff;
      if (length == 0) continue;
      time_ns = start;
      if (after_ns > start) time_ns = start + ((after_ns - start) / length) * length;
      while (time_ns < cut) begin
        for (int k = 0; k < count && time_ns < cut; k++) begin
          int value;
          value = plan_pool[first+k];
          if (time_ns >= after_ns && value[7:0] != 0 && value[15:8] != 0) begin
            entry = value;
            return time_ns;
          end
          time_ns += longint'(value >>> 16) & 'hffff;
        end
      end
    end
    return -1;
  endfunction

  function automatic int lowest_bit(input int mask);
    for (int bit_index = 0; bit_index < 32; bit_index++) if (mask[bit_index]) return bit_index;
    return -1;
  endfunction

  // TRAFFIC
  function automatic tlp_t vc0_tlp(input int source, input int dest, input bit writes_only);
    tlp_t tlp;
    logic [31:0] word;
    longint unsigned address;
    if (writes_only) begin
      address = pick_addr(rng_state[TEST_STREAM], dest, 0, 512);
      address[8:0] = 0;
      return make_mem(1'b1, address, MAX_PAYLOAD_DW, 0, 0, endpoint_id(source), pick_tag(rng_state[TEST_STREAM]));
    end
    tlp = random_tlp(rng_state[TEST_STREAM], source, dest, MIX_THROUGHPUT);
    word = tlp.dw[0];
    word[22] = 1'b0;  // TC 0 to 3, all on VC0
    tlp.dw[0] = word;
    return tlp;
  endfunction

  // Keeps a source's queue topped up with VC0 TLPs until traffic_stop; dest -1 draws one per TLP
  task automatic vc0_flood(input int source, input int dest, input bit writes_only, input int depth = 3);
    traffic_streams++;
    while (!traffic_stop) begin
      @(negedge clk);
      while (link_up[source] && rx_queue[source].size() < depth) begin
        int target;
        target = (dest >= 0) ? dest : pick_dest(rng_state[TEST_STREAM], source);
        rx_queue[source].push_back(vc0_tlp(source, target, writes_only));
      end
    end
    traffic_streams--;
  endtask

  function automatic tlp_t vc1_tlp(input int source, input int dest, input int tc, input int length);
    longint unsigned address;
    address = pick_addr(rng_state[TEST_STREAM], dest, 0, 4 * length);
    return make_mem(1'b1, address, length, tc, 0, endpoint_id(source), pick_tag(rng_state[TEST_STREAM]));
  endfunction

  // Queues one VC1 TLP for every protected slot of the egress's plan, LEAD_NS
  // before the slot, ahead of the VC0 TLPs waiting at the link partner, as a
  // partner that serves VC1 first would.
  task automatic vc1_injector(input int egress);
    longint after;
    sched_streams++;
    after = ptp_now() + LEAD_NS;
    while (!sched_stop) begin
      int entry;
      longint slot;
      slot = next_slot(egress, after, entry);
      if (slot < 0) begin
        repeat (50) @(negedge clk);
        after = ptp_now() + LEAD_NS;
        continue;
      end
      while (cycle < cm_sched_cycle_at(slot - LEAD_NS) && !sched_stop) @(negedge clk);
      if (sched_stop) break;
      // a later commit may have moved the slot
      if (next_slot(egress, after, entry) == slot) begin
        int source;
        int tc;
        int length;
        source = lowest_bit(entry & 'hff & ~(1 << egress));
        tc = lowest_bit((entry >> 8) & 'hff & {24'h0, tc_vc1});
        length = (vc1_length[egress] > 0) ? vc1_length[egress] : rnd_range(TEST_STREAM, 1, 64);
        if (source >= 0 && source < NUM_PORTS && tc >= 0 && link_up[source]) begin
          rx_queue[source].push_front(vc1_tlp(source, egress, tc, length));
          vc1_sent++;
        end
        after = slot + 1;
      end
      if (after < ptp_now() + LEAD_NS) after = ptp_now() + LEAD_NS;
    end
    sched_streams--;
  endtask

  task automatic start_injectors(input bit [NUM_PORTS-1:0] egresses);
    sched_stop = 1'b0;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      if (egresses[egress]) begin
        fork
          automatic int target = egress;
          vc1_injector(target);
        join_none
      end
    end
  endtask

  task automatic stop_all();
    sched_stop = 1'b1;
    while (sched_streams != 0) @(negedge clk);
    stop_traffic();
  endtask

  task automatic wait_ns(input longint until_ns);
    while (ptp_now() < until_ns) @(negedge clk);
  endtask

  // RESULTS
  // Every schedule test needs VC1 TLPs checked in their slots, or it checked nothing.
  task automatic sched_results(input string name, input longint needed);
    stop_all();
    drain();
    $display("RESULT %s_jitter_max_cycles=%0d over %0d VC1 TLPs in their slots (%0d queued)", name,
             cm_sched_stat(SCHED_JITTER_MAX), cm_sched_stat(SCHED_IN_SLOT), vc1_sent);
    $display("STAT %s: above target %0d, missed slots %0d, outside slots %0d, protected slots overlapped %0d", name,
             cm_sched_stat(SCHED_JITTER_OVER), cm_sched_stat(SCHED_MISSED), cm_sched_stat(SCHED_OUTSIDE),
             cm_sched_stat(SCHED_INTRUDED));
    $display("STAT %s: other TLPs ending within 100 ns of a protected slot %0d, on the pins at a table start %0d",
             name, cm_sched_stat(SCHED_NEAR_SLOT), cm_sched_stat(SCHED_ACROSS_SWAP));
    $display("STAT %s: swaps %0d, rejected commits %0d, earliest VC1 start %0d cycles ahead of its slot", name,
             cm_sched_stat(SCHED_SWAPS), cm_sched_stat(SCHED_REJECTS), cm_sched_stat(SCHED_EARLY_MAX));
    if (cm_sched_stat(SCHED_IN_SLOT) < needed) begin
      tb_error($sformatf("%s: %0d VC1 TLPs left in their slots, %0d needed", name, cm_sched_stat(SCHED_IN_SLOT),
                         needed));
    end
    if (cm_sched_stat(SCHED_JITTER_MAX) > JITTER_TARGET) begin
      tb_error($sformatf("%s: jitter %0d cycles, target %0d", name, cm_sched_stat(SCHED_JITTER_MAX),
                         JITTER_TARGET));
    end
  endtask

  // TABLES
  // The standard table of an egress names the next two ports, each with its
  // own TC, in slots 250 ns apart, so no ingress is named on two egresses at
  // once and the other-egress rule of the guard band never holds a TLP.
  function automatic void standard_table(input int egress, output int entries[$]);
    entries = '{
        slot_entry(1 << ((egress + 1) % NUM_PORTS), 1 << TC_FIRST, SLOT_NS),
        slot_entry(0, 0, GAP_NS),
        slot_entry(1 << ((egress + 2) % NUM_PORTS), 1 << TC_SECOND, SLOT_NS),
        slot_entry(0, 0, GAP_NS)
    };
  endfunction

  function automatic void one_slot_table(input int ingress, input int tc, input int slot_ns, input int gap_ns,
                                         output int entries[$]);
    entries = '{slot_entry(1 << ingress, 1 << tc, slot_ns), slot_entry(0, 0, gap_ns)};
  endfunction

  // Loads, enables and commits one table on each chosen egress, all with one start
  task automatic sched_install(input bit [NUM_PORTS-1:0] egresses, input int entries[NUM_PORTS][$],
                               output longint start);
    start = ptp_now() + COMMIT_LEAD_NS + 200 * NUM_PORTS;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      if (!egresses[egress]) continue;
      sched_load(egress, entries[egress]);
      sched_write(egress, SCHED_ENABLE, 1);
      sched_commit_at(egress, start);
      plan_table(egress, start, entries[egress]);
    end
  endtask

  // SCHEDULE: the jitter target with VC0 on every port
  task automatic test_schedule();
    int entries[NUM_PORTS][$];
    longint start;
    longint needed;
    needed = (NUM_PORTS == 8) ? 20000 : 10000;
    if (NUM_PORTS != 8) $display("NOTE the small build checks %0d VC1 TLPs, the large one 20000", needed);
    for (int egress = 0; egress < NUM_PORTS; egress++) standard_table(egress, entries[egress]);
    traffic_stop = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      fork
        automatic int source = port;
        vc0_flood(source, -1, 1'b0);
      join_none
    end
    sched_install('1, entries, start);
    for (int egress = 0; egress < NUM_PORTS; egress++) sched_check(egress, SCHED_STATUS);
    start_injectors('1);
    wait_ns(start + 1000);
    for (int egress = 0; egress < NUM_PORTS; egress++) sched_check(egress, SCHED_STATUS);
    while (cm_sched_stat(SCHED_IN_SLOT) < needed && vc1_sent < needed + 4 * NUM_PORTS) @(negedge clk);
    sched_results("schedule", needed);
  endtask

  // SWAP: tables swapped inside a slot and inside a gap, with maximum-size TLPs
  task automatic test_sched_swap();
    localparam int EGRESS = 1;
    int first[$];
    int second[$];
    int value;
    longint start;
    longint table_start;
    // The first table starts with a slot for port 2, the second with a slot for port 3
    one_slot_table(2, TC_FIRST, 200, 300, first);
    one_slot_table(3, TC_SECOND, 150, 250, second);
    vc1_length[EGRESS] = MAX_PAYLOAD_DW;
    traffic_stop = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == EGRESS) continue;
      fork
        automatic int source = port;
        vc0_flood(source, EGRESS, 1'b1);
      join_none
    end
    sched_load(EGRESS, first);
    sched_write(EGRESS, SCHED_ENABLE, 1);
    start = ptp_now() + COMMIT_LEAD_NS;
    sched_commit_at(EGRESS, start);
    plan_table(EGRESS, start, first);
    table_start = start;
    start_injectors(1 << EGRESS);
    for (int swap = 0; swap < 8; swap++) begin
      bit to_second;
      longint cycle_ns;
      longint phase;
      int next[$];
      to_second = (swap % 2) == 0;
      wait_ns(start + 2000);
      sched_check(EGRESS, SCHED_STATUS);
      next = to_second ? second : first;
      sched_load(EGRESS, next);
      // Into the second table the cut falls 20 to 90 ns into the first
      // table's slot, where a maximum-size VC1 TLP cannot finish; back into
      // the first it falls in the second table's gap, where VC0 flows.
      cycle_ns = to_second ? 500 : 400;
      phase = to_second ? 20 + 10 * swap : 150 + 30 * swap;
      start = ptp_now() + COMMIT_LEAD_NS;
      start = table_start + ((start - table_start) / cycle_ns + 1) * cycle_ns + phase;
      sched_commit_at(EGRESS, start);
      plan_table(EGRESS, start, next);
      table_start = start;
      sched_check(EGRESS, SCHED_COMMIT);
      sched_check(EGRESS, SCHED_STATUS);
    end
    wait_ns(start + 3000);
    sched_read(EGRESS, SCHED_STATUS, value);
    sched_results("sched_swap", 20);
  endtask

  // COMMIT: a commit replacing a pending one, a short lead, a wrong count and a short slot
  task automatic test_sched_commit();
    localparam int EGRESS = 2;
    int first[$];
    int second[$];
    int shorter[$];
    int value;
    longint early;
    longint start;
    longint rejected_start;
    one_slot_table(1, TC_FIRST, 100, 400, first);
    one_slot_table(3, TC_SECOND, 80, 320, second);
    traffic_stop = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == EGRESS) continue;
      fork
        automatic int source = port;
        vc0_flood(source, EGRESS, 1'b0);
      join_none
    end
    sched_write(EGRESS, SCHED_INT_ENABLE, 0);
    sched_load(EGRESS, first);
    sched_write(EGRESS, SCHED_ENABLE, 1);

    // The time base puts bit 32 of the start above that of the write time
    note_phase("commit across the 32-bit wrap, then a replacing commit");
    sched_commit_lead(EGRESS, 40000, early);
    if (early[63:32] == ptp_now() >> 32) tb_error("sched_commit: the first start does not cross the 32-bit wrap");
    sched_check(EGRESS, SCHED_COMMIT);
    sched_check(EGRESS, SCHED_START_HIGH);
    sched_check(EGRESS, SCHED_STATUS);
    sched_commit_lead(EGRESS, COMMIT_LEAD_NS, start);
    plan_table(EGRESS, start, first);
    sched_check(EGRESS, SCHED_COMMIT);
    sched_check(EGRESS, SCHED_START_HIGH);

    note_phase("shadow refused while pending");
    sched_write(EGRESS, SCHED_DATA, slot_entry(1, 1, 500));
    sched_write(EGRESS, SCHED_COUNT, 1);
    sched_check(EGRESS, SCHED_DATA);
    sched_check(EGRESS, SCHED_INDEX);
    sched_check(EGRESS, SCHED_STATUS);
    sched_write(EGRESS, SCHED_STATUS, STATUS_REFUSED);

    note_phase("short lead while pending");
    sched_commit_lead(EGRESS, MIN_LEAD_RESET - 1000, rejected_start);
    sched_check(EGRESS, SCHED_STATUS);
    sched_check(EGRESS, SCHED_COMMIT);
    sched_check(0, SCHED_INT_STATUS);
    check_irq("short lead, interrupt disabled");
    sched_write(EGRESS, SCHED_INT_ENABLE, 1 << EGRESS);
    check_irq("short lead, interrupt enabled");
    sched_write(EGRESS, SCHED_INT_STATUS, 1 << EGRESS);
    check_irq("interrupt cleared");
    sched_write(EGRESS, SCHED_STATUS, STATUS_REJECTED);

    start_injectors(1 << EGRESS);
    wait_ns(start + 1000);
    sched_check(EGRESS, SCHED_STATUS);
    sched_check(EGRESS, SCHED_COUNT);
    wait_ns(early + 1000);
    note_phase("the replaced start passes without a swap");
    sched_check(EGRESS, SCHED_STATUS);

    note_phase("short lead with a table in force");
    sched_load(EGRESS, second);
    sched_commit_lead(EGRESS, MIN_LEAD_RESET - 1, rejected_start);
    sched_check(EGRESS, SCHED_STATUS);
    check_irq("rejection with the interrupt enabled");
    wait_ns(rejected_start + 3000);
    sched_check(EGRESS, SCHED_STATUS);
    sched_check(EGRESS, SCHED_COUNT);

    note_phase("entry count 0 and a short slot");
    sched_write(EGRESS, SCHED_COUNT, 0);
    sched_commit_lead(EGRESS, COMMIT_LEAD_NS, rejected_start);
    sched_check(EGRESS, SCHED_STATUS);
    shorter = '{slot_entry(1 << 1, 1 << TC_FIRST, 100), slot_entry(0, 0, 10), slot_entry(0, 0, 390)};
    sched_load(EGRESS, shorter);
    sched_commit_lead(EGRESS, COMMIT_LEAD_NS, rejected_start);
    repeat (20) @(negedge clk);
    sched_check(EGRESS, SCHED_STATUS);
    sched_check(EGRESS, SCHED_COUNT);
    sched_write(EGRESS, SCHED_INT_STATUS, 1 << EGRESS);
    sched_write(EGRESS, SCHED_INT_ENABLE, 0);

    note_phase("cancel while pending, then with nothing pending");
    sched_load(EGRESS, second);
    sched_commit_lead(EGRESS, COMMIT_LEAD_NS, rejected_start);
    sched_check(EGRESS, SCHED_STATUS);
    sched_write(EGRESS, SCHED_CANCEL, 1);
    sched_check(EGRESS, SCHED_STATUS);
    sched_write(EGRESS, SCHED_CANCEL, 1);
    sched_check(EGRESS, SCHED_STATUS);
    sched_write(EGRESS, SCHED_DATA, slot_entry(0, 0, 200));
    sched_check(EGRESS, SCHED_INDEX);
    wait_ns(rejected_start + 3000);
    sched_read(EGRESS, SCHED_STATUS, value);
    sched_check(EGRESS, SCHED_COUNT);
    sched_results("sched_commit", 20);
  endtask

  // irq follows the model's interrupt bits; a few cycles after a change are left alone
  task automatic check_irq(input string what);
    int expected;
    repeat (6) @(negedge clk);
    expected = cm_sched_irq(cycle);
    if (expected >= 0 && irq !== expected[0]) begin
      tb_error($sformatf("%s: irq is %b, the model expects %0d", what, irq, expected));
    end
  endtask

  // LEAD: commits a few ns after the write, the lead boundary and a start before the check ends
  task automatic test_sched_lead();
    localparam int EGRESS = 1;
    int first[$];
    int full[$];
    int value;
    longint start;
    one_slot_table(2, TC_FIRST, 100, 300, first);
    traffic_stop = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == EGRESS) continue;
      fork
        automatic int source = port;
        vc0_flood(source, EGRESS, 1'b1);
      join_none
    end
    sched_load(EGRESS, first);
    sched_write(EGRESS, SCHED_ENABLE, 1);
    start_injectors(1 << EGRESS);
    repeat (200) @(negedge clk);

    note_phase("commits a few ns after the write");
    for (int lead = 2; lead <= 20; lead += 6) begin
      sched_commit_lead(EGRESS, lead, start);
      sched_check(EGRESS, SCHED_STATUS);
      sched_write(EGRESS, SCHED_STATUS, STATUS_REJECTED);
    end

    note_phase("one ns short of MIN_LEAD, then exactly MIN_LEAD");
    sched_commit_lead(EGRESS, MIN_LEAD_RESET - 1, start);
    sched_check(EGRESS, SCHED_STATUS);
    sched_write(EGRESS, SCHED_STATUS, STATUS_REJECTED);
    sched_commit_lead(EGRESS, MIN_LEAD_RESET, start);
    plan_table(EGRESS, start, first);
    sched_check(EGRESS, SCHED_STATUS);
    sched_check(EGRESS, SCHED_COMMIT);
    wait_ns(start + 2000);
    sched_check(EGRESS, SCHED_STATUS);

    note_phase("a full table whose start comes before its check ends");
    for (int k = 0; k < SLOT_ENTRIES; k++) full.push_back(slot_entry(0, 0, 40));
    sched_load(EGRESS, full);
    sched_write(EGRESS, SCHED_MIN_LEAD, 0);
    sched_commit_lead(EGRESS, 100, start);
    repeat (SLOT_ENTRIES + 20) @(negedge clk);
    sched_check(EGRESS, SCHED_STATUS);
    sched_write(EGRESS, SCHED_MIN_LEAD, MIN_LEAD_RESET);
    wait_ns(ptp_now() + 2000);
    sched_read(EGRESS, SCHED_STATUS, value);
    sched_results("sched_lead", 10);
  endtask

  // CROSS: the slot's ingress also floods another egress with VC0
  task automatic test_sched_cross();
    localparam int EGRESS = 1;
    localparam int INGRESS = 2;
    localparam int OTHER = 3;
    int entries[NUM_PORTS][$];
    longint start;
    one_slot_table(INGRESS, TC_FIRST, SLOT_NS, 400, entries[EGRESS]);
    traffic_stop = 1'b0;
    fork
      vc0_flood(INGRESS, OTHER, 1'b1);
    join_none
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == EGRESS || port == INGRESS) continue;
      fork
        automatic int source = port;
        vc0_flood(source, EGRESS, 1'b1);
      join_none
    end
    sched_install(1 << EGRESS, entries, start);
    start_injectors(1 << EGRESS);
    wait_ns(start + 200000);
    sched_results("sched_cross", 300);
  endtask

  // SLOW INGRESS: cut-through VC0 from a slowly paced port near protected slots
  task automatic test_sched_slow_ingress();
    localparam int EGRESS = 1;
    localparam int SLOW = 2;
    localparam int NAMED = 3;
    int entries[NUM_PORTS][$];
    longint start;
    longint near_before;
    one_slot_table(NAMED, TC_FIRST, 60, 240, entries[EGRESS]);
    rx_gap_pct[SLOW] = 50;
    traffic_stop = 1'b0;
    fork
      vc0_flood(SLOW, EGRESS, 1'b1);
    join_none
    sched_select(EGRESS);
    // The guard window must cover a maximum TLP at the slowest ingress, here about half the link rate
    sched_write(EGRESS, SCHED_GUARD, 256);
    sched_install(1 << EGRESS, entries, start);
    start_injectors(1 << EGRESS);
    near_before = cm_sched_stat(SCHED_NEAR_SLOT);
    wait_ns(start + 200000);
    $display("RESULT sched_slow_ingress_near_slot=%0d VC0 TLPs ended within 100 ns of a protected slot",
             cm_sched_stat(SCHED_NEAR_SLOT) - near_before);
    sched_results("sched_slow_ingress", 300);
  endtask

  // BACKLOG: two stored maximum-size VC0 writes become eligible just before a protected slot
  task automatic test_sched_backlog();
    localparam int EGRESS = 1;
    localparam int NAMED = 3;
    int entries[NUM_PORTS][$];
    longint start;
    one_slot_table(NAMED, TC_FIRST, 100, 900, entries[EGRESS]);
    sched_install(1 << EGRESS, entries, start);
    start_injectors(1 << EGRESS);
    wait_ns(start + 500);
    for (int round = 0; round < 16; round++) begin
      int entry;
      longint slot;
      longint release_cycle;
      longint good_before;
      good_before = tx_good[EGRESS];
      send(0, vc0_tlp(0, EGRESS, 1'b1));
      send(2, vc0_tlp(2, EGRESS, 1'b1));
      slot = next_slot(EGRESS, ptp_now() + 600, entry);
      // Credits set at a falling edge are seen at the next rising edge
      release_cycle = cm_sched_cycle_at(slot) - (19 + round);
      while (cycle < release_cycle) @(negedge clk);
      partner_grant[EGRESS][0][FC_PD] += 2 * MAX_PAYLOAD_DW / 4;
      partner_grant[EGRESS][0][FC_PH] += 2;
      wait_good(EGRESS, good_before + 3, 4000, "sched_backlog");
    end
    sched_results("sched_backlog", 16);
  endtask

  // WRR: VC0 shares of three saturating ingresses against their weights
  task automatic wrr_measure(input int sources[3], input int weights[3], input int window);
    int value;
    longint bytes[3];
    longint total;
    int sum;
    value = 32'h1111_1111;
    for (int k = 0; k < 3; k++) value[4*sources[k]+:4] = 4'(weights[k]);
    if (NUM_PORTS == 4) value[31:16] = '0;
    sched_write(1, SCHED_WEIGHTS, value);
    sched_check(1, SCHED_WEIGHTS);
    repeat (3000) @(negedge clk);
    tx_log[1].delete();
    repeat (window) @(negedge clk);
    total = 0;
    for (int k = 0; k < 3; k++) bytes[k] = 0;
    for (int index = 0; index < tx_log[1].size(); index++) begin
      for (int k = 0; k < 3; k++) begin
        if (!tx_log[1][index].nullify && req_id_of(tx_log[1][index]) == endpoint_id(sources[k])) begin
          bytes[k] += longint'(4 * tx_log[1][index].ndw);
          total += longint'(4 * tx_log[1][index].ndw);
        end
      end
    end
    tx_log[1].delete();
    sum = 0;
    for (int k = 0; k < 3; k++) sum += (weights[k] == 0) ? 1 : weights[k];
    for (int k = 0; k < 3; k++) begin
      real share;
      real expected;
      share = (total == 0) ? 0.0 : 100.0 * real'(bytes[k]) / real'(total);
      expected = 100.0 * real'((weights[k] == 0) ? 1 : weights[k]) / real'(sum);
      $display("RESULT wrr_share_pct=%0.1f expected=%0.1f ingress=%0d weight=%0d", share, expected, sources[k],
               weights[k]);
      if (share < expected - WRR_TOLERANCE_PCT || share > expected + WRR_TOLERANCE_PCT) begin
        tb_error($sformatf("wrr: ingress %0d has %0.1f %% of egress 1, its weight gives %0.1f %% (tolerance %0d)",
                           sources[k], share, expected, WRR_TOLERANCE_PCT));
      end
    end
  endtask

  task automatic test_wrr();
    int sources[3];
    sources = '{0, 2, 3};
    tx_log_enable = 1'b1;
    traffic_stop = 1'b0;
    for (int k = 0; k < 3; k++) begin
      fork
        automatic int source = sources[k];
        vc0_flood(source, 1, 1'b1, 4);
      join_none
    end
    wrr_measure(sources, '{1, 2, 4}, 20000);
    sched_write(1, SCHED_ENABLE, 1);
    wrr_measure(sources, '{0, 3, 6}, 20000);
    stop_all();
    tx_log_enable = 1'b0;
  endtask

  // REGS: APB and link configuration writes meeting on the shadow table
  task automatic link_write_sched(input int offset, input int value);
    rx_queue[0].push_back(cfg_request(1'b1, 0, offset, value, 'hf));
  endtask

  task automatic test_sched_regs();
    localparam int EGRESS = 1;
    int apb_first;
    int link_first;
    int bad;
    apb_first = 0;
    link_first = 0;
    bad = 0;
    // A selection of N or more reads as zero and ignores writes
    sched_write(NUM_PORTS, SCHED_LINK_RATE, 'h1234);
    sched_check(NUM_PORTS, SCHED_LINK_RATE);
    sched_check(NUM_PORTS, SCHED_STATUS);
    sched_check(EGRESS, SCHED_LINK_RATE);
    sched_write(EGRESS, SCHED_ENABLE, 0);
    for (int round = 0; round < 96; round++) begin
      int kind;
      int delay;
      int base;
      int link_value;
      int apb_value;
      int index_seen;
      int first_seen;
      int second_seen;
      int id;
      kind = round % 3;
      delay = round / 3;
      base = (4 * round) % (SLOT_ENTRIES - 8);
      link_value = 32'h4c00_0000 | round;
      apb_value = 32'h4100_0000 | round;
      sched_write(EGRESS, SCHED_INDEX, base);
      wait_quiet(10);
      case (kind)
        0: link_write_sched(SCHED_DATA, link_value);
        1: link_write_sched(SCHED_INDEX, base + 4);
        default: link_write_sched(SCHED_LINK_RATE, link_value & 'hffff);
      endcase
      id = apb_submit(1'b1, reg_address(0, (kind == 2) ? SCHED_LINK_RATE : SCHED_DATA),
                      (kind == 2) ? (apb_value & 'hffff) : apb_value, 'hf, cycle + 2 + delay);
      apb_sync(id);
      wait_root_cpl(cfg_tag);
      case (kind)
        0: begin
          // Two entries in either order, the index past both
          sched_read(EGRESS, SCHED_INDEX, index_seen);
          sched_write(EGRESS, SCHED_INDEX, base);
          sched_read(EGRESS, SCHED_DATA, first_seen);
          sched_read(EGRESS, SCHED_DATA, second_seen);
          if (first_seen == apb_value && second_seen == link_value && index_seen == base + 2) apb_first++;
          else if (first_seen == link_value && second_seen == apb_value && index_seen == base + 2) link_first++;
          else bad++;
        end
        1: begin
          // The APB entry lands at the old index or at the one the link wrote
          sched_read(EGRESS, SCHED_INDEX, index_seen);
          if (index_seen == base + 4) begin
            sched_write(EGRESS, SCHED_INDEX, base);
            sched_read(EGRESS, SCHED_DATA, first_seen);
            if (first_seen == apb_value) apb_first++;
            else bad++;
          end else if (index_seen == base + 5) begin
            sched_write(EGRESS, SCHED_INDEX, base + 4);
            sched_read(EGRESS, SCHED_DATA, first_seen);
            if (first_seen == apb_value) link_first++;
            else bad++;
          end else bad++;
        end
        default: begin
          sched_read(EGRESS, SCHED_LINK_RATE, first_seen);
          if (first_seen == (link_value & 'hffff)) apb_first++;
          else if (first_seen == (apb_value & 'hffff)) link_first++;
          else bad++;
        end
      endcase
    end
    $display("RESULT sched_regs_orders apb_first=%0d link_first=%0d neither=%0d", apb_first, link_first, bad);
    if (bad != 0) tb_error($sformatf("sched_regs: %0d rounds ended in a state no order of the two writes gives", bad));
    if (apb_first == 0 || link_first == 0) $display("NOTE sched_regs saw only one order of the two writes");
  endtask

  // TC SLOTS: a VC1 TLP of one TC never waits behind another TC past its own slot
  // First good TLP at port with the header dwords 0 to 2 of sent, or -1
  function automatic int sent_index(input int port, input tlp_t sent);
    for (int index = 0; index < tx_log[port].size(); index++) begin
      tlp_t seen;
      seen = tx_log[port][index];
      if (!seen.nullify && seen.dw[0] == sent.dw[0] && seen.dw[1] == sent.dw[1] && seen.dw[2] == sent.dw[2]) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Jitter counts from the later of the slot's first cycle and the first header beat
  // in plus the latency target, as in the schedule checks
  task automatic expect_in_slot(input int egress, input tlp_t sent, input longint slot_ns, input longint slot_end_ns,
                                input string what);
    int index;
    longint start;
    longint reference;
    index = sent_index(egress, sent);
    if (index < 0) begin
      tb_error($sformatf("%s: %s had not left at port %0d by %0d ns after its slot's end", what, tlp_text(sent), egress,
                         ptp_now() - slot_end_ns));
      return;
    end
    start = tx_log[egress][index].sop_cycle;
    reference = cm_sched_cycle_at(slot_ns);
    if (rx_sop_of(sent) + 14 > reference) reference = rx_sop_of(sent) + 14;
    $display("[%0d] %s: start at cycle %0d, slot from cycle %0d to %0d, reference %0d", cycle, what, start,
             cm_sched_cycle_at(slot_ns), cm_sched_cycle_at(slot_end_ns), reference);
    if (cm_sched_ptp(start) < slot_ns - 2 || cm_sched_ptp(start) >= slot_end_ns) begin
      tb_error($sformatf("%s: started at cycle %0d (%0d ns), outside the slot [%0d, %0d) ns", what, start,
                         cm_sched_ptp(start), slot_ns, slot_end_ns));
    end else if (start - reference > JITTER_TARGET) begin
      tb_error($sformatf("%s: started %0d cycles after cycle %0d, jitter target %0d", what, start - reference,
                         reference, JITTER_TARGET));
    end
  endtask

  longint timed_sop[string];  // first beat at the RX pins, by header

  function automatic longint rx_sop_of(input tlp_t sent);
    string key;
    key = $sformatf("%08x%08x%08x", sent.dw[0], sent.dw[1], sent.dw[2]);
    return timed_sop.exists(key) ? timed_sop[key] : 0;
  endfunction

  // Sends a TLP behind those queued at the source and notes the cycle of its first beat
  task automatic send_timed(input int source, input tlp_t tlp);
    longint target;
    string key;
    target = rx_tlps[source] + longint'(rx_queue[source].size()) + (rx_busy[source] ? 1 : 0) + 1;
    send(source, tlp);
    while (rx_tlps[source] < target) @(negedge clk);
    key = $sformatf("%08x%08x%08x", tlp.dw[0], tlp.dw[1], tlp.dw[2]);
    timed_sop[key] = rx_last_sop[source];
  endtask

  // Port 4 (port 2 in the small build) sends a TC7 write and then a TC6 write to port 0
  // just after the TC7 slot ends; the TC6 slot opens next (review R5)
  task automatic test_sched_tc_slots();
    localparam int EGRESS = 0;
    localparam int INGRESS = (NUM_PORTS == 8) ? 4 : 2;
    int entries[NUM_PORTS][$];
    longint start;
    tx_log_enable = 1'b1;
    entries[EGRESS] = '{
        slot_entry(1 << INGRESS, 1 << TC_SECOND, SLOT_NS),
        slot_entry(0, 0, GAP_NS),
        slot_entry(1 << INGRESS, 1 << TC_FIRST, SLOT_NS),
        slot_entry(0, 0, GAP_NS)
    };
    sched_install(1 << EGRESS, entries, start);
    wait_ns(start + 1000);
    for (int round = 0; round < 8; round++) begin
      int entry;
      longint slot_b;
      longint slot_a;
      tlp_t later_tc;
      tlp_t first_tc;
      string what;
      what = $sformatf("round %0d, TC%0d write behind a TC%0d write", round, TC_FIRST, TC_SECOND);
      slot_b = next_slot(EGRESS, ptp_now() + 100, entry);
      while (entry[15:8] != (1 << TC_SECOND)) slot_b = next_slot(EGRESS, slot_b + 1, entry);
      slot_a = next_slot(EGRESS, slot_b + SLOT_NS, entry);
      if (entry[15:8] != (1 << TC_FIRST)) tb_error($sformatf("%s: the slot after the TC%0d slot is not the TC%0d one", what, TC_SECOND, TC_FIRST));
      what = $sformatf("round %0d, TC%0d write behind a TC%0d write", round, TC_FIRST, TC_SECOND);
      note_phase(what);
      wait_ns(slot_b + SLOT_NS + 8 * round);
      first_tc = vc1_tlp(INGRESS, EGRESS, TC_SECOND, 16 + 8 * round);
      later_tc = vc1_tlp(INGRESS, EGRESS, TC_FIRST, 4 + round);
      send(INGRESS, first_tc);
      send_timed(INGRESS, later_tc);
      wait_ns(slot_a + 3 * SLOT_NS);
      expect_in_slot(EGRESS, later_tc, slot_a, slot_a + SLOT_NS, what);
    end
    sched_results("sched_tc_slots", 16);
  endtask

  // Egress 3's short slot admits ingress 1 with TCs 5 and 6 and is followed at once by
  // a slot for port 2. An older 512-byte TC6 write cannot finish before that slot, so
  // the guard band refuses it, and the TC5 write behind it must leave in the short
  // slot. The TC6 write leaves in a longer slot of its own (review DR17).
  task automatic test_sched_tc_guard();
    localparam int EGRESS = 3;
    localparam int INGRESS = 1;
    localparam int OTHER = 2;
    localparam int TC_SHORT = 5;
    localparam int TC_LONG = 6;
    localparam int SHORT_NS = (NUM_PORTS == 8) ? 30 : 60;  // shorter than a 512-byte TLP on the egress link
    int entries[NUM_PORTS][$];
    longint start;
    tx_log_enable = 1'b1;
    entries[EGRESS] = '{
        slot_entry(1 << INGRESS, 1 << TC_SHORT | 1 << TC_LONG, SHORT_NS),
        slot_entry(1 << OTHER, 1 << TC_SECOND, 40),
        slot_entry(0, 0, 150),
        slot_entry(1 << INGRESS, 1 << TC_LONG, 150),
        slot_entry(0, 0, 100)
    };
    sched_install(1 << EGRESS, entries, start);
    wait_ns(start + 1000);
    for (int round = 0; round < 8; round++) begin
      int entry;
      longint slot;
      tlp_t long_write;
      tlp_t short_write;
      string what;
      slot = next_slot(EGRESS, ptp_now() + 300, entry);
      while (entry[15:8] != (1 << TC_SHORT | 1 << TC_LONG)) slot = next_slot(EGRESS, slot + 1, entry);
      what = $sformatf("round %0d, TC%0d write behind a 512-byte TC%0d write that the slot cannot fit", round,
                       TC_SHORT, TC_LONG);
      note_phase(what);
      // Both arrive in the gap after the TC6 slot, where they are held for the short slot
      wait_ns(slot - 95 + 2 * round);
      long_write = vc1_tlp(INGRESS, EGRESS, TC_LONG, MAX_PAYLOAD_DW);
      short_write = vc1_tlp(INGRESS, EGRESS, TC_SHORT, 1 + round % 4);
      send(INGRESS, long_write);
      send_timed(INGRESS, short_write);
      wait_ns(slot + 1000);
      expect_in_slot(EGRESS, short_write, slot, slot + SHORT_NS, what);
      if (sent_index(EGRESS, long_write) < 0) tb_error($sformatf("%s: the 512-byte write never left", what));
      else begin
        longint long_start;
        long_start = tx_log[EGRESS][sent_index(EGRESS, long_write)].sop_cycle;
        $display("[%0d] %s: the 512-byte write started at cycle %0d, %0d ns after the short slot's start", cycle, what,
                 long_start, cm_sched_ptp(long_start) - slot);
        if (cm_sched_ptp(long_start) >= slot - 2 && cm_sched_ptp(long_start) < slot + SHORT_NS) begin
          tb_error($sformatf("%s: the 512-byte write started in the short slot, which it cannot fit", what));
        end
      end
    end
    if (cm_sched_stat(SCHED_INTRUDED) != 0 || cm_sched_stat(SCHED_OUTSIDE) != 0) begin
      tb_error($sformatf("sched_tc_guard: %0d TLPs overlapped a slot that does not admit them, %0d VC1 TLPs started outside their slots",
                         cm_sched_stat(SCHED_INTRUDED), cm_sched_stat(SCHED_OUTSIDE)));
    end
    sched_results("sched_tc_guard", 16);
  endtask

  // GUARD STORED: a stored TLP leaving the stream does not hold a short VC1 write
  // Egress 2's 2000 ns slot names ingress 3 and TC 7, which no TLP uses, and a
  // 400 ns shared slot follows. Port 0's 512-byte VC1 write V to port 3 is stored
  // and waits for port 3's VC1 posted data credit, which is raised so that V is
  // accepted 20 to 40 ns before the slot ends. Port 0's 4-byte VC1 write G and
  // port 1's 4-byte VC0 write H, both to port 2, wait for the slot's end. The
  // stream term of V leaves G room before the next slot, and VC1 goes first in
  // shared time, so G starts ahead of H and both before the next slot.
  localparam int STORED_EGRESS = 2;
  localparam int STORED_VC1_SOURCE = 0;
  localparam int STORED_VC0_SOURCE = 1;
  localparam int STORED_FAR = 3;  // egress of V, without a schedule
  localparam int STORED_NAMED = 3;  // ingress of the protected slot
  localparam int STORED_TC = 1;
  localparam int STORED_SLOT_NS = 2000;
  localparam int STORED_SHARED_NS = 400;
  localparam int STORED_GUARD_NS = 1000;
  localparam int STORED_LINK_RATE = (NUM_PORTS == 8) ? 'h0fc0 : 'h07e0;  // reset value
  localparam int STORED_ROUNDS = 8;  // after one round that finds the credit-to-pins lag
  localparam int STORED_EARLY_NS = 40;  // V accepted this far before the slot's end at most
  localparam int STORED_LATE_NS = 20;  // and at least this far
  localparam int GRANT_TO_PINS = 6;  // cycles from a grant's decision to its first beat, nothing ahead

  // Link time in bytes for ns, as the guard band rounds it
  function automatic longint stored_link_bytes(input longint ns);
    if (ns > 65535) ns = 65535;
    if (ns < 0) ns = 0;
    return (ns * STORED_LINK_RATE) >>> 8;
  endfunction

  function automatic int tlp_beats(input tlp_t tlp);
    return (tlp.ndw + BEAT_DW - 1) / BEAT_DW;
  endfunction

  // The guard band terms of G at its first decision without a covering slot.
  // Returns 1 when G fits before the next slot with V stored at its grant.
  function automatic bit stored_g_fits(input tlp_t g_write, input tlp_t v_write);
    int beat_bytes;
    longint stream_bytes;
    longint window_bytes;
    longint need;
    longint room;
    beat_bytes = 4 * BEAT_DW;
    // Stream term: V's busy time from its accept, with nothing matched ahead of
    // it on egress 3, not yet lowered by the cycles since, and G's own grant
    stream_bytes = longint'(MAX_TLP_BEATS - 1 + tlp_beats(v_write) + tlp_beats(g_write)) * beat_bytes;
    // Egress 2 is idle and nothing is in flight on it, so the stream term is A
    need = longint'(tlp_beats(g_write) * beat_bytes + 8) + stream_bytes;
    // The guard time passes the slot's end at end + 2 ns, within one cycle
    room = stored_link_bytes(STORED_SHARED_NS - 4);
    window_bytes = (longint'(STORED_GUARD_NS) * STORED_LINK_RATE) >>> 8;
    $display("NOTE sched_guard_stored: G needs %0d bytes of link time (stream term %0d), %0d are left to the next slot",
             need, stream_bytes, room);
    $display("NOTE sched_guard_stored: with V taken as not stored the stream term would be %0d bytes (GUARD_WINDOW)",
             window_bytes);
    if (need - stream_bytes + window_bytes <= room) begin
      $display("NOTE sched_guard_stored: G would fit even with the guard window, so this case cannot tell the two apart");
    end
    return need <= room;
  endfunction

  task automatic test_sched_guard_stored();
    int entries[NUM_PORTS][$];
    int entry;
    int in_window;
    longint start;
    longint lag;
    tx_log_enable = 1'b1;
    entries[STORED_EGRESS] = '{
        slot_entry(1 << STORED_NAMED, 1 << TC_SECOND, STORED_SLOT_NS),
        slot_entry(0, 0, STORED_SHARED_NS)
    };
    sched_write(STORED_EGRESS, SCHED_GUARD, STORED_GUARD_NS);
    sched_check(STORED_EGRESS, SCHED_GUARD);
    sched_install(1 << STORED_EGRESS, entries, start);
    wait_ns(start + 500);
    sched_check(STORED_EGRESS, SCHED_STATUS);
    lag = -1;
    in_window = 0;
    for (int round = 0; round <= STORED_ROUNDS; round++) begin
      longint slot;
      longint slot_end;
      longint next;
      longint release_cycle;
      longint g_start;
      longint h_start;
      longint v_start;
      longint v_end;
      int g_index;
      int h_index;
      int v_index;
      tlp_t v_write;
      tlp_t g_write;
      tlp_t h_write;
      string what;
      slot = next_slot(STORED_EGRESS, ptp_now() - 250, entry);
      slot_end = slot + STORED_SLOT_NS;
      next = slot + STORED_SLOT_NS + STORED_SHARED_NS;
      what = $sformatf("round %0d, slot from %0d ns", round, slot);
      note_phase(what);

      // V first, stored long before its credit comes
      v_write = vc1_tlp(STORED_VC1_SOURCE, STORED_FAR, STORED_TC, MAX_PAYLOAD_DW);
      send(STORED_VC1_SOURCE, v_write);
      wait_ns(slot + STORED_SLOT_NS / 2);
      g_write = vc1_tlp(STORED_VC1_SOURCE, STORED_EGRESS, STORED_TC, 1);
      h_write = vc1_tlp(STORED_VC0_SOURCE, STORED_EGRESS, 0, 1);
      send(STORED_VC1_SOURCE, g_write);
      send(STORED_VC0_SOURCE, h_write);
      if (round == 0 && !stored_g_fits(g_write, v_write)) begin
        tb_error("sched_guard_stored: G does not fit before the next slot by the specified terms, so the case is wrong");
      end

      // The first round raises the credit early and measures when V reaches the
      // pins; the others aim V's first beat between the window's bounds
      if (lag < 0) release_cycle = cm_sched_cycle_at(slot_end - 300);
      else release_cycle = cm_sched_cycle_at(slot_end - 25) - lag + (round % 3) - 1;
      while (cycle < release_cycle) @(negedge clk);
      partner_grant[STORED_FAR][1][FC_PD] += MAX_PAYLOAD_DW / 4;

      wait_ns(next + 200);
      v_index = sent_index(STORED_FAR, v_write);
      g_index = sent_index(STORED_EGRESS, g_write);
      h_index = sent_index(STORED_EGRESS, h_write);
      if (v_index < 0) begin
        tb_error($sformatf("%s: V had not left at port %0d", what, STORED_FAR));
        wait_ns(next + STORED_SLOT_NS + STORED_SHARED_NS + 200);
        continue;
      end
      v_start = tx_log[STORED_FAR][v_index].sop_cycle;
      v_end = tx_log[STORED_FAR][v_index].eop_cycle;
      if (lag < 0) lag = v_start - release_cycle;

      // V's accept lies in the GRANT_TO_PINS cycles up to its first beat
      $display("[%0d] %s: V on port %0d pins from %0d to %0d ns after the slot's end, credit raised %0d cycles ahead",
               cycle, what, STORED_FAR, cm_sched_ptp(v_start) - slot_end, cm_sched_ptp(v_end) - slot_end,
               v_start - release_cycle);
      if (round > 0) begin
        if (cm_sched_ptp(v_start - GRANT_TO_PINS) < slot_end - STORED_EARLY_NS ||
            cm_sched_ptp(v_start) > slot_end - STORED_LATE_NS) begin
          tb_error($sformatf("%s: V's accept is not surely %0d to %0d ns before the slot's end (first beat at %0d ns)",
                             what, STORED_LATE_NS, STORED_EARLY_NS, cm_sched_ptp(v_start) - slot_end));
        end else in_window++;
      end

      if (g_index < 0 || h_index < 0) begin
        tb_error($sformatf("%s: %s%sdid not start at port %0d before the next protected slot at %0d ns", what,
                           (g_index < 0) ? "G " : "", (h_index < 0) ? "H " : "", STORED_EGRESS, next));
        wait_ns(next + STORED_SLOT_NS + STORED_SHARED_NS + 200);
        continue;
      end
      g_start = tx_log[STORED_EGRESS][g_index].sop_cycle;
      h_start = tx_log[STORED_EGRESS][h_index].sop_cycle;
      $display("[%0d] %s: G starts %0d ns and H %0d ns after the slot's end, the next slot %0d ns after it", cycle,
               what, cm_sched_ptp(g_start) - slot_end, cm_sched_ptp(h_start) - slot_end, STORED_SHARED_NS);
      if (cm_sched_ptp(g_start) < slot_end || cm_sched_ptp(h_start) < slot_end) begin
        tb_error($sformatf("%s: G or H started inside the protected slot, which admits neither", what));
      end
      if (cm_sched_ptp(tx_log[STORED_EGRESS][g_index].eop_cycle) >= next ||
          cm_sched_ptp(tx_log[STORED_EGRESS][h_index].eop_cycle) >= next) begin
        tb_error($sformatf("%s: G or H ran into the next protected slot", what));
      end
      if (g_start >= h_start) begin
        tb_error($sformatf("%s: H (VC0) started at cycle %0d, not after G (VC1) at cycle %0d", what, h_start,
                           g_start));
      end
    end
    $display("RESULT sched_guard_stored_rounds=%0d with V accepted %0d to %0d ns before the slot's end", in_window,
             STORED_LATE_NS, STORED_EARLY_NS);
    if (cm_sched_stat(SCHED_INTRUDED) != 0) begin
      tb_error($sformatf("sched_guard_stored: %0d TLPs overlapped a slot that does not admit them",
                         cm_sched_stat(SCHED_INTRUDED)));
    end
    stop_all();
    drain();
  endtask

  // SET-UP
  function automatic void setup_sched_test();
    sched_selected = -1;
    sched_stop = 1'b0;
    sched_streams = 0;
    vc1_sent = 0;
    for (int port = 0; port < NUM_PORTS; port++) vc1_length[port] = 0;
    // A start near the 32-bit wrap of the time's low word
    ptp_base = (test_name == "sched_commit") ? 64'h0000_0000_ffff_b1e0 : 64'h0000_0012_3400_0000;
    cm_sched_clock(ptp_base);
    if (test_name == "sched_guard_stored") begin
      tc_vc1[STORED_TC] = 1'b1;
      partner_credit[STORED_FAR][1][FC_PD] = 0;
      credit_hold[STORED_FAR] = 1'b1;
    end
    if (test_name == "sched_backlog") begin
      partner_credit[1][0][FC_PD] = 0;
      partner_credit[1][0][FC_PH] = 0;
      credit_hold[1] = 1'b1;
    end
  endfunction
