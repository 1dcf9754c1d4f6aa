// Link-down flush, reset, egress stall and ordering-case tests, included in tb_tests.

  // FLUSH HELPERS
  localparam int OWN_DEVICE = 8;  // device numbers of the tests' own requesters

  // An ID of port's range that random traffic never uses with a tag above CFG_TAG_FIRST
  function automatic int own_id(input int port, input int index);
    return (port == 0) ? OWN_DEVICE + index : endpoint_id(port) | (OWN_DEVICE + index);
  endfunction

  // The status field alone of the word is read, and an int indexes the per-port log
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int cpl_status_of(input tlp_t tlp);
    logic [31:0] word;
    word = tlp.dw[1];
    return int'(word[15:13]);
  endfunction

  // Index of a good completion to req_id and tag that left at port, or -1
  function automatic int find_completion(input int port, input int req_id, input int tag, input int status);
    for (int index = 0; index < tx_log[port].size(); index++) begin
      tlp_t seen;
      seen = tx_log[port][index];
      if (seen.nullify || class_of(seen) != CLASS_CPL) continue;
      if (req_id_of(seen) == req_id && tag_of(seen) == tag && cpl_status_of(seen) == status) return index;
    end
    return -1;
  endfunction

  // TLPs that a port's partner has taken or will take before anything pushed later
  function automatic longint rx_target(input int port);
    return rx_tlps[port] + longint'(rx_queue[port].size()) + (rx_busy[port] ? 1 : 0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic wait_taken(input int port, input longint target, input string what);
    longint start;
    start = cycle;
    while (rx_tlps[port] < target) begin
      @(negedge clk);
      if (cycle - start > 5000) begin
        tb_error($sformatf("%s: port %0d took %0d of %0d TLPs", what, port, rx_tlps[port], target));
        return;
      end
    end
  endtask

  // A port is not reported up for at least 10 cycles after its link_state leaves 0, and
  // sends nothing until then. The watch starts a few cycles after the link went down,
  // because the switch registers link_state, and ends 8 cycles after it leaves 0.
  task automatic watch_tx_quiet(input int port);
    longint up_since;
    up_since = -1;
    repeat (4) @(posedge clk);
    forever begin
      @(posedge clk);
      if (tx_valid[port] === 1'b1) begin
        tb_error($sformatf("port %0d: tx_valid before the port can be reported up after its link went down", port));
        break;
      end
      if (link_state[port] == LINK_DOWN) up_since = -1;
      else if (up_since < 0) up_since = cycle;
      else if (cycle - up_since >= 8) break;
    end
  endtask

  task automatic link_drop(input int port);
    link_hold_down[port] = 1'b1;
    wait_link(port, LINK_DOWN);
    fork
      watch_tx_quiet(port);
    join_none
  endtask

  task automatic link_restore(input int port);
    link_recovery[port] = 1'b0;
    link_hold_down[port] = 1'b0;
    wait_link(port, LINK_L0);
  endtask

  // TLPs routed to a returned port before it is reported up are flushed, and the
  // report waits for the flush, so new traffic to it starts only after this.
  task automatic settle_after_return();
    repeat (300) @(negedge clk);
  endtask

  // Random traffic among the ports other than avoid, which it neither leaves from nor goes to
  task automatic side_traffic(input int avoid, input int depth);
    traffic_streams++;
    while (!traffic_stop) begin
      @(negedge clk);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port == avoid) continue;
        while (link_up[port] && rx_queue[port].size() < depth) begin
          int dest;
          do dest = pick_dest(rng_state[TEST_STREAM], port); while (dest == avoid);
          send(port, random_tlp(rng_state[TEST_STREAM], port, dest, MIX_RANDOM));
        end
      end
    end
    traffic_streams--;
  endtask

  task automatic start_side_traffic(input int avoid);
    fork
      side_traffic(avoid, 2);
    join_none
  endtask

  // A request sent towards a port that goes down, and where its answer must show
  typedef struct {
    int     source;
    tlp_t   tlp;
    longint order;  // the source's TLP count once this one is taken, 0 when surely taken
  } pending_t;

  // TLPs every port had taken just before a link was taken down
  typedef longint taken_t[NUM_PORTS];

  function automatic taken_t taken_now();
    taken_t taken;
    for (int port = 0; port < NUM_PORTS; port++) taken[port] = rx_tlps[port];
    return taken;
  endfunction

  // Requests taken before the egress went down: each leaves there before the
  // link went down, or is completed with UR to its requester, never both.
  // A TLP still at its partner then, held back by the switch's credits, is left to the model.
  task automatic check_flushed(input int egress, input int mark_down, input taken_t taken, input pending_t list[$],
                               input string what);
    foreach (list[index]) begin
      int position;
      int answer;
      tlp_t tlp;
      tlp = list[index].tlp;
      if (list[index].order > taken[list[index].source]) continue;
      position = arrival(egress, tlp);
      if (position >= mark_down) begin
        tb_error($sformatf("%s: sent at port %0d after its link went down: %s", what, egress, tlp_text(tlp)));
      end
      if (class_of(tlp) != CLASS_NP) continue;
      answer = find_completion(list[index].source, req_id_of(tlp), tag_of(tlp), CPL_UR);
      if (position >= 0 && position < mark_down && answer >= 0) begin
        tb_error($sformatf("%s: request sent at port %0d and also completed with UR: %s", what, egress, tlp_text(tlp)));
      end else if (position < 0 && answer < 0) begin
        tb_error($sformatf(
                 "%s: flushed request not completed with UR at port %0d: %s", what, list[index].source, tlp_text(tlp)));
      end
    end
  endtask

  // FLUSH RETURN: the link comes back before the flushed queues have drained
  function automatic void return_plan(inout pending_t list[$], input int egress, input int peer, input int round);
    /*verilator no_inline_task*/
    pending_t entry;
    int tag;
    tag = CFG_TAG_FIRST + round;
    for (int index = 0; index < 4; index++) begin
      longint unsigned address;
      address = mem_base(egress) + 'h10_0000 + 'h1000 * (longint'(16 * round) + longint'(index));
      entry.source = 0;
      entry.tlp = make_mem(1'b1, address, (index % 2 == 0) ? 16 : 128, 0, 0, own_id(0, index), tag);
      list.push_back(entry);
      entry.tlp = make_mem(1'b0, address + 'h800, 4, (index == 3) ? 7 : 0, 0, own_id(0, index), tag);
      list.push_back(entry);
      entry.source = peer;
      entry.tlp = make_mem(1'b0, address + 'hc00, 2, 0, 0, own_id(peer, index), tag);
      list.push_back(entry);
    end
    entry.source = 0;
    entry.tlp = make_cpl(8, ROOT_ID, CPL_SC, endpoint_id(egress) | 'h40, tag, 0, 0);
    list.push_back(entry);
    entry.tlp = make_io(1'b0, io_base(egress) + 4 * round, own_id(0, 5), tag, 0);
    list.push_back(entry);
    entry.source = peer;
    entry.tlp = make_mem(1'b1, pref_base(egress) + 'h1000 * round, 64, 0, 0, own_id(peer, 5), tag);
    list.push_back(entry);
    entry.tlp = make_cpl(4, endpoint_id(peer), CPL_SC, endpoint_id(egress) | 'h41, tag, 0, 0);
    list.push_back(entry);
  endfunction

  // The switch may hold back the credits of a source while an egress is stalled. TLPs
  // that have not started by then are withdrawn, because one that arrives as the port
  // comes back may be forwarded or flushed.
  task automatic send_pending(inout pending_t list[$]);
    longint start;
    bit all_taken;
    foreach (list[index]) begin
      send(list[index].source, list[index].tlp);
      list[index].order = rx_target(list[index].source);
    end
    start = cycle;
    do begin
      @(negedge clk);
      all_taken = 1'b1;
      foreach (list[index]) if (rx_tlps[list[index].source] < list[index].order) all_taken = 1'b0;
    end while (!all_taken && cycle - start < 3000);
    if (all_taken) return;
    for (int index = list.size() - 1; index >= 0; index--) begin
      int source;
      source = list[index].source;
      for (int queued = 0; queued < rx_queue[source].size(); queued++) begin
        if (same_tlp(rx_queue[source][queued], list[index].tlp)) begin
          rx_queue[source].delete(queued);
          list.delete(index);
          break;
        end
      end
    end
    $display("[%0d] NOTE TLPs held back by the switch's credits were withdrawn, %0d remain", cycle, list.size());

    // Deleting a TLP moves nothing ahead of it, so the counts of the rest still hold
    start = cycle;
    do begin
      @(negedge clk);
      all_taken = 1'b1;
      foreach (list[index]) if (rx_tlps[list[index].source] < list[index].order) all_taken = 1'b0;
    end while (!all_taken && cycle - start < 1000);
    if (!all_taken) tb_error("a TLP that had started at its partner was never taken");
  endtask

  // A read that arrives while the link is down, and one whose first beat arrives in the first
  // cycles of L0, when the port cannot yet be reported up; both are completed with UR.
  task automatic routed_while_down(inout pending_t list[$], input int egress, input int peer, input int round);
    pending_t entry;
    longint start;
    entry.source = peer;
    entry.order = 0;
    repeat (10) @(negedge clk);
    entry.tlp = make_mem(1'b0, mem_base(egress) + 'h18_0000 + 'h1000 * round, 1, 0, 0, own_id(peer, 6),
                         CFG_TAG_FIRST + round);
    rx_queue[peer].push_front(entry.tlp);
    list.push_back(entry);
    start = cycle;
    while (rx_queue[peer].size() != 0 && same_tlp(rx_queue[peer][0], entry.tlp)) begin
      @(negedge clk);
      if (cycle - start > 2000) begin
        tb_error($sformatf("port %0d never sent the read to a down port", peer));
        break;
      end
    end
    rx_hold[peer] = 1'b1;
    while (rx_busy[peer]) @(negedge clk);
    entry.tlp = make_mem(1'b0, mem_base(egress) + 'h18_0800 + 'h1000 * round, 1, 0, 0, own_id(peer, 7),
                         CFG_TAG_FIRST + round);
    rx_queue[peer].push_front(entry.tlp);
    list.push_back(entry);
    repeat (30) @(negedge clk);
    link_hold_down[egress] = 1'b0;
    while (link_state[egress] != LINK_L0) @(negedge clk);
    rx_hold[peer] = 1'b0;
    wait_link(egress, LINK_L0);
  endtask

  task automatic test_flush_return();
    int egress;
    int peer;
    egress = 1;
    peer = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_gap_pct[port] = 10;
      if (port != egress) tx_ready_pct[port] = 70;
    end
    traffic_stop = 1'b0;
    start_side_traffic(egress);

    // Stalled egress, slowly draining egress, and a down time of one cycle or many
    for (int round = 0; round < 4; round++) begin
      pending_t list[$];
      int mark_down;
      taken_t taken;
      note_phase($sformatf("flush return round %0d", round));
      tx_ready_pct[egress] = (round % 2 == 0) ? 0 : 5;
      return_plan(list, egress, peer, round);
      send_pending(list);
      repeat (200) @(negedge clk);
      taken = taken_now();
      mark_down = tx_log[egress].size();
      link_drop(egress);
      if (round < 2) begin
        repeat (1) @(negedge clk);
        link_restore(egress);
      end else begin
        routed_while_down(list, egress, peer, round);
      end
      tx_ready_pct[egress] = 100;
      settle_after_return();

      // Fresh TLPs after the return must leave, the old ones never
      send_expect(0, egress, make_mem(1'b1, mem_base(egress) + 'h20_0000 + 'h1000 * round, 32, 0, 0, own_id(0, 6),
                                      CFG_TAG_FIRST + round));
      send_expect(peer, egress, make_mem(1'b1, mem_base(egress) + 'h28_0000 + 'h1000 * round, 128, 0, 0, own_id(
                                         peer, 6), CFG_TAG_FIRST + round));
      send_expect(0, egress, make_mem(1'b0, mem_base(egress) + 'h30_0000 + 'h1000 * round, 8, 0, 0, own_id(0, 6),
                                      CFG_TAG_FIRST + round));
      repeat (1500) @(negedge clk);
      check_flushed(egress, mark_down, taken, list, "flush return");
      check_arrivals("TLP sent after the link came back");
    end
    stop_traffic();
  endtask

  // FLUSH STALL: reads held in the egress by tx_ready or Recovery when the link goes down
  task automatic test_flush_stall();
    int egress;
    int peer;
    egress = 1;
    peer = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_gap_pct[port] = 10;
      if (port != egress) tx_ready_pct[port] = 70;
    end
    traffic_stop = 1'b0;
    start_side_traffic(egress);

    // Modes: tx_ready low, Recovery, a slow drain stopped halfway
    for (int round = 0; round < 6; round++) begin
      pending_t list[$];
      pending_t entry;
      int mode;
      int mark_down;
      taken_t taken;
      mode = round % 3;
      note_phase($sformatf("flush stall round %0d mode %0d", round, mode));
      if (mode == 0) tx_ready_pct[egress] = 0;
      if (mode == 1) begin
        link_recovery[egress] = 1'b1;
        wait_link(egress, LINK_RECOVERY);
      end
      if (mode == 2) tx_ready_pct[egress] = 3;
      for (int index = 0; index < 8; index++) begin
        longint unsigned address;
        address = mem_base(egress) + 'h40_0000 + 'h1000 * (longint'(16 * round) + longint'(index));
        entry.source = (index % 2 == 0) ? 0 : peer;
        entry.tlp = make_mem(1'b0, address, 1 + index, (index == 7) ? 6 : 0, 0, own_id(entry.source, index),
                             CFG_TAG_FIRST + round);
        list.push_back(entry);
        if (index % 3 == 1) begin
          entry.tlp = make_mem(1'b1, address + 'h800, 32, 0, 0, own_id(entry.source, index), CFG_TAG_FIRST + round);
          list.push_back(entry);
        end
      end
      send_pending(list);
      repeat ((mode == 2) ? 300 : 100) @(negedge clk);
      if (mode == 2) tx_ready_pct[egress] = 0;
      repeat (50) @(negedge clk);
      taken = taken_now();
      mark_down = tx_log[egress].size();
      link_drop(egress);
      repeat (20) @(negedge clk);
      link_restore(egress);
      tx_ready_pct[egress] = 100;
      repeat (1500) @(negedge clk);
      check_flushed(egress, mark_down, taken, list, "flush stall");
    end
    stop_traffic();
  endtask

  // FLUSH CFG WAIT: the local port holds configuration requests for want of completion credit
  task automatic queue_to_stalled(inout pending_t list[$], input int egress, input int peer, input int round);
    pending_t batch[$];
    pending_t entry;

    // Only the first round queues reads from the root, so at most three of its flushed
    // reads wait with the configuration completions for its credit.
    for (int index = 0; index < 6; index++) begin
      longint unsigned address;
      address = mem_base(egress) + 'h50_0000 + 'h1000 * (longint'(8 * round) + longint'(index));
      entry.source = (index < 3) ? 0 : peer;
      if (entry.source == peer || round == 0) begin
        entry.tlp = make_mem(1'b0, address, 4, 0, 0, own_id(entry.source, index), CFG_TAG_FIRST + round);
        batch.push_back(entry);
      end
      entry.tlp = make_mem(1'b1, address + 'h400, 16, 0, 0, own_id(entry.source, index), CFG_TAG_FIRST + round);
      batch.push_back(entry);
    end
    send_pending(batch);
    foreach (batch[index]) list.push_back(batch[index]);
  endtask

  task automatic test_flush_cfg_wait();
    int egress;
    int peer;
    int tags[$];
    pending_t list[$];
    int mark_down[2];
    taken_t taken[2];
    int first_of_round[3];
    egress = 1;
    peer = NUM_PORTS - 1;
    tx_log_enable = 1'b1;

    // Configuration reads of every function; only one completion can leave
    note_phase("configuration reads without completion credit");
    for (int func = 0; func < NUM_PORTS; func++) begin
      tlp_t request;
      request = cfg_request(1'b0, func, 'h000, 0, 'hf);
      tags.push_back(tag_of(request));
      send(0, request);
    end

    // Round 0 takes the link down, round 1 asks for it through a Secondary Bus Reset
    for (int round = 0; round < 2; round++) begin
      longint base;
      note_phase($sformatf("flush behind configuration round %0d", round));
      tx_ready_pct[egress] = 0;
      first_of_round[round] = list.size();
      queue_to_stalled(list, egress, peer, round);
      repeat (200) @(negedge clk);
      taken[round] = taken_now();
      mark_down[round] = tx_log[egress].size();
      if (round == 0) begin
        link_drop(egress);
        repeat (30) @(negedge clk);
        link_restore(egress);
      end else begin
        apb_write(reg_address(egress, CFG_BRIDGE_CONTROL), BRIDGE_SBR);
        wait_link(egress, LINK_DOWN);
        fork
          watch_tx_quiet(egress);
        join_none
        repeat (30) @(negedge clk);
        apb_write(reg_address(egress, CFG_BRIDGE_CONTROL), 0);
        wait_link(egress, LINK_L0);
      end
      tx_ready_pct[egress] = 100;
      settle_after_return();

      // The port is reported up again and carries new TLPs while the root still withholds credit
      base = tx_good[egress];
      send_expect(peer, egress, make_mem(1'b1, mem_base(egress) + 'h58_0000 + 'h1000 * round, 16, 0, 0, own_id(peer, 7),
                                         CFG_TAG_FIRST + round));
      wait_good(egress, base + 1, 3000, "write to the returned port while the root withholds completion credit");
    end
    first_of_round[2] = list.size();

    // The root's credit returns, and every request completes
    note_phase("completion credit returned to the switch");
    credit_hold[0] = 1'b0;
    partner_grant[0][0][FC_CPLH] += 2 * NUM_PORTS + 8;
    partner_grant[0][0][FC_CPLD] += 2 * NUM_PORTS + 8;
    foreach (tags[index]) wait_root_cpl(tags[index]);
    repeat (1500) @(negedge clk);
    for (int round = 0; round < 2; round++) begin
      pending_t part[$];
      for (int index = first_of_round[round]; index < first_of_round[round+1]; index++) part.push_back(list[index]);
      check_flushed(egress, mark_down[round], taken[round], part, $sformatf("flush behind configuration round %0d",
                                                                             round));
    end
    check_arrivals("write after the link came back");
  endtask

  // FLUSH ACCEPTED: a 512-byte write behind another TLP on its ingress stream when its egress goes down and up
  task automatic test_flush_accepted();
    int egress;
    int source;
    int slow;
    egress = 1;
    source = 2;
    slow = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    for (int round = 0; round < 16; round++) begin
      tlp_t ahead;
      tlp_t write;
      tlp_t fresh;
      int mark_down;
      longint target;
      note_phase($sformatf("flush accepted round %0d", round));
      tx_ready_pct[slow] = (round % 2 == 0) ? 4 : 15;
      ahead = make_mem(1'b1, mem_base(slow) + 'h60_0000 + 'h1000 * round, 128, 0, 0, own_id(source, 0), round);
      write = make_mem(1'b1, mem_base(egress) + 'h60_0000 + 'h1000 * round, 128, 0, 0, own_id(source, 1), round);
      if (round >= 8) write.beat_gap = 2;
      send(source, ahead);
      send(source, write);
      target = rx_target(source);
      wait_taken(source, target, "write behind a TLP to a slow port");
      repeat (round % 8) @(negedge clk);
      mark_down = tx_log[egress].size();
      link_drop(egress);
      repeat (2) @(negedge clk);
      link_restore(egress);

      // The port is reported up only once nothing accepted for it is left, so the slow
      // port drains first. The partner's credits then allow one 512-byte write.
      repeat (300) @(negedge clk);
      tx_ready_pct[slow] = 100;
      wait_quiet();
      settle_after_return();
      fresh = make_mem(1'b1, mem_base(egress) + 'h68_0000 + 'h1000 * round, 128, 0, 0, own_id(0, 2), round);
      send_expect(0, egress, fresh);
      wait_quiet();
      if (arrival(egress, write) >= mark_down) begin
        tb_error($sformatf("round %0d: write sent after its egress went down and up: %s", round, tlp_text(write)));
      end
      expect_arrival(slow, ahead, "write to the slow port");
      check_arrivals("write after the link came back");
    end
  endtask

  // TX STALL: tx_ready low for thousands of cycles on one port and on all, every port loaded
  task automatic stall_window(input int first, input int last, input bit recovery, input int cycles);
    for (int port = first; port <= last; port++) begin
      if (recovery) link_recovery[port] = 1'b1;
      else tx_ready_pct[port] = 0;
    end
    for (int count = 0; count < cycles; count++) begin
      bit dropped;
      @(negedge clk);
      dropped = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (link_state[port] != LINK_DOWN && link_rst_req[port] !== 1'b1 && rx_fc_valid[port] !== 1'b1) begin
          tb_error($sformatf("tx stall: port %0d dropped rx_ready with its link up", port));
          dropped = 1'b1;
        end
      end
      if (dropped) break;
    end
    for (int port = first; port <= last; port++) begin
      link_recovery[port] = 1'b0;
      tx_ready_pct[port] = 80;
    end
  endtask

  task automatic expect_resume(input int first, input int last, input string what);
    longint base[NUM_PORTS];
    for (int port = first; port <= last; port++) base[port] = tx_good[port];
    for (int port = first; port <= last; port++) wait_good(port, base[port] + 4, 3000, what);
  endtask

  task automatic test_tx_stall();
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_gap_pct[port]   = 5;
      tx_ready_pct[port] = 80;
    end
    traffic_stop = 1'b0;
    fork
      traffic(MIX_RANDOM, 0, 4);
    join_none
    repeat (1000) @(negedge clk);

    note_phase("tx_ready low on port 1");
    stall_window(1, 1, 1'b0, 5000);
    expect_resume(1, 1, "traffic after a long tx_ready stall of port 1");

    note_phase("tx_ready low on the upstream port");
    stall_window(0, 0, 1'b0, 5000);
    expect_resume(0, 0, "traffic after a long tx_ready stall of port 0");

    note_phase("tx_ready low on every port");
    stall_window(0, NUM_PORTS - 1, 1'b0, 6000);
    expect_resume(0, NUM_PORTS - 1, "traffic after a long tx_ready stall of every port");

    note_phase("every port in Recovery");
    stall_window(0, NUM_PORTS - 1, 1'b1, 3000);
    expect_resume(0, NUM_PORTS - 1, "traffic after every port left Recovery");
    repeat (1000) @(negedge clk);
    stop_traffic();
  endtask

  // RESET EACH: each port's link down alone, with a TLP on every port and an APB access in the first cycle after.
  // The core reset alone is in the resets test, which already checks both in the first cycle.
  int   first_cycle_port;  // the slice whose first cycle releases the held ports, or -1
  bit   first_cycle_apb;

  // Released 1 time unit after the edge at which the slice leaves reset, so the partners'
  // next drive and the APB master's next setup phase land in its first cycle. It is forked
  // by the test, because one more initial process would change the seed drawn for every test.
  task automatic first_cycle_watch();
    forever begin
      @(posedge clk);
      #1;
      if (first_cycle_port >= 0 && rx_fc_valid[first_cycle_port] === 1'b1) begin
        int watched;
        watched = first_cycle_port;
        first_cycle_port = -1;
        for (int port = 0; port < NUM_PORTS; port++) rx_hold[port] = 1'b0;
        if (first_cycle_apb) void'(apb_submit(1'b0, reg_address(watched, CFG_BUS), 0, 0, cycle));
        @(posedge clk);
        if (first_cycle_apb && (psel !== 1'b1 || penable !== 1'b0)) begin
          tb_error($sformatf("no APB setup phase in the first cycle of port %0d", watched));
        end
      end
    end
  endtask

  // Holds every up port but skip, each with a TLP at the head of its queue
  task automatic hold_ports(input int skip);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == skip || !link_up[port]) continue;
      rx_hold[port] = 1'b1;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      longint start;
      if (!rx_hold[port]) continue;
      start = cycle;
      while (rx_busy[port]) begin
        @(negedge clk);
        if (cycle - start > 2000) begin
          tb_error($sformatf("port %0d never finished its TLP", port));
          break;
        end
      end
      preload_first_beat(port);
    end
  endtask

  task automatic check_held_ports(input int watched, input bit [NUM_PORTS-1:0] held, input string what);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!held[port]) continue;
      if (rx_kick_offer[port] != first_up_cycle[watched]) begin
        tb_error($sformatf(
                 "%s: port %0d had no credit for its TLP in the first cycle %0d of port %0d, so the switch had not drained",
                 what,
                 port,
                 first_up_cycle[watched],
                 watched
                 ));
      end else if (rx_last_sop[port] != first_up_cycle[watched]) begin
        tb_error($sformatf(
                 "%s: port %0d offered a TLP in the first cycle %0d of port %0d, and it was not taken then",
                 what,
                 port,
                 first_up_cycle[watched],
                 watched
                 ));
      end
    end
  endtask

  task automatic test_reset_each();
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_gap_pct[port]   = 10;
      tx_ready_pct[port] = 80;
    end
    first_cycle_port = -1;
    fork
      first_cycle_watch();
    join_none
    traffic_stop = 1'b0;
    start_traffic();
    repeat (1500) @(negedge clk);

    // Each downstream link down alone
    for (int port = 1; port < NUM_PORTS; port++) begin
      bit [NUM_PORTS-1:0] held;
      note_phase($sformatf("link of port %0d down, every port offering a TLP in its first cycle", port));
      link_drop(port);
      stop_traffic();
      repeat (rnd_range(TEST_STREAM, 200, 400)) @(negedge clk);
      hold_ports(port);
      for (int other = 0; other < NUM_PORTS; other++) held[other] = rx_hold[other];
      preload_first_beat(port);
      first_cycle_apb = 1'b1;
      first_cycle_port = port;
      link_hold_down[port] = 1'b0;
      wait_link(port, LINK_L0);
      check_first_beat(port, "link down");
      check_held_ports(port, held, "link down");
      if (first_cycle_port >= 0) tb_error($sformatf("port %0d came up without the watcher seeing it", port));
      first_cycle_port = -1;
      start_traffic();
      repeat (1200) @(negedge clk);
    end

    // Upstream link down in mid-traffic; the APB access lands in the upstream slice's first cycle
    note_phase("upstream link down in mid-traffic");
    link_drop(0);
    stop_traffic();
    while (rx_fc_valid != '0) @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) rx_queue[port].delete();
    repeat (100) @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) preload_first_beat(port);
    first_cycle_apb = 1'b1;
    first_cycle_port = 0;
    link_hold_down[0] = 1'b0;
    wait_links_up();
    for (int port = 0; port < NUM_PORTS; port++) check_first_beat(port, "hot reset");
    first_cycle_port = -1;
    configure();
    start_traffic();
    repeat (1500) @(negedge clk);
    stop_traffic();
  endtask

  // ORDER KILLED REACH: a posted TLP nullified after cut-through, popped as a request behind it is stamped
  task automatic test_order_killed_reach();
    int source;
    int egress;
    source = 2;
    egress = 1;
    tx_log_enable = 1'b1;
    rx_pace[source] = 1'b0;
    for (int round = 0; round < 24; round++) begin
      tlp_t first;
      tlp_t killed;
      tlp_t behind;
      longint base;
      int expected;
      longint unsigned address;
      address = mem_base(egress) + 'h70_0000 + 'h1000 * round;
      tx_ready_pct[egress] = (round % 4 == 3) ? 50 : 100;
      base = tx_good[egress];
      expected = 1;
      if (round % 2 == 1) begin
        first = make_mem(1'b1, address, 8, 0, 0, own_id(source, 0), round);
        send_expect(source, egress, first);
        expected++;
      end
      killed = make_mem(1'b1, address + 'h200, 16 + 8 * (round % 3), 0, 0, own_id(source, 1), round);
      killed.beat_gap = 1 + round % 3;
      killed.nullify = 1'b1;
      send(source, killed);
      if (round % 3 == 2) behind = make_cpl(1, endpoint_id(source), CPL_SC, endpoint_id(egress) | 'h20, round, 0, 0);
      else behind = make_mem(1'b0, address + 'h800, 1, 0, 0, own_id(source, 2), round);
      behind.idle_before = (round / 3) % 8;
      send_expect(source, egress, behind);
      wait_good(egress, base + longint'(expected), 3000,
                $sformatf("round %0d: request behind a posted TLP nullified after cut-through", round));
      wait_quiet(40);
      if (arrival(egress, killed) >= 0) tb_error($sformatf("round %0d: nullified write left as good data", round));
    end
    check_arrivals("ordering case, killed posted pop");
  endtask

  // ORDER KILLED HEAD: a posted head nullified while its egress frees up, a 512-byte write behind it
  task automatic test_order_killed_head();
    int source;
    int egress;
    source = 2;
    egress = 1;
    tx_log_enable = 1'b1;
    rx_pace[source] = 1'b0;
    for (int round = 0; round < 40; round++) begin
      tlp_t blocker;
      tlp_t killed;
      tlp_t behind;
      longint base;
      longint unsigned address;
      address = mem_base(egress) + 'h78_0000 + 'h1000 * round;
      base = tx_good[egress];
      blocker = make_mem(1'b1, address, 128, 0, 0, own_id(0, 0), round);
      send_expect(0, egress, blocker);
      killed = make_mem(1'b1, address + 'h400, 4, 0, 0, own_id(source, 0), round);
      killed.idle_before = round;
      killed.nullify = 1'b1;
      if (round % 2 == 1) killed.beat_gap = 1;
      send(source, killed);
      behind = make_mem(1'b1, address + 'h800, 128, 0, 0, own_id(source, 1), round);
      send_expect(source, egress, behind);
      wait_good(egress, base + 2, 4000, $sformatf("round %0d: write behind a killed posted head", round));
      wait_quiet(40);
      if (arrival(egress, killed) >= 0) tb_error($sformatf("round %0d: nullified write left as good data", round));
      if (tx_good[egress] != base + 2) begin
        tb_error($sformatf("round %0d: %0d TLPs left at port %0d, expected 2", round, tx_good[egress] - base, egress));
      end
      repeat (300) @(negedge clk);
    end
    check_arrivals("ordering case, killed head");
  endtask

  // Order of TLPs in one egress's log; a missing one is an error
  task automatic expect_order(input int port, input tlp_t list[$], input string what);
    int previous;
    previous = -1;
    foreach (list[index]) begin
      int position;
      position = arrival(port, list[index]);
      if (position < 0) begin
        tb_error($sformatf("%s: TLP %0d missing at port %0d: %s", what, index, port, tlp_text(list[index])));
      end else if (position < previous) begin
        tb_error($sformatf("%s: TLP %0d left at port %0d ahead of the one before it", what, index, port));
      end
      if (position >= 0) previous = position;
    end
  endtask

  // ORDER BROADCAST SKIP: a broadcast that does not go to an egress, between one that does and a posted TLP
  task automatic test_order_bcast_skip();
    int skipped;
    int blocked;
    skipped = 1;
    blocked = 2;
    tx_log_enable = 1'b1;
    for (int round = 0; round < 6; round++) begin
      tlp_t first;
      tlp_t second;
      tlp_t after;
      tlp_t blocked_after;
      tlp_t list[$];
      first = make_vendor_msg(ROUTE_BROADCAST, 0, 1, own_id(0, 0), round, 0);
      second = make_vendor_msg(ROUTE_BROADCAST, 0, 2, own_id(0, 1), round, 0);
      after = make_mem(1'b1, mem_base(skipped) + 'h7c_0000 + 'h100 * round, 4, 0, 0, own_id(0, 2), round);
      blocked_after = make_mem(1'b1, mem_base(blocked) + 'h7c_0000 + 'h100 * round, 4, 0, 0, own_id(0, 2), round);

      // The first broadcast reaches the skipped port, or waits there when it goes down
      if (round % 2 == 1) tx_ready_pct[skipped] = 0;
      send(0, first);
      repeat (100) @(negedge clk);
      link_drop(skipped);
      tx_ready_pct[skipped] = 100;
      repeat (20) @(negedge clk);

      // The second goes only to the ports that are up, and waits at a blocked one
      tx_ready_pct[blocked] = 0;
      send(0, second);
      send(0, blocked_after);
      repeat (40) @(negedge clk);
      link_restore(skipped);
      settle_after_return();
      send(0, after);
      repeat (20 * (round % 3) + 10) @(negedge clk);
      tx_ready_pct[blocked] = 100;
      wait_quiet();
      expect_arrival(skipped, after, "posted write behind a broadcast that skipped its port");
      list = '{first, second, blocked_after};
      expect_order(blocked, list, $sformatf("round %0d at the blocked port", round));
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (port == skipped) continue;
        expect_arrival(port, second, "second broadcast");
      end
      if (arrival(skipped, second) >= 0) tb_error("a broadcast went to a port whose link was down");
    end
  endtask

  // ORDER BROADCAST LAG: a broadcast copy behind a posted head whose broadcast bit is about to be set
  task automatic test_order_bcast_lag();
    int open;
    int slow;
    open = 1;
    slow = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    for (int round = 0; round < 16; round++) begin
      tlp_t older;
      tlp_t head;
      tlp_t copy;
      tlp_t tail;
      tlp_t list[$];
      older = make_vendor_msg(ROUTE_BROADCAST, 0, 1, own_id(0, 0), round, 0);
      head = make_mem(1'b1, mem_base(open) + 'h7e_0000 + 'h100 * round, 8, 0, 0, own_id(0, 1), round);
      copy = make_vendor_msg(ROUTE_BROADCAST, 0, 2, own_id(0, 2), round, 0);
      tail = make_mem(1'b1, mem_base(open) + 'h7e_0040 + 'h100 * round, 8, 0, 0, own_id(0, 3), round);

      // The older broadcast retires only when the slow port takes it
      tx_ready_pct[slow] = 0;
      send(0, older);
      send(0, head);
      send(0, copy);
      send(0, tail);
      wait_taken(0, rx_target(0), "broadcast lag stimulus");
      repeat (round) @(negedge clk);
      tx_ready_pct[slow] = 100;
      wait_quiet();
      list = '{older, head, copy, tail};
      expect_order(open, list, $sformatf("round %0d at the open port", round));
      list = '{older, copy};
      expect_order(slow, list, $sformatf("round %0d at the slow port", round));
    end
  endtask

  // ORDER IDO SUMMARY: two posted TLPs with different IDs ahead of an IDO request with the first ID
  task automatic test_order_ido_summary();
    int source;
    int egress;
    source = 1;
    egress = 0;
    tx_log_enable = 1'b1;
    for (int round = 0; round < 4; round++) begin
      tlp_t first;
      tlp_t second;
      tlp_t request;
      longint base;
      int id_first;
      int id_second;
      id_first = own_id(source, 0);
      id_second = own_id(source, 1);
      base = tx_good[egress];
      first = make_mem(1'b1, UP_MEM + 'h1000 * round, 4, 0, 0, id_first, round);
      second = make_mem(1'b1, UP_MEM + 'h1000 * round + 'h40, 4, 0, 0, id_second, round);

      // A read, then a completion, with the ID of the first or of the second posted TLP
      if (round < 2) begin
        request = make_mem(1'b0, UP_MEM + 'h1000 * round + 'h80, 1, 0, 4, (round == 0) ? id_first : id_second, round);
      end else begin
        request = make_cpl(1, (round == 2) ? id_first : id_second, CPL_SC, ROOT_ID, round, 0, 4);
      end
      send(source, first);
      send(source, second);
      send(source, request);
      wait_taken(source, rx_target(source), "IDO stimulus");
      repeat (400) @(negedge clk);
      if (arrival(egress, request) >= 0) begin
        tb_error($sformatf("round %0d: IDO TLP passed a posted TLP with its own ID: %s", round, tlp_text(request)));
      end

      // Posted credit returns; the posted TLPs leave first
      partner_grant[egress][0][FC_PH] += 2;
      partner_grant[egress][0][FC_PD] += 2;
      wait_good(egress, base + 3, 2000, $sformatf("round %0d: TLPs after the posted credit returned", round));
      if (arrival(egress, request) >= 0 && arrival(egress, request) < arrival(egress, first)) begin
        tb_error($sformatf("round %0d: IDO TLP left ahead of the posted TLP with its ID", round));
      end
    end
  endtask

  // FLUSH ISOLATION
  // Ports A, B and C of the flush isolation tests
  localparam int STALLED_PORT = 1;
  localparam int DOWN_PORT = 2;
  localparam int OTHER_PORT = NUM_PORTS - 1;

  // Cycles from a link going down to the last UR completion of its flush at a port whose
  // partner takes TLPs. The specification gives no figure, so the testbench sets one.
  localparam int FLUSH_UR_BOUND = 1000;
  localparam int REPORT_UP_BOUND = 2048;  // the testbench's bound on a returned port's report

  function automatic tlp_t flush_read(input int source, input int dest, input int index);
    return make_mem(1'b0, mem_base(dest) + 'h2000 + 64 * index, 1, 0, 0, own_id(source, index / 16),
                    CFG_TAG_FIRST + index % 16);
  endfunction

  // A's partner holds tx_ready low and gives no completion credit while B goes down with
  // reads from A and C queued to it; C's UR completions must not wait for A's
  task automatic test_flush_isolate();
    tlp_t stalled_reads[$];
    tlp_t other_reads[$];
    longint down_at;
    longint target;
    int missing;
    tx_log_enable = 1'b1;
    tx_ready_pct[STALLED_PORT] = 0;
    for (int round = 0; round < 3; round++) begin
      string what;
      what = $sformatf("round %0d", round);
      note_phase($sformatf("%s: reads from ports %0d and %0d queued to port %0d, which goes down", what, STALLED_PORT,
                           OTHER_PORT, DOWN_PORT));
      stalled_reads.delete();
      other_reads.delete();
      for (int index = 0; index < 8; index++) begin
        stalled_reads.push_back(flush_read(STALLED_PORT, DOWN_PORT, 32 * round + index));
        send(STALLED_PORT, stalled_reads[$]);
      end
      target = rx_target(STALLED_PORT);
      wait_taken(STALLED_PORT, target, what);
      repeat (50) @(negedge clk);
      for (int index = 0; index < 4; index++) begin
        other_reads.push_back(flush_read(OTHER_PORT, DOWN_PORT, 32 * round + 16 + index));
        send(OTHER_PORT, other_reads[$]);
      end
      target = rx_target(OTHER_PORT);
      wait_taken(OTHER_PORT, target, what);
      repeat (50) @(negedge clk);

      link_drop(DOWN_PORT);
      down_at = cycle;
      do begin
        @(negedge clk);
        missing = 0;
        foreach (other_reads[index]) begin
          if (find_completion(OTHER_PORT, req_id_of(other_reads[index]), tag_of(other_reads[index]), CPL_UR) < 0) begin
            missing++;
          end
        end
      end while (missing != 0 && cycle - down_at <= FLUSH_UR_BOUND);
      $display("RESULT flush_isolate_round%0d_other_ur_cycles=%0d (%0d of %0d missing)", round, cycle - down_at,
               missing, other_reads.size());
      if (missing != 0) begin
        tb_error($sformatf("%s: %0d of %0d UR completions to port %0d missing %0d cycles after port %0d went down, while port %0d holds its own back",
                           what, missing, other_reads.size(), OTHER_PORT, FLUSH_UR_BOUND, DOWN_PORT, STALLED_PORT));
      end
      foreach (stalled_reads[index]) begin
        if (arrival(STALLED_PORT, stalled_reads[index]) >= 0 || tx_log[STALLED_PORT].size() != 0) begin
          tb_error($sformatf("%s: a TLP left at port %0d while its partner held tx_ready low", what, STALLED_PORT));
          break;
        end
      end

      // A's completions follow once its partner takes them again
      tx_ready_pct[STALLED_PORT] = 100;
      partner_grant[STALLED_PORT][0][FC_CPLH] += 8;
      foreach (stalled_reads[index]) begin
        longint since;
        since = cycle;
        while (find_completion(STALLED_PORT, req_id_of(stalled_reads[index]), tag_of(stalled_reads[index]), CPL_UR) < 0
               && cycle - since < 3000)
          @(negedge clk);
      end
      link_restore(DOWN_PORT);
      settle_after_return();
      wait_quiet();
      tx_log[STALLED_PORT].delete();
      tx_log[OTHER_PORT].delete();
      tx_ready_pct[STALLED_PORT] = 0;
    end
  endtask

  // A's partner keeps reading from the downed port B while it holds tx_ready low. The
  // reads are unsupported requests, and their completions must wait inside A's own
  // credits: none is lost and no credit is overrun. B is reported up once its link
  // returns, while A still holds back (review DR20).
  bit flush_reader_stop;

  task automatic flush_reader(input int source, input int dest);
    int index;
    index = 0;
    while (!flush_reader_stop) begin
      @(negedge clk);
      if (rx_queue[source].size() < 2) begin
        send(source, flush_read(source, dest, index % 128));
        index++;
      end
    end
  endtask

  task automatic test_flush_backlog();
    tlp_t probe;
    longint taken_before;
    longint up_at;
    longint good_before;
    tx_log_enable = 1'b1;
    flush_reader_stop = 1'b0;
    note_phase($sformatf("port %0d down, port %0d reads from it with tx_ready low", DOWN_PORT, STALLED_PORT));
    link_drop(DOWN_PORT);
    tx_ready_pct[STALLED_PORT] = 0;
    taken_before = rx_tlps[STALLED_PORT];
    fork
      flush_reader(STALLED_PORT, DOWN_PORT);
    join_none
    repeat (6000) @(negedge clk);
    $display("RESULT flush_backlog_reads_taken=%0d in 6000 cycles with tx_ready low (advertised NPH %0d)",
             rx_tlps[STALLED_PORT] - taken_before, advertised(0, int'(FC_NPH)));

    // A read is held on its NPH credit until its completion can leave, and a completion
    // leaves only on the partner's completion credit
    if (rx_tlps[STALLED_PORT] - taken_before > advertised(0, int'(FC_NPH)) + partner_credit[STALLED_PORT][0][FC_CPLH]) begin
      tb_error($sformatf("flush_backlog: port %0d took %0d reads while its partner held tx_ready low, more than its %0d NPH credits and the %0d completion credits of its partner",
                         STALLED_PORT, rx_tlps[STALLED_PORT] - taken_before, advertised(0, int'(FC_NPH)),
                         partner_credit[STALLED_PORT][0][FC_CPLH]));
    end

    note_phase($sformatf("port %0d returns while port %0d still holds tx_ready low", DOWN_PORT, STALLED_PORT));
    flush_reader_stop = 1'b1;
    link_restore(DOWN_PORT);
    up_at = cycle;
    settle_after_return();
    good_before = tx_good[DOWN_PORT];
    probe = make_mem(1'b1, mem_base(DOWN_PORT) + 'h3000, 4, 0, 0, own_id(OTHER_PORT, 0), CFG_TAG_FIRST);
    send_expect(OTHER_PORT, DOWN_PORT, probe);
    wait_good(DOWN_PORT, good_before + 1, REPORT_UP_BOUND,
              $sformatf("write to port %0d after its return, port %0d still stalled", DOWN_PORT, STALLED_PORT));
    $display("RESULT flush_backlog_report_cycles=%0d from the link's return to the write's arrival", cycle - up_at);
    check_arrivals("flush_backlog");
    tx_ready_pct[STALLED_PORT] = 100;
    wait_quiet(200);
  endtask

  // REPORT EDGES
  // Falling edges of link_state and rx_fc_valid as the rising edge samples them, and
  // rx_fc_valid of every port over the last 4,096 cycles
  localparam int HISTORY_CYCLES = 4096;

  longint link_fell[NUM_PORTS];
  longint report_fell[NUM_PORTS];
  logic [NUM_PORTS-1:0] linked_before;
  logic [NUM_PORTS-1:0] reported_before;
  logic [NUM_PORTS-1:0] reported_history[HISTORY_CYCLES];

  always @(posedge clk) note_report_edges();

  function automatic void note_report_edges();
    for (int port = 0; port < NUM_PORTS; port++) begin
      bit linked;
      bit reported;
      linked = link_state[port] != LINK_DOWN;
      reported = rx_fc_valid[port] === 1'b1;
      if (linked_before[port] && !linked) link_fell[port] = cycle;
      if (reported_before[port] && !reported) report_fell[port] = cycle;
      linked_before[port] = linked;
      reported_before[port] = reported;
    end
    reported_history[int'(cycle % HISTORY_CYCLES)] = rx_fc_valid;
  endfunction

  function automatic void report_edges_clear();
    for (int port = 0; port < NUM_PORTS; port++) begin
      link_fell[port]   = -1;
      report_fell[port] = -1;
    end
  endfunction

  // The ports whose rx_fc_valid was high in a recent cycle
  function automatic logic [NUM_PORTS-1:0] reported_in(input longint when);
    if (when < 0 || cycle - when >= HISTORY_CYCLES - 1) begin
      tb_error($sformatf("rx_fc_valid of cycle %0d is no longer kept", when));
      return '0;
    end
    return reported_history[int'(when % HISTORY_CYCLES)];
  endfunction

  // BROADCASTS BEHIND A STALLED PORT WHILE ANOTHER FLAPS
  localparam int STALL_PORT = 1;  // its partner takes no broadcast until released
  localparam int FLAP_PORT = 2;
  localparam int BCAST_SPACING = 17;
  localparam int FLAP_CYCLES = 30;
  localparam int ROUTE_FLUX = 4;  // a lookup this close to a report change may see either state

  tlp_t stall_sent[$];  // broadcasts of a phase in the order sent
  longint stall_sop[$];  // cycle of each one's first beat at port 0's pins
  bit stall_sending;
  bit stall_watching;
  int stall_senders;

  // One broadcast every BCAST_SPACING cycles until stall_sending drops
  task automatic stall_sender(input int phase, input int tc);
    int index;
    index = 0;
    stall_senders++;
    while (stall_sending) begin
      tlp_t message;
      message = make_vendor_msg(ROUTE_BROADCAST, 0, 1, own_id(0, phase), index, tc);
      send(0, message);
      stall_sent.push_back(message);
      index++;
      repeat (BCAST_SPACING) @(negedge clk);
    end
    stall_senders--;
  endtask

  // Port 0 sends nothing but the phase's broadcasts, so its sops come in their order
  task automatic stall_sop_watch();
    longint seen;
    seen = rx_last_sop[0];
    while (stall_watching) begin
      @(negedge clk);
      if (rx_last_sop[0] != seen) begin
        seen = rx_last_sop[0];
        stall_sop.push_back(seen);
      end
    end
  endtask

  // Copies of a broadcast that left at port from a cycle on. An int index of a per-port
  // array leaves its upper bits unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int copies_at(input int port, input tlp_t sent, input longint from);
    int count;
    count = 0;
    for (int index = 0; index < tx_log[port].size(); index++) begin
      if (same_tlp(tx_log[port][index], sent) && tx_log[port][index].sop_cycle >= from) count++;
    end
    return count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic stall_flap_check(input string what, input longint fell, input longint returned,
                                  input longint reported);
    int ahead;
    int skipped;
    int behind;
    if (stall_sop.size() != stall_sent.size()) begin
      tb_error($sformatf("%s: %0d broadcasts sent, %0d first beats seen at port 0", what, stall_sent.size(),
                         stall_sop.size()));
      return;
    end
    ahead = 0;
    skipped = 0;
    behind = 0;
    foreach (stall_sent[index]) begin
      longint sop;
      int copies;
      int late;
      sop = stall_sop[index];
      copies = copies_at(FLAP_PORT, stall_sent[index], 0);
      late = copies_at(FLAP_PORT, stall_sent[index], returned);
      if (sop < fell - ROUTE_FLUX) begin
        ahead++;
        if (late != 0) begin
          tb_error($sformatf(
                   "%s: broadcast %0d, first beat in cycle %0d, before port %0d went down in cycle %0d, left there after its return in cycle %0d",
                   what, index, sop, FLAP_PORT, fell, returned));
        end
      end else if (sop > fell + 1 + ROUTE_FLUX && sop < reported - ROUTE_FLUX) begin
        skipped++;
        if (copies != 0) begin
          tb_error($sformatf(
                   "%s: broadcast %0d, first beat in cycle %0d, while port %0d was not reported up (%0d to %0d), left there",
                   what, index, sop, FLAP_PORT, fell, reported));
        end
      end else if (sop > reported + ROUTE_FLUX) begin
        behind++;
        if (copies != 1) begin
          tb_error($sformatf(
                   "%s: broadcast %0d, first beat in cycle %0d, after port %0d was reported up in cycle %0d, left there %0d times",
                   what, index, sop, FLAP_PORT, reported, copies));
        end
      end
    end
    $display("[%0d] %s: %0d broadcasts before port %0d went down, %0d while it was not reported up, %0d after its report",
             cycle, what, ahead, FLAP_PORT, skipped, behind);
    if (ahead == 0 || behind == 0) begin
      tb_error($sformatf("%s: the phase needs broadcasts both before the link went down and after the report", what));
    end

    // Every other port takes every broadcast, in the order sent
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (port == FLAP_PORT) continue;
      expect_order(port, stall_sent, $sformatf("%s, port %0d", what, port));
    end
  endtask

  // Port STALL_PORT holds the first broadcast while FLAP_PORT goes down once down_after
  // of them have been taken, and it is released release_after cycles after the return.
  // The broadcasts go on until the release.
  task automatic stall_flap_phase(input int phase, input int tc, input bit by_credit, input int down_after,
                                  input int release_after);
    string what;
    longint start;
    longint fell;
    longint returned;
    longint reported;
    what = $sformatf("phase %0d (TC%0d, port %0d %s)", phase, tc, STALL_PORT,
                     by_credit ? "without posted credit" : "with tx_ready low");
    note_phase(what);
    stall_sent.delete();
    stall_sop.delete();
    if (!by_credit) tx_ready_pct[STALL_PORT] = 0;
    stall_sending  = 1'b1;
    stall_watching = 1'b1;
    fork
      stall_sender(phase, tc);
      stall_sop_watch();
    join_none

    // The flap
    start = cycle;
    while (stall_sop.size() < down_after && cycle - start < 2000) @(negedge clk);
    repeat (8) @(negedge clk);
    link_drop(FLAP_PORT);
    repeat (FLAP_CYCLES) @(negedge clk);
    link_hold_down[FLAP_PORT] = 1'b0;
    start = cycle;
    while (rx_fc_valid[FLAP_PORT] !== 1'b1 && cycle - start < 2048) @(negedge clk);
    @(negedge clk);
    fell = link_fell[FLAP_PORT];
    returned = link_return[FLAP_PORT];
    if (rx_fc_valid[FLAP_PORT] !== 1'b1) begin
      tb_error($sformatf("%s: port %0d not reported up 2,048 cycles after its link returned in cycle %0d", what,
                         FLAP_PORT, returned));
      reported = cycle;
    end else begin
      reported = first_up_cycle[FLAP_PORT];
      if (reported != returned + REPORT_CYCLES) begin
        tb_error($sformatf(
                 "%s: port %0d link_state left 0 in cycle %0d, rx_fc_valid rose in cycle %0d, with nothing held for it",
                 what, FLAP_PORT, returned, reported));
      end
    end
    $display("[%0d] %s: port %0d link_state 0 from cycle %0d to %0d, reported up in cycle %0d", cycle, what,
             FLAP_PORT, fell, returned, reported);

    // Release
    // Release. The grant covers exactly the phase's broadcasts, so the next phase stalls
    // again, and stays far below half the counter's range.
    while (cycle < returned + release_after) @(negedge clk);
    stall_sending = 1'b0;
    while (stall_senders != 0) @(negedge clk);
    if (by_credit) partner_grant[STALL_PORT][0][FC_PH] += stall_sent.size();
    else tx_ready_pct[STALL_PORT] = 100;
    start = cycle;
    while ((rx_queue[0].size() != 0 || rx_busy[0]) && cycle - start < 5000) @(negedge clk);
    repeat (4) @(negedge clk);
    stall_watching = 1'b0;
    wait_quiet();
    stall_flap_check(what, fell, returned, reported);
  endtask

  task automatic test_bcast_stalled_flap();
    tx_log_enable = 1'b1;
    stall_senders = 0;
    report_edges_clear();
    stall_flap_phase(0, 0, 1'b1, 3, 300);
    stall_flap_phase(1, 4, 1'b0, 1, 300);
    stall_flap_phase(2, 0, 1'b1, 3, 1000);
  endtask

  // Partner credits of the flush tests, taken at link up
  function automatic void setup_flush_test();
    case (test_name)
      "flush_cfg_wait": begin
        partner_credit[0][0][FC_CPLH] = 1;
        credit_hold[0] = 1'b1;
      end
      "flush_accepted": begin
        partner_credit[1][0][FC_PH] = 2;
        partner_credit[1][0][FC_PD] = 32;
        credit_loop[1] = 200;
        train_cycles[1] = 6;
      end
      "flush_return", "flush_stall": train_cycles[1] = 6;
      // No VC0 posted credit at the stalled port until the test grants it
      "bcast_stalled_flap": begin
        partner_credit[STALL_PORT][0][FC_PH] = 0;
        credit_hold[STALL_PORT] = 1'b1;
        train_cycles[FLAP_PORT] = 0;
      end
      // B keeps the reads queued, A takes no completion until the test grants it
      "flush_isolate": begin
        partner_credit[DOWN_PORT][0][FC_NPH] = 0;
        credit_hold[DOWN_PORT] = 1'b1;
        partner_credit[STALLED_PORT][0][FC_CPLH] = 0;
        credit_hold[STALLED_PORT] = 1'b1;
      end
      // Room for the blocker and the write behind the killed head, and little more
      "order_killed_head": begin
        partner_credit[1][0][FC_PD] = 72;
        credit_loop[1] = 250;
      end
      "order_ido_summary": begin
        partner_credit[0][0][FC_PH] = 0;
        partner_credit[0][0][FC_PD] = 0;
        credit_hold[0] = 1'b1;
      end
      default: ;
    endcase
  endfunction
