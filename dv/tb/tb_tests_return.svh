// Link return, link flap, broadcasts across link changes and commit-in-swap-cycle tests, included in tb_tests.

  // CPL AFTER LINK UP: a read sent in a returned port's first cycle of rx_fc_valid gets its completion
  localparam int RETURN_PORT = NUM_PORTS - 1;
  localparam int RETURN_TAG = 77;
  localparam longint unsigned ROOT_READ_ADDRESS = 64'h5000_0000;  // outside every window, routed upstream
  localparam longint ROOT_CPL_DELAY = 200;  // from the link's return to the root's completion
  localparam int RETURN_DOWN_CYCLES = 30;

  bit return_writes_stop;

  // Two writes of 1 to 128 dwords to the port's memory window wait at every other partner
  task automatic return_writes(input int dest);
    traffic_streams++;
    while (!return_writes_stop) begin
      @(negedge clk);
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (source == dest) continue;
        while (link_up[source] && rx_queue[source].size() < 2) begin
          int length;
          length = rnd_range(TEST_STREAM, 1, MAX_PAYLOAD_DW);
          send(source, make_mem(1'b1, pick_addr(rng_state[TEST_STREAM], dest, 0, 4 * length), length, 0, 0,
                                endpoint_id(source), pick_tag(rng_state[TEST_STREAM])));
        end
      end
    end
    traffic_streams--;
  endtask

  // The partner goes down in one step and, once released, trains for train_cycles more, so
  // link_state is 0 for exactly cycles when cycles is above train_cycles. The link is
  // watched and released at rising edges, between the partner's steps.
  task automatic flap_link(input int port, input int cycles, output longint went_down);
    link_hold_down[port] = 1'b1;
    do @(posedge clk); while (link_state[port] != LINK_DOWN);
    went_down = cycle;
    repeat (cycles - 1 - train_cycles[port]) @(posedge clk);
    link_hold_down[port] = 1'b0;
    @(negedge clk);
  endtask

  // Sends a read from the port's partner, completes it from port 0 unless the switch does,
  // once the read has left and no sooner than not_before, and waits for the completion
  task automatic return_round(input tlp_t read, input bit unsupported, input longint not_before, input string what,
                              output int found);
    longint start;
    int requester;
    requester = req_id_of(read);
    if (!unsupported) begin
      start = cycle;
      while (arrival(0, read) < 0) begin
        @(negedge clk);
        if (cycle - start > 3000) begin
          tb_error($sformatf("%s: the read from port %0d never left at port 0: %s", what, RETURN_PORT, tlp_text(read)));
          break;
        end
      end
      while (cycle < not_before) @(negedge clk);
      note_phase($sformatf("%s: port 0's partner completes the read", what));
      send(0, make_cpl(1, ROOT_ID, CPL_SC, requester, tag_of(read), 0, 0));
    end
    start = cycle;
    do begin
      @(negedge clk);
      found = find_completion(RETURN_PORT, requester, tag_of(read), unsupported ? CPL_UR : CPL_SC);
    end while (found < 0 && cycle - start < 3000);
    if (found < 0) begin
      tb_error($sformatf("%s: %s completion of the read never left at port %0d", what,
                         unsupported ? "the switch's UR" : "the root's", RETURN_PORT));
    end
  endtask

  task automatic return_read(input bit unsupported);
    tlp_t read;
    tlp_t write;
    longint unsigned address;
    int requester;
    int mark_down;
    int found;
    longint down;
    longint received;
    requester = endpoint_id(RETURN_PORT);
    address = unsupported ? mem_base(0) + 'h100 : ROOT_READ_ADDRESS;
    tx_log_enable = 1'b1;

    // The same read and its completion without a link flap
    note_phase("read with the link up throughout");
    read = make_mem(1'b0, address, 1, 0, 0, requester, RETURN_TAG - 1);
    send(RETURN_PORT, read);
    return_round(read, unsupported, 0, "link up throughout", found);

    note_phase($sformatf("writes from every other port to port %0d", RETURN_PORT));
    return_writes_stop = 1'b0;
    fork
      return_writes(RETURN_PORT);
    join_none
    repeat (1500) @(negedge clk);

    note_phase($sformatf("link of port %0d down for %0d cycles", RETURN_PORT, RETURN_DOWN_CYCLES));
    mark_down = tx_log[RETURN_PORT].size();
    return_writes_stop = 1'b1;
    while (traffic_streams != 0) @(negedge clk);
    for (int source = 0; source < NUM_PORTS; source++) if (source != RETURN_PORT) rx_queue[source].delete();

    // Slot 0 of the upstream memory window belongs to no downstream port, so the switch
    // completes the read. The partner sends it as soon as rx_fc_valid is high.
    read = make_mem(1'b0, address, 1, 0, 0, requester, RETURN_TAG);
    received = rx_tlps[RETURN_PORT];
    rx_hold[RETURN_PORT] = 1'b1;
    send(RETURN_PORT, read);
    flap_link(RETURN_PORT, RETURN_DOWN_CYCLES, down);
    rx_hold[RETURN_PORT] = 1'b0;
    wait_link(RETURN_PORT, LINK_L0);
    repeat (2) @(negedge clk);
    note_phase($sformatf("link of port %0d back after %0d cycles, reported up %0d cycles later", RETURN_PORT,
                         link_return[RETURN_PORT] - down, first_up_cycle[RETURN_PORT] - link_return[RETURN_PORT]));
    wait_taken(RETURN_PORT, received + 1, "read in the first cycle of rx_fc_valid");
    if (rx_first_sop[RETURN_PORT] != first_up_cycle[RETURN_PORT]) begin
      tb_error($sformatf("port %0d: rx_fc_valid rose in cycle %0d, the read was taken in cycle %0d", RETURN_PORT,
                         first_up_cycle[RETURN_PORT], rx_first_sop[RETURN_PORT]));
    end
    return_round(read, unsupported, link_return[RETURN_PORT] + ROOT_CPL_DELAY, "after the link flap", found);

    // Nothing queued before the link went down leaves after it came back
    for (int index = mark_down; index < tx_log[RETURN_PORT].size(); index++) begin
      if (index == found || tx_log[RETURN_PORT][index].sop_cycle < link_return[RETURN_PORT]) continue;
      tb_error($sformatf("port %0d: a TLP queued before its link went down left after it came back: %s",
                         RETURN_PORT, tlp_text(tx_log[RETURN_PORT][index])));
    end

    // The port carries new traffic
    while (cycle < link_return[RETURN_PORT] + 6000) @(negedge clk);
    write = make_mem(1'b1, mem_base(RETURN_PORT) + 'h40, 4, 0, 0, ROOT_ID, RETURN_TAG);
    send_expect(0, RETURN_PORT, write);
    wait_quiet();
    check_arrivals("write to the returned port");
  endtask

  task automatic test_cpl_after_link_up();
    return_read(1'b0);
  endtask

  task automatic test_ur_after_link_up();
    return_read(1'b1);
  endtask

  // SCHED SWAP COMMIT: a COMMIT served in the cycle in which a pending table is swapped in
  task automatic test_sched_swap_commit();
    localparam int EGRESS = 1;
    localparam int SWAP_MIN_LEAD = 200;
    localparam longint SWAP_LEAD = 400;
    int two[$];
    int three[$];
    int id;
    int status;
    int count;
    bit bank;
    longint first_start;
    longint second_start;
    longint third_start;
    longint swap;
    longint setup;
    longint ready;
    two = '{slot_entry(1 << 2, 1 << TC_FIRST, SLOT_NS), slot_entry(0, 0, GAP_NS)};
    three = '{slot_entry(1 << 3, 1 << TC_SECOND, SLOT_NS), slot_entry(0, 0, GAP_NS), slot_entry(0, 0, SLOT_NS)};
    sched_write(EGRESS, SCHED_MIN_LEAD, SWAP_MIN_LEAD);
    sched_load(EGRESS, two);
    sched_write(EGRESS, SCHED_ENABLE, 1);
    first_start = ptp_now() + 3000;
    sched_commit_at(EGRESS, first_start);
    plan_table(EGRESS, first_start, two);
    start_injectors(1 << EGRESS);
    wait_ns(first_start + 1000);
    sched_check(EGRESS, SCHED_STATUS);

    note_phase("three-entry table pending behind the two-entry one");
    sched_load(EGRESS, three);
    second_start = ptp_now() + 3000;
    sched_commit_at(EGRESS, second_start);
    plan_table(EGRESS, second_start, three);
    sched_check(EGRESS, SCHED_STATUS);

    // The register port serves the write in the cycle after its setup cycle, and the write
    // time is ptp_time_ns two cycles before that
    swap = cm_sched_cycle_at(second_start) + 1;
    note_phase($sformatf("COMMIT to be served in the swap cycle %0d", swap));
    setup = swap - 1;
    third_start = cm_sched_ptp(setup - 1) + SWAP_LEAD;
    id = apb_submit(1'b1, reg_address(0, SCHED_COMMIT), int'(third_start[31:0]), 'hf, setup);
    plan_table(EGRESS, third_start, two);
    ready = -1;
    while (apb_completed < id) begin
      @(negedge clk);
      if (psel && penable && pready === 1'b1 && paddr == 16'(reg_address(0, SCHED_COMMIT))) ready = cycle;
    end
    apb_values.delete(id);
    if (ready - 2 != swap) begin
      tb_error($sformatf("sched_swap_commit: the COMMIT write was served in cycle %0d, the swap is in cycle %0d",
                         ready - 2, swap));
    end

    // Clear of the swap and of the check of the new commit, which ends 4 cycles after it
    repeat (12) @(negedge clk);
    sched_read(EGRESS, SCHED_STATUS, status);
    sched_read(EGRESS, SCHED_COUNT, count);
    bank = status[1];
    if (status[0] !== 1'b1 || status[2] !== 1'b1 || status[8] !== 1'b0) begin
      tb_error($sformatf("sched_swap_commit: STATUS %08x after the swap, PENDING and ACTIVE expected", status));
    end
    if (count[8:0] != 2 || count[24:16] != 3) begin
      tb_error($sformatf(
               "sched_swap_commit: TABLE_COUNT %08x after the swap, shadow count 2 and active count 3 expected",
               count));
    end

    wait_ns(third_start + 500);
    note_phase("two-entry table active again");
    sched_read(EGRESS, SCHED_STATUS, status);
    sched_read(EGRESS, SCHED_COUNT, count);
    if (status[0] !== 1'b0 || status[1] === bank || status[2] !== 1'b1 || status[8] !== 1'b0) begin
      tb_error($sformatf("sched_swap_commit: STATUS %08x after the new start, ACTIVE with the other bank expected",
                         status));
    end
    if (count[24:16] != 2) begin
      tb_error($sformatf("sched_swap_commit: TABLE_COUNT %08x after the new start, active count 2 expected", count));
    end
    wait_ns(third_start + 5000);
    sched_results("sched_swap_commit", 10);
  endtask

  // LINK FLAP RANDOM: random traffic on every port while downstream links go down for 10 to 50 cycles
  localparam int FLAPS_PER_PORT = 10;
  localparam longint FLAP_REPORT_BOUND = 2048;  // the testbench's own bound on the report once the partners are idle

  int flap_streams;
  longint flap_down_least;
  longint flap_down_most;

  task automatic flapper(input int port);
    for (int flap = 0; flap < FLAPS_PER_PORT; flap++) begin
      int down;
      longint from;
      repeat (rnd_range(TEST_STREAM, 150, 900)) @(negedge clk);
      down = rnd_range(TEST_STREAM, 10, 50);
      flap_link(port, down, from);
      while (link_state[port] == LINK_DOWN) @(negedge clk);
      @(negedge clk);
      if (verbose) $display("[%0d] port %0d down from cycle %0d", cycle, port, from);
      if (link_return[port] - from < flap_down_least) flap_down_least = link_return[port] - from;
      if (link_return[port] - from > flap_down_most) flap_down_most = link_return[port] - from;
    end
    flap_streams--;
  endtask

  task automatic test_link_flap_random();
    longint start;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_gap_pct[port]   = 10;
      tx_ready_pct[port] = 80;
    end
    flap_streams = 0;
    flap_down_least = 1000000;
    flap_down_most = 0;
    traffic_stop = 1'b0;
    start_traffic();
    repeat (1000) @(negedge clk);
    note_phase($sformatf("%0d flaps of every downstream link", FLAPS_PER_PORT));
    for (int port = 1; port < NUM_PORTS; port++) begin
      flap_streams++;
      fork
        automatic int target = port;
        flapper(target);
      join_none
    end
    while (flap_streams != 0) @(negedge clk);
    repeat (500) @(negedge clk);

    // Every port is reported up once its partner sends nothing more
    note_phase("traffic stopped");
    stop_traffic();
    wait_quiet();
    start = cycle;
    while (rx_fc_valid !== '1 && cycle - start <= FLAP_REPORT_BOUND) @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rx_fc_valid[port] !== 1'b1) begin
        tb_error($sformatf("port %0d not reported up %0d cycles after its partner went idle (link_state %0d)", port,
                           FLAP_REPORT_BOUND, link_state[port]));
      end
    end
    $display("STAT link_flap_random: links down for %0d to %0d cycles", flap_down_least, flap_down_most);
  endtask

  // FLUSH TAG REUSE: a read held at a stalled peer when its requester's link flaps, then a read with its tag
  localparam int REUSE_SOURCE = 1;
  localparam int REUSE_PEER = 2;
  localparam int REUSE_TAG = 'h30;
  localparam int REUSE_CPL_WAIT = 800;  // after the peer's return, for a stray completion to show

  // Where the new read goes: to the peer, 100 cycles or none before the peer's link goes down, or upstream
  localparam int REUSE_TO_PEER = 0;
  localparam int REUSE_TO_PEER_LATE = 1;
  localparam int REUSE_UPSTREAM = 2;

  function automatic int lower_address_of(input tlp_t completion);
    logic [31:0] word;
    word = completion.dw[2];
    return int'(word[6:0]);
  endfunction

  task automatic reuse_round(input int round, input int down_cycles, input int mode);
    tlp_t held;
    tlp_t fresh;
    int requester;
    int tag;
    int count;
    longint received;
    longint down;
    longint unsigned address;
    requester = own_id(REUSE_SOURCE, 0);
    tag = REUSE_TAG + round;
    note_phase($sformatf("round %0d: read to stalled port %0d, link of port %0d down for %0d cycles, new read %s",
                         round, REUSE_PEER, REUSE_SOURCE, down_cycles, (mode == REUSE_UPSTREAM) ? "upstream" :
                         $sformatf("to port %0d", REUSE_PEER)));

    // The old read waits in the peer's egress buffer behind tx_ready low
    tx_ready_pct[REUSE_PEER] = 0;
    address = mem_base(REUSE_PEER) + 'h9_0000 + 'h1000 * round;
    held = make_mem(1'b0, address + 'h24, 1, 0, 0, requester, tag);
    received = rx_tlps[REUSE_SOURCE];
    send(REUSE_SOURCE, held);
    wait_taken(REUSE_SOURCE, received + 1, "read to the stalled peer");
    repeat (200) @(negedge clk);
    if (tx_valid[REUSE_PEER] !== 1'b1 || tx_first_sop[REUSE_PEER] < rx_last_sop[REUSE_SOURCE]) begin
      tb_error($sformatf("round %0d: the read is not offered at port %0d, so it may not be in its egress buffer",
                         round, REUSE_PEER));
    end

    // The new read, with the same requester ID and tag, goes in the first cycle of rx_fc_valid
    if (mode == REUSE_UPSTREAM) address = ROOT_READ_ADDRESS + 'h1000 * round;
    fresh = make_mem(1'b0, address + 'h58, 1, 0, 0, requester, tag);
    rx_hold[REUSE_SOURCE] = 1'b1;
    send(REUSE_SOURCE, fresh);
    flap_link(REUSE_SOURCE, down_cycles, down);
    rx_hold[REUSE_SOURCE] = 1'b0;
    wait_link(REUSE_SOURCE, LINK_L0);
    wait_taken(REUSE_SOURCE, received + 2, "new read in the first cycle of rx_fc_valid");
    if (link_return[REUSE_SOURCE] - down != longint'(down_cycles)) begin
      tb_error($sformatf("port %0d: link_state was 0 for %0d cycles, %0d intended", REUSE_SOURCE,
                         link_return[REUSE_SOURCE] - down, down_cycles));
    end
    if (first_up_cycle[REUSE_SOURCE] != link_return[REUSE_SOURCE] + REPORT_CYCLES) begin
      tb_error($sformatf("port %0d: link_state left 0 in cycle %0d, rx_fc_valid rose in cycle %0d %s", REUSE_SOURCE,
                         link_return[REUSE_SOURCE], first_up_cycle[REUSE_SOURCE], "with nothing held for it"));
    end
    if (rx_first_sop[REUSE_SOURCE] != first_up_cycle[REUSE_SOURCE]) begin
      tb_error($sformatf("port %0d: rx_fc_valid rose in cycle %0d, the new read was taken in cycle %0d", REUSE_SOURCE,
                         first_up_cycle[REUSE_SOURCE], rx_first_sop[REUSE_SOURCE]));
    end

    // The peer goes down, which flushes every read routed to it
    case (mode)
      REUSE_TO_PEER: repeat (100) @(negedge clk);
      REUSE_TO_PEER_LATE: ;
      default: begin
        longint start;
        start = cycle;
        while (arrival(0, fresh) < 0 && cycle - start < 3000) @(negedge clk);
        if (arrival(0, fresh) < 0) tb_error($sformatf("the new read did not leave at port 0: %s", tlp_text(fresh)));
      end
    endcase
    link_drop(REUSE_PEER);
    repeat (20) @(negedge clk);
    link_restore(REUSE_PEER);
    tx_ready_pct[REUSE_PEER] = 100;
    if (mode == REUSE_UPSTREAM) send(0, make_cpl(1, ROOT_ID, CPL_SC, requester, tag, 0, 0));
    repeat (REUSE_CPL_WAIT) @(negedge clk);
    wait_quiet();

    // Exactly one completion with the tag reaches the returned link: the new read's
    count = 0;
    foreach (tx_log[REUSE_SOURCE][index]) begin
      tlp_t seen;
      seen = tx_log[REUSE_SOURCE][index];
      if (seen.nullify || class_of(seen) != CLASS_CPL || req_id_of(seen) != requester || tag_of(seen) != tag) continue;
      count++;
      if (cpl_status_of(seen) == CPL_UR && lower_address_of(seen) == int'(addr_of(held) & 'h7f)) begin
        tb_error($sformatf("round %0d: UR completion of the read from before the link went down: %s", round,
                           tlp_text(seen)));
      end else if (mode == REUSE_UPSTREAM ? cpl_status_of(seen) != CPL_SC :
                   cpl_status_of(seen) != CPL_UR || lower_address_of(seen) != int'(addr_of(fresh) & 'h7f)) begin
        tb_error($sformatf("round %0d: completion that is not the new read's %s: %s", round,
                           (mode == REUSE_UPSTREAM) ? "from the root" : "UR", tlp_text(seen)));
      end
    end
    if (count != 1) begin
      tb_error($sformatf("round %0d: %0d completions with tag %02x reached port %0d, 1 expected", round, count, tag,
                         REUSE_SOURCE));
    end
  endtask

  task automatic test_flush_tag_reuse();
    int down[3];
    int round;
    down = '{1, 2, 20};
    tx_log_enable = 1'b1;
    round = 0;
    foreach (down[index]) begin
      for (int mode = REUSE_TO_PEER; mode <= REUSE_UPSTREAM; mode++) begin
        reuse_round(round, down[index], mode);
        round++;
      end
    end
  endtask

  // BCAST LINK RETURN: a downstream link bounces under a steady stream of broadcasts from port 0
  localparam int BCAST_LEAD = 300;  // broadcasts before the link goes down
  localparam int BCAST_AFTER = 300;  // broadcasts after the report
  localparam longint BCAST_HOLD_LIMIT = 1000;  // from the link's return, the stream stops without a report
  localparam longint BCAST_FLUX = 4;  // a broadcast this close to a change of the report may go either way
  localparam longint BCAST_RETURN_LAG = 3;  // from the link's return to the first broadcast after it

  bit return_stop;
  tlp_t return_sent[$];
  longint return_sop[$];  // cycle in which port 0 took each broadcast

  // One broadcast waits at port 0's partner behind the one being sent, so the partner
  // starts each gap idle cycles after the one before. Every broadcast is a single beat.
  task automatic return_stream(input int gap);
    longint taken;
    traffic_streams++;
    taken = rx_tlps[0];
    while (!return_stop || return_sop.size() < return_sent.size()) begin
      if (!return_stop && rx_queue[0].size() == 0) begin
        tlp_t message;
        message = make_vendor_msg(ROUTE_BROADCAST, 0, 0, ROOT_ID, return_sent.size(), 0);
        message.idle_before = gap;
        send(0, message);
        return_sent.push_back(message);
      end
      @(negedge clk);
      while (rx_tlps[0] > taken) begin
        taken++;
        return_sop.push_back(rx_last_sop[0]);
      end
    end
    traffic_streams--;
  endtask

  // Waits for the report until the cycle limit and sends the write once the report is
  // more than BCAST_FLUX cycles old; report stays -1 without a report. The rising edge
  // that samples rx_fc_valid high records the report, so it is read a cycle later.
  task automatic bcast_write_after_report(input int port, input int peer, input tlp_t write, input longint limit,
                                          inout longint report);
    if (report >= 0) return;
    while (rx_fc_valid[port] !== 1'b1 && cycle < limit) @(negedge clk);
    if (rx_fc_valid[port] !== 1'b1) return;
    @(negedge clk);
    report = first_up_cycle[port];
    while (cycle <= report + BCAST_FLUX) @(negedge clk);
    send(peer, write);
  endtask

  task automatic bcast_return_round(input int port, input int gap);
    tlp_t write;
    int peer;
    int sent;
    int spaced;
    int while_down;
    int after_report;
    longint down;
    longint back;
    longint report;
    longint target;
    peer = (port == 1) ? 2 : 1;
    note_phase($sformatf("port %0d down for %0d cycles under broadcasts %0d cycles apart", port, RETURN_DOWN_CYCLES,
                         gap + 1));
    for (int index = 0; index < NUM_PORTS; index++) tx_log[index].delete();
    return_sent.delete();
    return_sop.delete();
    return_stop = 1'b0;
    fork
      return_stream(gap);
    join_none
    repeat (BCAST_LEAD) @(negedge clk);

    // The link goes down so that a broadcast arrives BCAST_RETURN_LAG cycles after link_state
    // leaves 0, well before the report. The hold is set just after a rising edge, so the next
    // edge is the first to sample link_state 0.
    sent = return_sop.size();
    while (return_sop.size() == sent) @(negedge clk);
    target = return_sop[sent];
    while (target - longint'(RETURN_DOWN_CYCLES) - BCAST_RETURN_LAG <= cycle + 1) target += longint'(gap) + 1;
    while (cycle < target - longint'(RETURN_DOWN_CYCLES) - BCAST_RETURN_LAG - 1) @(negedge clk);
    @(posedge clk);
    flap_link(port, RETURN_DOWN_CYCLES, down);
    while (link_state[port] == LINK_DOWN) @(negedge clk);
    @(negedge clk);
    back = link_return[port];
    if (back - down != longint'(RETURN_DOWN_CYCLES) || back + BCAST_RETURN_LAG != target) begin
      tb_error($sformatf("port %0d: link_state 0 from cycle %0d to %0d, intended %0d cycles ending in cycle %0d",
                         port, down, back, RETURN_DOWN_CYCLES, target - BCAST_RETURN_LAG));
    end

    // A posted write from a peer follows the report while the broadcasts go on. Without a
    // report the stream stops at the limit, and the write waits for a later report.
    write = make_mem(1'b1, mem_base(port) + 'h3_0000 + 'h40 * gap, 4, 0, 0, endpoint_id(peer), gap);
    report = -1;
    bcast_write_after_report(port, peer, write, back + BCAST_HOLD_LIMIT, report);
    if (report >= 0) repeat (BCAST_AFTER) @(negedge clk);
    return_stop = 1'b1;
    while (traffic_streams != 0) @(negedge clk);
    bcast_write_after_report(port, peer, write, back + BCAST_HOLD_LIMIT + FLAP_REPORT_BOUND, report);
    if (report < 0) begin
      tb_error($sformatf("port %0d: link_state left 0 in cycle %0d and the port was not reported up for %0d cycles",
                         port, back, BCAST_HOLD_LIMIT + FLAP_REPORT_BOUND));
    end else if (report != back + REPORT_CYCLES) begin
      tb_error($sformatf("port %0d: link_state left 0 in cycle %0d, rx_fc_valid rose in cycle %0d, not %0d, %s %0d %s",
                         port, back, report, back + REPORT_CYCLES, "under broadcasts", gap + 1, "cycles apart"));
    end
    wait_quiet();

    // The partner kept the intended pace
    spaced = 0;
    for (int index = 1; index < return_sop.size(); index++) begin
      if (return_sop[index] - return_sop[index-1] != longint'(gap) + 1) spaced++;
    end
    if (spaced != 0) begin
      tb_error($sformatf("port 0's partner sent %0d of %0d broadcasts other than %0d cycles after the one before",
                         spaced, return_sop.size() - 1, gap + 1));
    end

    // The slice is in reset from the cycle after link_state is seen 0, because the switch
    // registers it, so the window around the port going down is counted from that cycle.
    while_down = 0;
    after_report = 0;
    foreach (return_sent[index]) begin
      longint sop;
      sop = return_sop[index];
      if (report >= 0 && sop > report + BCAST_FLUX) begin
        after_report++;
        expect_arrival(port, return_sent[index],
                       $sformatf("broadcast taken in cycle %0d, after the report in cycle %0d,", sop, report));
      end else if (sop > down + 1 + BCAST_FLUX && (report < 0 || sop < report - BCAST_FLUX)) begin
        while_down++;
        if (arrival(port, return_sent[index]) >= 0) begin
          tb_error($sformatf("port %0d: a broadcast taken in cycle %0d left on it, its link went down in cycle %0d %s",
                             port, sop, down, (report < 0) ? "and it was never reported up" :
                             $sformatf("and it was reported up in cycle %0d", report)));
        end
      end
    end
    if (report == back + REPORT_CYCLES && (while_down == 0 || after_report == 0)) begin
      tb_error($sformatf("port %0d: %0d broadcasts arrived while it was down and %0d after its report, %s", port,
                         while_down, after_report, "at least one of each intended"));
    end
    if (report >= 0) begin
      if (rx_last_sop[peer] <= report + BCAST_FLUX) begin
        tb_error($sformatf("port %0d took the write in cycle %0d, port %0d was reported up in cycle %0d", peer,
                           rx_last_sop[peer], port, report));
      end
      expect_arrival(port, write, "posted write after the report");
    end
    $display("STAT bcast_link_return: port %0d, broadcasts %0d cycles apart, %s, %0d broadcasts while down, %0d after",
             port, gap + 1, (report < 0) ? "never reported up" : $sformatf("reported up %0d cycles after its return",
             report - back), while_down, after_report);
  endtask

  task automatic test_bcast_link_return();
    int gap[3];
    gap = '{16, 32, 64};
    tx_log_enable = 1'b1;
    for (int port = 1; port < NUM_PORTS; port++) begin
      foreach (gap[index]) bcast_return_round(port, gap[index]);
    end
  endtask

  // BCAST ALL DOWN: broadcasts while every downstream link, or some of them, is down
  localparam int DOWN_BCAST_TC = 4;  // TC_VC1 maps it to VC1, which port 0 has enabled
  localparam int DOWN_WRITE_TC = 5;  // posted writes on VC1, ordered with every VC1 broadcast
  localparam int BURST_LENGTH = 16;  // back-to-back broadcasts, within port 0's VC0 header credits
  localparam int BURST_DOWN_AFTER = 8;  // broadcasts of a burst taken before its port goes down

  int bcast_serial;
  int write_serial;
  tlp_t absent_tlp[$];  // must never leave at the port beside it
  int absent_port[$];

  function automatic tlp_t bcast_message(input int length, input int tc);
    int serial;
    serial = bcast_serial;
    bcast_serial++;
    return make_vendor_msg(ROUTE_BROADCAST, 0, length, own_id(0, serial / 256), serial % 256, tc);
  endfunction

  function automatic tlp_t bcast_write(input int port, input int length, input int tc);
    int serial;
    int slot;
    longint unsigned offset;
    serial = write_serial;
    write_serial++;
    slot = serial % 'h4_0000;
    offset = 'h20_0000 + 'h40 * longint'(slot);
    return make_mem(1'b1, mem_base(port) + offset, length, tc, 0, own_id(0, 4), serial % 256);
  endfunction

  function automatic bit [NUM_PORTS-1:0] ports_up();
    bit [NUM_PORTS-1:0] up;
    up = '0;
    for (int port = 1; port < NUM_PORTS; port++) up[port] = !link_hold_down[port];
    return up;
  endfunction

  function automatic void expect_absent(input int port, input tlp_t tlp);
    absent_tlp.push_back(tlp);
    absent_port.push_back(port);
  endfunction

  task automatic check_absent(input string what);
    foreach (absent_tlp[index]) begin
      if (arrival(absent_port[index], absent_tlp[index]) >= 0) begin
        tb_error($sformatf("%s: a TLP routed while port %0d was down left there: %s", what, absent_port[index],
                           tlp_text(absent_tlp[index])));
      end
    end
    absent_tlp.delete();
    absent_port.delete();
  endtask

  task automatic drop_links(input bit [NUM_PORTS-1:0] down);
    for (int port = 1; port < NUM_PORTS; port++) if (down[port]) link_hold_down[port] = 1'b1;
    for (int port = 1; port < NUM_PORTS; port++) if (down[port]) wait_link(port, LINK_DOWN);
    repeat (20) @(negedge clk);
  endtask

  // The switch holds nothing for a port whose link comes back here, so it must be
  // reported up exactly REPORT_CYCLES after link_state leaves 0.
  task automatic return_link(input int port, input string what);
    longint start;
    start = cycle;
    link_hold_down[port] = 1'b0;
    while (link_return[port] < start) @(negedge clk);
    while (rx_fc_valid[port] !== 1'b1 && cycle - link_return[port] <= FLAP_REPORT_BOUND) @(negedge clk);
    repeat (2) @(negedge clk);
    if (rx_fc_valid[port] !== 1'b1) begin
      tb_error($sformatf("%s: port %0d not reported up %0d cycles after its link_state left 0 in cycle %0d", what,
                         port, FLAP_REPORT_BOUND, link_return[port]));
    end else if (first_up_cycle[port] != link_return[port] + REPORT_CYCLES) begin
      tb_error($sformatf("%s: port %0d link_state left 0 in cycle %0d, rx_fc_valid rose in cycle %0d %s", what, port,
                         link_return[port], first_up_cycle[port], "with nothing held for it"));
    end
  endtask

  // Posted writes to every downstream port on both VCs, a mix of broadcasts with a
  // PME_Turn_Off, TLPs that end in the switch, and more writes, all back to back.
  // Each VC keeps its own order of writes and broadcasts at a port that is up.
  task automatic bcast_mix_round(input string what);
    bit [NUM_PORTS-1:0] up;
    tlp_t first[NUM_PORTS][2];
    tlp_t last[NUM_PORTS][2];
    tlp_t message[4];
    tlp_t list[$];
    int earlier;
    up = ports_up();
    note_phase($sformatf("%s: broadcast mix with downstream ports %b up", what, up[NUM_PORTS-1:1]));
    earlier = acks_upstream();
    for (int port = 1; port < NUM_PORTS; port++) begin
      first[port][0] = bcast_write(port, 4, 0);
      first[port][1] = bcast_write(port, 2, DOWN_WRITE_TC);
      send(0, first[port][0]);
      send(0, first[port][1]);
    end
    message[0] = bcast_message(0, 0);
    message[1] = bcast_message(2, DOWN_BCAST_TC);
    message[2] = bcast_message(1, 0);
    message[3] = bcast_message(0, DOWN_BCAST_TC);
    send(0, message[0]);
    send(0, message[1]);
    send(0, turn_off());
    send(0, message[2]);

    // A Type 1 vendor message routed locally and one to the upstream secondary bus end in
    // the switch, and a write to slot 0 of the upstream window is an unsupported request
    send(0, make_vendor_msg(ROUTE_LOCAL, 0, 0, own_id(0, 5), bcast_serial % 256, 0));
    send(0, make_vendor_msg(ROUTE_ID, sec_bus(0) << 8, 1, own_id(0, 5), bcast_serial % 256, DOWN_BCAST_TC));
    send(0, make_mem(1'b1, mem_base(0) + 'h300, 2, 0, 0, own_id(0, 5), bcast_serial % 256));
    send(0, message[3]);
    for (int port = 1; port < NUM_PORTS; port++) begin
      last[port][0] = bcast_write(port, 1, 0);
      last[port][1] = bcast_write(port, 8, DOWN_WRITE_TC);
      send(0, last[port][0]);
      send(0, last[port][1]);
    end

    // With no downstream port up the PME_TO_Ack goes at once, else once the partners answer
    wait_taken(0, rx_target(0), $sformatf("%s: broadcast mix", what));
    expect_acks(earlier, 1, 2000, $sformatf("%s: PME_Turn_Off with downstream ports %b up", what, up[NUM_PORTS-1:1]));
    wait_quiet();
    expect_credits_back(0, $sformatf("%s: broadcast mix", what));

    for (int port = 1; port < NUM_PORTS; port++) begin
      if (up[port]) begin
        list = '{first[port][0], message[0], message[2], last[port][0]};
        expect_order(port, list, $sformatf("%s, VC0", what));
        list = '{first[port][1], message[1], message[3], last[port][1]};
        expect_order(port, list, $sformatf("%s, VC1", what));
      end else begin
        foreach (message[index]) expect_absent(port, message[index]);
        for (int vc = 0; vc < 2; vc++) begin
          expect_absent(port, first[port][vc]);
          expect_absent(port, last[port][vc]);
        end
      end
    end
  endtask

  // Brings the downstream links back one at a time, with a broadcast mix after each
  task automatic return_one_by_one(input string what, input bit mix);
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (!link_hold_down[port]) continue;
      return_link(port, what);
      if (mix) bcast_mix_round($sformatf("%s, port %0d back", what, port));
    end
    repeat (100) @(negedge clk);
    check_absent(what);
  endtask

  // Taken cycle of each TLP that port 0 takes from now on, one per cycle at most
  longint burst_sop[$];

  task automatic watch_burst(input int count);
    longint base;
    longint start;
    base = rx_tlps[0];
    start = cycle;
    burst_sop.delete();
    while (burst_sop.size() < count && cycle - start < 2000) begin
      @(negedge clk);
      if (rx_tlps[0] - base > longint'(burst_sop.size()) + 1) begin
        tb_error("burst: port 0 took two TLPs between two falling edges");
        return;
      end
      if (rx_tlps[0] - base > longint'(burst_sop.size())) burst_sop.push_back(rx_last_sop[0]);
    end
    if (burst_sop.size() < count) tb_error($sformatf("burst: %0d of %0d broadcasts taken", burst_sop.size(), count));
  endtask

  // A burst of broadcasts without data, the first taken lead cycles before the port's
  // report is due, so that those taken before it go nowhere, or only to other, and the
  // later ones go to the port too. A write to the port follows them.
  task automatic burst_report_round(input int round, input int port, input int other, input int lead,
                                    input bit stall_other);
    tlp_t burst[$];
    tlp_t after;
    tlp_t list[$];
    longint due;
    longint report;
    string what;
    what = $sformatf("burst round %0d", round);
    note_phase($sformatf("%s: port %0d reported up inside a burst of %0d broadcasts, %s", what, port, BURST_LENGTH,
                         (other == 0) ? "no other port up" : $sformatf("port %0d up%s", other, stall_other ?
                         " and stalled" : "")));
    expect_credits_back(0, $sformatf("%s, before the link returns", what));
    for (int index = 0; index < BURST_LENGTH; index++) burst.push_back(bcast_message(0, 0));
    after = bcast_write(port, 2, 0);
    rx_hold[0] = 1'b1;
    foreach (burst[index]) send(0, burst[index]);
    send(0, after);
    if (stall_other) tx_ready_pct[other] = 0;

    due = cycle;
    link_hold_down[port] = 1'b0;
    while (link_return[port] < due) @(negedge clk);
    report = link_return[port] + REPORT_CYCLES;
    due = report - longint'(lead);
    if (cycle > due - 1) tb_error($sformatf("%s: the burst cannot start %0d cycles before the report", what, lead));
    while (cycle < due - 1) @(negedge clk);
    rx_hold[0] = 1'b0;
    watch_burst(BURST_LENGTH);
    if (stall_other) begin
      repeat (200) @(negedge clk);
      tx_ready_pct[other] = 100;
    end
    wait_taken(0, rx_target(0), what);
    wait_quiet();
    expect_credits_back(0, what);

    while (rx_fc_valid[port] !== 1'b1 && cycle - report <= FLAP_REPORT_BOUND) @(negedge clk);
    repeat (2) @(negedge clk);
    if (rx_fc_valid[port] !== 1'b1) begin
      tb_error($sformatf("%s: port %0d not reported up %0d cycles after its link_state left 0 in cycle %0d", what, port,
                         FLAP_REPORT_BOUND, link_return[port]));
    end else if (first_up_cycle[port] != report) begin
      tb_error($sformatf("%s: port %0d link_state left 0 in cycle %0d, rx_fc_valid rose in cycle %0d under a burst %s",
                         what, port, link_return[port], first_up_cycle[port], "of broadcasts"));
    end
    $display("[%0d] %s: report due in cycle %0d, broadcasts taken in cycles %0d to %0d", cycle, what, report,
             burst_sop[0], burst_sop[burst_sop.size()-1]);

    // Copies at the returning port, judged by its report due 10 cycles after the link
    list.delete();
    foreach (burst_sop[index]) begin
      if (burst_sop[index] < report - 4 && arrival(port, burst[index]) >= 0) begin
        tb_error($sformatf("%s: broadcast %0d, taken in cycle %0d, left at port %0d, reported up in cycle %0d", what,
                           index, burst_sop[index], port, report));
      end
      if (burst_sop[index] > report + 4) list.push_back(burst[index]);
    end
    list.push_back(after);
    expect_order(port, list, $sformatf("%s at the returning port", what));
    if (other != 0) begin
      list = burst;
      expect_order(other, list, $sformatf("%s at port %0d", what, other));
    end
  endtask

  // A burst of broadcasts to the only port up, whose partner takes nothing, and its link
  // goes down in the middle of the burst. No copy may leave there, and the copies held
  // for it are flushed, which gives port 0 its credits back.
  task automatic burst_down_round(input int round, input int port);
    tlp_t burst[$];
    tlp_t list[$];
    tlp_t first;
    tlp_t after;
    tlp_t message;
    longint base;
    string what;
    what = $sformatf("down round %0d", round);
    note_phase($sformatf("%s: port %0d stalled and down after %0d of %0d broadcasts", what, port, BURST_DOWN_AFTER,
                         BURST_LENGTH));
    tx_ready_pct[port] = 0;
    for (int index = 0; index < BURST_LENGTH; index++) begin
      burst.push_back((index % 4 == 3) ? bcast_message(1, DOWN_BCAST_TC) : bcast_message(0, 0));
    end
    base = rx_tlps[0];
    foreach (burst[index]) send(0, burst[index]);
    while (rx_tlps[0] < base + longint'(BURST_DOWN_AFTER)) @(negedge clk);
    link_hold_down[port] = 1'b1;
    wait_link(port, LINK_DOWN);
    wait_taken(0, rx_target(0), what);
    tx_ready_pct[port] = 100;
    wait_quiet();
    expect_credits_back(0, $sformatf("%s, copies flushed", what));
    foreach (burst[index]) expect_absent(port, burst[index]);

    return_link(port, what);
    first = bcast_write(port, 4, 0);
    message = bcast_message(2, 0);
    after = bcast_write(port, 1, 0);
    send(0, first);
    send(0, message);
    send(0, after);
    wait_quiet();
    list = '{first, message, after};
    expect_order(port, list, $sformatf("%s after the return", what));
    check_absent(what);
  endtask

  task automatic test_bcast_all_down();
    bit [NUM_PORTS-1:0] everyone;
    bit [NUM_PORTS-1:0] up;
    int last;
    last = NUM_PORTS - 1;
    everyone = '1;
    everyone[0] = 1'b0;
    tx_log_enable = 1'b1;
    bcast_serial = 0;
    write_serial = 0;

    // Every downstream link down, then back one at a time
    drop_links(everyone);
    bcast_mix_round("every link down");
    bcast_mix_round("every link down again");
    return_one_by_one("links back one by one", 1'b1);

    // Every other size of target set, the ports up rotating
    for (int size = 1; size < last; size++) begin
      up = '0;
      for (int index = 0; index < size; index++) up[1+(size+index)%last] = 1'b1;
      drop_links(everyone & ~up);
      bcast_mix_round($sformatf("%0d of %0d ports up", size, last));
      return_one_by_one($sformatf("%0d of %0d ports up", size, last), 1'b0);
    end

    // A report inside a burst, alone, beside a port that is up, and beside a stalled one
    for (int round = 0; round < 4; round++) begin
      int port;
      int other;
      port  = 1 + round % last;
      other = (round < 2) ? 0 : 1 + (round + 1) % last;
      drop_links(everyone & ~(other == 0 ? '0 : 1 << other));
      burst_report_round(round, port, other, (round % 2 == 0) ? 8 : 6, round == 3);
      return_one_by_one($sformatf("burst round %0d", round), 1'b0);
    end

    // A link down inside a burst held at its port
    for (int round = 0; round < 2; round++) begin
      int port;
      port = last - round;
      drop_links(everyone & ~(1 << port));
      burst_down_round(round, port);
      return_one_by_one($sformatf("down round %0d", round), 1'b0);
    end

    note_phase("every port up");
    bcast_mix_round("every link back");
    check_absent("end");
  endtask

  // BCAST FLAP RANDOM: random broadcasts and writes from port 0 while downstream links flap
  localparam int BCAST_FLAPS = 30;  // per downstream port

  bit bcast_stream_stop;
  int bcast_flappers;
  longint bcast_report_least;
  longint bcast_report_most;
  int bcast_sent;
  int bcast_writes;

  // Flaps of 1 to 40 cycles; the next waits for the report, which the testbench bounds
  task automatic bcast_flapper(input int port, input longint unsigned state);
    for (int flap = 0; flap < BCAST_FLAPS; flap++) begin
      longint from;
      longint back;
      repeat (rnd_between(state, 20, 400)) @(negedge clk);
      flap_link(port, rnd_between(state, 1, 40), from);
      while (link_return[port] < from) @(negedge clk);
      back = link_return[port];
      while (rx_fc_valid[port] !== 1'b1 && cycle - back <= FLAP_REPORT_BOUND) @(negedge clk);
      repeat (2) @(negedge clk);
      if (rx_fc_valid[port] !== 1'b1) begin
        tb_error($sformatf("port %0d not reported up %0d cycles after its link_state left 0 in cycle %0d", port,
                           FLAP_REPORT_BOUND, back));
        continue;
      end
      if (first_up_cycle[port] - back < REPORT_CYCLES) begin
        tb_error($sformatf("port %0d reported up in cycle %0d, %0d cycles after its link_state left 0", port,
                           first_up_cycle[port], first_up_cycle[port] - back));
      end
      if (first_up_cycle[port] - back < bcast_report_least) bcast_report_least = first_up_cycle[port] - back;
      if (first_up_cycle[port] - back > bcast_report_most) bcast_report_most = first_up_cycle[port] - back;
    end
    bcast_flappers--;
  endtask

  // Broadcasts of any TC, with and without data, and writes to the ports reported up,
  // so that only the broadcasts could hold a returning port's report
  task automatic bcast_stream(input longint unsigned state);
    traffic_streams++;
    while (!bcast_stream_stop) begin
      repeat (rnd_between(state, 0, 40)) @(negedge clk);
      if (rnd_chance(state, 60)) begin
        send(0, bcast_message(rnd_chance(state, 50) ? 0 : rnd_between(state, 1, 16), rnd_between(state, 0, 7)));
        bcast_sent++;
      end else begin
        int port;
        int length;
        port = rnd_between(state, 1, NUM_PORTS - 1);
        length = rnd_between(state, 1, 16);
        if (rx_fc_valid[port] === 1'b1) begin
          send(0, bcast_write(port, length, rnd_between(state, 0, 7)));
          bcast_writes++;
        end
      end
    end
    traffic_streams--;
  endtask

  task automatic test_bcast_flap_random();
    longint unsigned state;
    longint start;
    tlp_t final_message;
    tx_log_enable = 1'b1;
    bcast_serial = 0;
    write_serial = 0;
    bcast_sent = 0;
    bcast_writes = 0;
    bcast_report_least = 1000000;
    bcast_report_most = 0;
    bcast_stream_stop = 1'b0;

    // Each process draws from its own copy of the test stream, so the run repeats
    note_phase($sformatf("%0d flaps of every downstream link under a broadcast stream", BCAST_FLAPS));
    state = rng_state[TEST_STREAM];
    fork
      bcast_stream(state ^ 64'h5bd1_e995_0000_0001);
    join_none
    bcast_flappers = 0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      bcast_flappers++;
      fork
        automatic int target = port;
        automatic longint unsigned seed_state = state ^ (64'h9e37_79b9_0000_0000 * (longint'(target) + 1));
        bcast_flapper(target, seed_state);
      join_none
    end
    while (bcast_flappers != 0) @(negedge clk);
    repeat (200) @(negedge clk);

    note_phase("stream stopped, every link up");
    bcast_stream_stop = 1'b1;
    while (traffic_streams != 0) @(negedge clk);
    wait_quiet();
    start = cycle;
    while (rx_fc_valid !== '1 && cycle - start <= FLAP_REPORT_BOUND) @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rx_fc_valid[port] !== 1'b1) begin
        tb_error($sformatf("port %0d not reported up %0d cycles after the stream stopped (link_state %0d)", port,
                           FLAP_REPORT_BOUND, link_state[port]));
      end
    end

    final_message = bcast_message(4, 0);
    send(0, final_message);
    wait_quiet();
    for (int port = 1; port < NUM_PORTS; port++) expect_arrival(port, final_message, "final broadcast");
    $display("STAT bcast_flap_random: %0d broadcasts, %0d writes, reports %0d to %0d cycles after the link", bcast_sent,
             bcast_writes, bcast_report_least, bcast_report_most);
  endtask

  // SET-UP
  function automatic void setup_return_test();
    case (test_name)
      "cpl_after_link_up", "ur_after_link_up": train_cycles[RETURN_PORT] = 1;
      "flush_tag_reuse": train_cycles[REUSE_SOURCE] = 0;
      "sched_swap_commit": setup_sched_test();
      "link_flap_random": for (int port = 1; port < NUM_PORTS; port++) train_cycles[port] = 1;
      "bcast_link_return": begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          tx_pace[port] = 1'b0;
          if (port != 0) train_cycles[port] = 1;
          for (int vc = 0; vc < NUM_VC; vc++) begin
            for (int kind = 0; kind < NUM_FC_TYPES; kind++) partner_infinite[port][vc][kind] = 1'b1;
          end
        end
      end
      "bcast_all_down": begin
        rx_pace[0] = 1'b0;
        for (int port = 1; port < NUM_PORTS; port++) pme_answer[port] = 1'b1;
      end
      "bcast_flap_random": begin
        rx_pace[0] = 1'b0;
        for (int port = 1; port < NUM_PORTS; port++) train_cycles[port] = 0;
      end
      default: ;
    endcase
  endfunction
