// AER logging, error message, INTx and PME_TO_Ack tests, included in tb_tests.

  // AER REGISTERS
  localparam int REG_CE_STATUS = 'h110;
  localparam int REG_CE_MASK = 'h114;
  localparam int REG_SAFETY_STATUS = 'h150;

  localparam int UE_POISONED = 'h0000_1000;
  localparam int UE_MALFORMED = 'h0004_0000;
  localparam int UE_UR = 'h0010_0000;
  localparam int CE_ADVISORY = 'h0000_2000;

  localparam int DEVCTL_COR = 1;
  localparam int DEVCTL_NONFATAL = 2;
  localparam int DEVCTL_FATAL = 4;
  localparam int DEVCTL_UR = 8;
  localparam int COMMAND_SERR = 'h100;
  localparam int COMMAND_ALL = COMMAND_IO | COMMAND_MEM | COMMAND_MASTER;

  // ERROR CAUSES
  // Each builds a TLP that the receiving port's function records as one error.
  int msg_tag;  // an initializer here would move the seed that the test draws

  function automatic int next_msg_tag();
    msg_tag = (msg_tag + 1) % CFG_TAG_FIRST;
    return msg_tag;
  endfunction

  function automatic int other_port(input int port);
    return (port == NUM_PORTS - 1) ? 1 : port + 1;
  endfunction

  // A memory write across a 4 KB boundary
  function automatic tlp_t malformed_tlp(input int port);
    longint unsigned address;
    address = (port == 0) ? mem_base(1) + 'h3ff8 : UP_MEM + 'h5ff8;
    return make_mem(1'b1, address, 4, 0, 0, endpoint_id(port), next_msg_tag());
  endfunction

  // A read of the receiving port's own window, or of slot 0 of the upstream window
  function automatic tlp_t ur_tlp(input int port);
    return make_mem(1'b0, mem_base(port) + 'h700, 1, 0, 0, endpoint_id(port), next_msg_tag());
  endfunction

  // A completion for the receiving port's own bus range, or for no port from above
  function automatic tlp_t unexpected_tlp(input int port);
    int requester;
    requester = (port == 0) ? 'hf000 : endpoint_id(port) | 'h11;
    return make_cpl(1, endpoint_id(port), CPL_SC, requester, next_msg_tag(), 0, 0);
  endfunction

  function automatic tlp_t poisoned_tlp(input int port);
    tlp_t tlp;
    longint unsigned address;
    address = (port == 0) ? mem_base(other_port(1)) + 'h800 : UP_MEM + 'h800;
    tlp = make_mem(1'b1, address, 2, 0, 0, endpoint_id(port), next_msg_tag());
    set_poisoned(tlp);
    return tlp;
  endfunction

  // Posted writes on VC1 to port 1, whose partner gives no VC1 posted credit, until
  // the sending partner runs out of header credit, then one more sent without it.
  // The writes cannot leave, so the switch frees none of their credits.
  task automatic overflow_on(input int port);
    bit stalled;
    stalled = 1'b0;
    for (int index = 0; index < 4 * advertised(1, int'(FC_PH)) && !stalled; index++) begin
      send(port, make_mem(1'b1, mem_base(1) + 'h9000 + 64 * index, 1, 7, 0, endpoint_id(port), next_msg_tag()));
      repeat (30) @(negedge clk);
      stalled = rx_queue[port].size() != 0;
    end
    repeat (100) @(negedge clk);
    if (rx_queue[port].size() == 0) tb_error($sformatf("port %0d never ran out of VC1 header credit", port));
    else rx_overrun[port] = 1;
    repeat (200) @(negedge clk);
    if (rx_overrun[port] != 0) tb_error($sformatf("port %0d sent no TLP past its credit", port));
    partner_grant[1][1][FC_PH] += 4 * advertised(1, int'(FC_PH));
    partner_grant[1][1][FC_PD] += 4 * advertised(1, int'(FC_PH));
  endtask

  function automatic void setup_msg_test();
    if (test_name == "pme_owed") begin
      partner_credit[0][0][FC_PH] = 0;
      credit_hold[0] = 1'b1;
    end
    if (test_name == "aer_log") begin
      partner_credit[1][1][FC_PH] = 0;
      partner_credit[1][1][FC_PD] = 0;
    end
  endfunction

  // CHECKS
  // Waits for traffic to end and for every message the model owes to leave
  task automatic settle_messages(input string what);
    longint start;
    wait_quiet();
    start = cycle;
    while (cm_outstanding(0) != 0) begin
      @(negedge clk);
      if (cycle - start > 4000) begin
        tb_error($sformatf("%s: the model still expects %0d TLPs at port 0", what, cm_outstanding(0)));
        break;
      end
    end
    repeat (300) @(negedge clk);
  endtask

  // Every AER field of a function, compared by the model at each read
  task automatic read_aer(input int func);
    apb_read(reg_address(func, CFG_COMMAND));
    apb_read(reg_address(func, REG_DEVCTL));
    apb_read(reg_address(func, REG_UE_STATUS));
    apb_read(reg_address(func, REG_UE_MASK));
    apb_read(reg_address(func, REG_UE_SEVERITY));
    apb_read(reg_address(func, REG_CE_STATUS));
    apb_read(reg_address(func, REG_CE_MASK));
    apb_read(reg_address(func, REG_FIRST_ERROR));
    for (int index = 0; index < 4; index++) apb_read(reg_address(func, REG_HEADER_LOG + 4 * index));
    apb_read(reg_address(0, REG_SAFETY_STATUS));
  endtask

  function automatic int message_count(input int code, input int requester);
    int count;
    count = 0;
    for (int index = 0; index < tx_log[0].size(); index++) begin
      tlp_t seen;
      seen = tx_log[0][index];
      if (seen.nullify || !is_msg(seen)) continue;
      if (msg_code_of(seen) == code && req_id_of(seen) == requester) count++;
    end
    return count;
  endfunction

  function automatic int function_id(input int func);
    return (func == 0) ? 0 : (sec_bus(0) << 8) | ((func - 1) << 3);
  endfunction

  task automatic error_enables(input int func, input int devctl, input bit serr, input bit bridge_serr);
    apb_write(reg_address(func, REG_DEVCTL), MPS_512 | devctl, 'h1);
    apb_write(reg_address(func, CFG_COMMAND), COMMAND_ALL | (serr ? COMMAND_SERR : 0), 'h3);
    apb_write(reg_address(func, CFG_BRIDGE_CONTROL), bridge_serr ? BRIDGE_SERR : 0, 'h4);
    repeat (40) @(negedge clk);
  endtask

  // A returned port is reported up once the switch holds nothing for it, and the
  // model sees that only when the port sends a TLP
  task automatic wake_port(input int port);
    longint base;
    repeat (300) @(negedge clk);
    base = tx_good[port];
    send(0, make_mem(1'b1, mem_base(port) + 'h40, 1, 0, 0, ROOT_ID, next_msg_tag()));
    wait_good(port, base + 1, 4000, $sformatf("write to port %0d after its return", port));
    repeat (20) @(negedge clk);
  endtask

  task automatic wake_all();
    for (int port = 1; port < NUM_PORTS; port++) wake_port(port);
  endtask

  task automatic link_down_and_back(input int port, input int down_cycles);
    link_hold_down[port] = 1'b1;
    wait_link(port, LINK_DOWN);
    repeat (down_cycles) @(negedge clk);
    link_hold_down[port] = 1'b0;
    wait_link(port, LINK_L0);
    wake_port(port);
  endtask

  task automatic hot_reset();
    link_hold_down[0] = 1'b1;
    wait_link(0, LINK_DOWN);
    while (rx_fc_valid != '0) @(negedge clk);
    repeat (100) @(negedge clk);
    link_hold_down[0] = 1'b0;
    wait_links_up();
    configure();
  endtask

  // AER LOG: every error of the subset with its header log, masks, severity and resets
  task automatic test_aer_log();
    int last;
    last = NUM_PORTS - 1;
    tx_log_enable = 1'b1;

    note_phase("Malformed TLP, then an Unsupported Request while the pointer is valid");
    send(1, malformed_tlp(1));
    settle_messages("malformed");
    read_aer(1);
    send(1, ur_tlp(1));
    settle_messages("second error");
    read_aer(1);

    note_phase("status bit cleared, then an Unexpected Completion takes the log");
    apb_write(reg_address(1, REG_UE_STATUS), UE_MALFORMED);
    read_aer(1);
    send(1, unexpected_tlp(1));
    settle_messages("unexpected completion");
    read_aer(1);
    apb_write(reg_address(1, REG_UE_STATUS), UE_UR);
    send(1, ur_tlp(1));
    settle_messages("pointer still valid on another bit");
    read_aer(1);

    note_phase("masked Unsupported Request");
    apb_write(reg_address(2, REG_UE_MASK), UE_UR);
    send(2, ur_tlp(2));
    settle_messages("masked");
    read_aer(2);
    send(2, unexpected_tlp(2));
    settle_messages("unmasked after masked");
    read_aer(2);

    note_phase("Poisoned TLP Received, advisory");
    send(0, poisoned_tlp(0));
    settle_messages("advisory");
    read_aer(0);
    apb_write(reg_address(0, REG_CE_MASK), 0);
    apb_write(reg_address(0, REG_CE_STATUS), CE_ADVISORY);
    send(0, poisoned_tlp(0));
    settle_messages("advisory unmasked");
    read_aer(0);

    note_phase("Poisoned TLP Received with its severity set");
    apb_write(reg_address(last, REG_UE_SEVERITY), 'h0046_1000);
    send(last, poisoned_tlp(last));
    settle_messages("poisoned fatal");
    read_aer(last);

    note_phase("Receiver Overflow");
    apb_write(reg_address(last, REG_UE_STATUS), UE_POISONED);
    overflow_on(last);
    settle_messages("overflow");
    read_aer(last);
    apb_write(reg_address(last, REG_UE_STATUS), 'hffff_ffff);
    apb_write(reg_address(last, REG_DEVCTL), 'h000f_0000, 'h4);
    apb_write(reg_address(last, CFG_COMMAND), 'h8000_0000, 'h8);
    read_aer(last);
    send(last, malformed_tlp(last));
    settle_messages("after every status bit cleared");
    read_aer(last);

    note_phase("errors from the upstream port in function 0");
    apb_write(reg_address(0, REG_UE_STATUS), 'hffff_ffff);
    send(0, ur_tlp(0));
    send(0, unexpected_tlp(0));
    send(0, malformed_tlp(0));
    settle_messages("function 0");
    read_aer(0);

    note_phase("hot reset keeps the sticky bits");
    hot_reset();
    for (int func = 0; func < NUM_PORTS; func++) read_aer(func);
    send(2, malformed_tlp(2));
    settle_messages("after the hot reset");
    read_aer(2);

    note_phase("core reset clears them");
    core_reset(16, 1'b0);
    wait_links_up();
    configure();
    for (int func = 0; func < NUM_PORTS; func++) read_aer(func);
  endtask

  // ERROR MESSAGES: every enable that gates them, bursts, and received messages
  task automatic test_err_msg();
    int last;
    last = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    wake_all();

    note_phase("no enables: nothing is sent");
    send(1, ur_tlp(1));
    send(2, malformed_tlp(2));
    send(0, unexpected_tlp(0));
    settle_messages("no enables");

    note_phase("function 0 alone");
    error_enables(0, DEVCTL_NONFATAL, 1'b0, 1'b0);
    send(0, ur_tlp(0));
    settle_messages("UR without URRE");
    send(0, unexpected_tlp(0));
    settle_messages("Unexpected Completion with Non-Fatal Error Reporting Enable");
    error_enables(0, DEVCTL_NONFATAL | DEVCTL_UR, 1'b0, 1'b0);
    send(0, ur_tlp(0));
    settle_messages("UR with URRE");
    error_enables(0, 0, 1'b1, 1'b0);
    send(0, malformed_tlp(0));
    settle_messages("fatal with SERR# Enable");
    send(0, ur_tlp(0));
    settle_messages("UR with SERR# Enable but no URRE");
    error_enables(0, DEVCTL_FATAL, 1'b0, 1'b0);
    send(0, malformed_tlp(0));
    settle_messages("fatal with Fatal Error Reporting Enable");
    apb_write(reg_address(0, REG_UE_SEVERITY), 'h0056_0000);
    send(0, ur_tlp(0));
    settle_messages("UR with its severity set needs no URRE");
    apb_write(reg_address(0, REG_UE_SEVERITY), 'h0046_0000);
    error_enables(0, DEVCTL_COR, 1'b0, 1'b0);
    send(0, poisoned_tlp(0));
    settle_messages("advisory with Correctable Error Mask set");
    apb_write(reg_address(0, REG_CE_MASK), 0);
    send(0, poisoned_tlp(0));
    settle_messages("ERR_COR");
    apb_write(reg_address(0, REG_UE_MASK), UE_MALFORMED | 'h0040_0000);
    error_enables(0, DEVCTL_FATAL | DEVCTL_NONFATAL, 1'b1, 1'b0);
    send(0, malformed_tlp(0));
    settle_messages("masked malformed");
    apb_write(reg_address(0, REG_UE_MASK), 'h0040_0000);

    note_phase("functions 1 and up pass function 0's bridge");
    error_enables(0, 0, 1'b0, 1'b0);
    apb_write(reg_address(1, REG_CE_MASK), 0);
    error_enables(1, DEVCTL_COR | DEVCTL_NONFATAL | DEVCTL_FATAL | DEVCTL_UR, 1'b1, 1'b0);
    send(1, ur_tlp(1));
    send(1, poisoned_tlp(1));
    settle_messages("function 0 bridge SERR# clear");
    error_enables(0, 0, 1'b0, 1'b1);
    send(1, ur_tlp(1));
    send(1, poisoned_tlp(1));
    settle_messages("function 0 bridge SERR# set, command SERR# clear");
    error_enables(0, 0, 1'b1, 1'b1);
    send(1, ur_tlp(1));
    send(1, malformed_tlp(1));
    send(1, poisoned_tlp(1));
    settle_messages("function 0 both SERR# enables");
    error_enables(2, DEVCTL_FATAL, 1'b0, 1'b0);
    send(2, malformed_tlp(2));
    settle_messages("function 2 fatal");

    note_phase("bursts");
    for (int index = 0; index < 12; index++) send(1, ur_tlp(1));
    for (int index = 0; index < 6; index++) send(2, malformed_tlp(2));
    settle_messages("burst");
    for (int round = 0; round < 6; round++) begin
      for (int index = 0; index < 3; index++) begin
        tlp_t tlp;
        tlp = ur_tlp(1);
        tlp.idle_before = rnd_range(TEST_STREAM, 0, 40);
        send(1, tlp);
      end
      repeat (rnd_range(TEST_STREAM, 0, 200)) @(negedge clk);
    end
    settle_messages("spaced bursts");
    $display("STAT ERR_NONFATAL from function 1: %0d, ERR_FATAL from function 2: %0d",
             message_count(MSG_ERR_NONFATAL, function_id(1)), message_count(MSG_ERR_FATAL, function_id(2)));

    note_phase("received error messages");
    for (int step = 0; step < 8; step++) begin
      bit [3:0] steps[8];
      bit [3:0] enables;
      // function 0 command, port command, function 0 bridge control, port bridge control
      steps = '{4'b0000, 4'b0010, 4'b0001, 4'b0011, 4'b0111, 4'b1011, 4'b1110, 4'b1111};
      enables = steps[step];
      error_enables(0, 0, enables[3], enables[1]);
      error_enables(last, 0, enables[2], enables[0]);
      for (int code = 0; code < 3; code++) begin
        int codes[3];
        codes = '{MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL};
        send(last, make_msg(ROUTE_TO_ROOT, codes[code], 0, endpoint_id(last), 0, 0, 0, 0));
      end
      settle_messages($sformatf("received error messages, enables %b", enables));
    end
    error_enables(0, 0, 1'b0, 1'b0);
    error_enables(1, 0, 1'b0, 1'b0);
    error_enables(2, 0, 1'b0, 1'b0);
    error_enables(last, 0, 1'b0, 1'b0);
  endtask

  // INTX: collapse of the downstream wires onto the upstream port's
  function automatic tlp_t intx_tlp(input int port, input int pin, input bit asserted);
    int code;
    code = (asserted ? MSG_INTA : MSG_DEASSERT_INTA) + pin;
    return make_msg(ROUTE_LOCAL, code, 0, endpoint_id(port), 0, 0, 0, 0);
  endfunction

  task automatic test_intx();
    int last;
    last = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    wake_all();

    note_phase("one virtual wire of port 1");
    send(1, intx_tlp(1, 0, 1'b1));
    settle_messages("Assert_INTA");
    send(1, intx_tlp(1, 0, 1'b0));
    settle_messages("Deassert_INTA");

    note_phase("swizzle: every virtual wire of every port");
    for (int port = 1; port < NUM_PORTS; port++) begin
      for (int pin = 0; pin < 4; pin++) begin
        send(port, intx_tlp(port, pin, 1'b1));
        settle_messages($sformatf("port %0d wire %0d asserted", port, pin));
        send(port, intx_tlp(port, pin, 1'b0));
        settle_messages($sformatf("port %0d wire %0d deasserted", port, pin));
      end
    end

    note_phase("two ports on one upstream wire");
    send(2, intx_tlp(2, 0, 1'b1));
    settle_messages("port 2 INTA");
    send(1, intx_tlp(1, 1, 1'b1));
    settle_messages("port 1 INTB on the same wire");
    send(2, intx_tlp(2, 0, 1'b0));
    settle_messages("port 2 lets go");
    send(1, intx_tlp(1, 1, 1'b0));
    settle_messages("port 1 lets go");

    note_phase("a port goes down with wires asserted");
    send(last, intx_tlp(last, 2, 1'b1));
    send(last, intx_tlp(last, 3, 1'b1));
    send(1, intx_tlp(1, (last + 2) % 4, 1'b1));
    settle_messages("asserted before the link goes down");
    link_down_and_back(last, 200);
    settle_messages("link back");
    send(1, intx_tlp(1, (last + 2) % 4, 1'b0));
    settle_messages("port 1 lets go");

    note_phase("INTx from the upstream port ends in the switch");
    send(0, intx_tlp(0, 0, 1'b1));
    send(0, intx_tlp(0, 3, 1'b0));
    settle_messages("upstream INTx");

    note_phase("random changes and pulses");
    for (int step = 0; step < 60; step++) begin
      int port;
      int pin;
      bit level;
      port = rnd_range(TEST_STREAM, 1, NUM_PORTS - 1);
      pin = rnd_range(TEST_STREAM, 0, 3);
      level = rnd_pct(TEST_STREAM, 55);
      send(port, intx_tlp(port, pin, level));
      if (rnd_pct(TEST_STREAM, 30)) send(port, intx_tlp(port, pin, !level));
      repeat (rnd_range(TEST_STREAM, 0, 60)) @(negedge clk);
    end
    settle_messages("random changes");

    note_phase("wires left asserted at the end");
    send(2, intx_tlp(2, 3, 1'b1));
    send(1, intx_tlp(1, 0, 1'b1));
    settle_messages("end state");
  endtask

  // PME GATHER: one PME_TO_Ack upstream once every downstream port has answered
  // Acks at port 0 so far; those of a phase are counted against this
  function automatic int acks_upstream();
    return message_count(MSG_PME_TO_ACK, 0);
  endfunction

  task automatic turn_off_round(input string what, input bit [NUM_PORTS-1:0] answering, input int expected_acks);
    int earlier;
    longint start;
    longint last_answer;
    longint offs_before[NUM_PORTS];
    longint acks_before[NUM_PORTS];
    bit waiting;
    earlier = acks_upstream();
    for (int port = 1; port < NUM_PORTS; port++) begin
      pme_answer[port] = answering[port];
      offs_before[port] = pme_turn_offs[port];
      acks_before[port] = pme_acks_sent[port];
    end
    send(0, make_msg(ROUTE_BROADCAST, MSG_PME_TURN_OFF, 0, ROOT_ID, 0, 0, 0, 0));
    wait_quiet();

    // Every partner that got the PME_Turn_Off and answers has sent its PME_TO_Ack
    start = cycle;
    do begin
      @(negedge clk);
      waiting = 1'b0;
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (answering[port] && link_up[port] && pme_turn_offs[port] > offs_before[port] &&
            pme_acks_sent[port] == acks_before[port])
          waiting = 1'b1;
      end
    end while (waiting && cycle - start < 3000);
    if (waiting) tb_error($sformatf("%s: a link partner never answered PME_Turn_Off", what));
    settle_messages(what);
    start = cycle;
    while (acks_upstream() - earlier < expected_acks && cycle - start < 2000) @(negedge clk);
    if (acks_upstream() - earlier != expected_acks) begin
      tb_error($sformatf("%s: %0d PME_TO_Ack at port 0, expected %0d", what, acks_upstream() - earlier, expected_acks));
    end
    last_answer = -1;
    for (int port = 1; port < NUM_PORTS; port++) if (pme_last_ack[port] > last_answer) last_answer = pme_last_ack[port];
    $display("[%0d] %s: %0d PME_TO_Ack upstream, last answer from below at %0d", cycle, what,
             acks_upstream() - earlier, last_answer);
  endtask

  task automatic test_pme_gather();
    bit [NUM_PORTS-1:0] everyone;
    int last;
    last = NUM_PORTS - 1;
    everyone = '1;
    tx_log_enable = 1'b1;
    wake_all();
    for (int port = 1; port < NUM_PORTS; port++) pme_answer_max[port] = 400;

    note_phase("every port up and answering");
    turn_off_round("every port answers", everyone, 1);
    turn_off_round("every port answers again", everyone, 1);

    note_phase("a port down");
    link_hold_down[2] = 1'b1;
    wait_link(2, LINK_DOWN);
    turn_off_round("port 2 down", everyone, 1);
    link_hold_down[2] = 1'b0;
    wait_link(2, LINK_L0);
    wake_port(2);

    note_phase("a port goes down while the switch waits");
    turn_off_round("port silent", everyone & ~(1 << last), 0);
    begin
      int earlier;
      earlier = acks_upstream();
      link_down_and_back(last, 100);
      settle_messages("silent port went down");
      if (acks_upstream() != earlier + 1) tb_error("no PME_TO_Ack after the silent port went down");
    end

    note_phase("no downstream port up");
    for (int port = 1; port < NUM_PORTS; port++) link_hold_down[port] = 1'b1;
    for (int port = 1; port < NUM_PORTS; port++) wait_link(port, LINK_DOWN);
    repeat (50) @(negedge clk);
    turn_off_round("no port up", everyone, 1);
    for (int port = 1; port < NUM_PORTS; port++) link_hold_down[port] = 1'b0;
    for (int port = 1; port < NUM_PORTS; port++) wait_link(port, LINK_L0);
    for (int port = 1; port < NUM_PORTS; port++) wake_port(port);

    note_phase("a second PME_Turn_Off restarts the wait");
    turn_off_round("first of two", everyone & ~(1 << 1), 0);
    pme_answer[1] = 1'b1;
    turn_off_round("second of two", everyone, 1);

    note_phase("stray PME_TO_Ack");
    send(1, make_msg(ROUTE_GATHERED, MSG_PME_TO_ACK, 0, endpoint_id(1), 0, 0, 0, 0));
    settle_messages("stray while not waiting");
    pme_answer[last] = 1'b0;
    for (int port = 1; port < last; port++) pme_answer[port] = 1'b1;
    send(0, make_msg(ROUTE_BROADCAST, MSG_PME_TURN_OFF, 0, ROOT_ID, 0, 0, 0, 0));
    wait_quiet();
    send(1, make_msg(ROUTE_GATHERED, MSG_PME_TO_ACK, 0, endpoint_id(1), 0, 0, 0, 0));
    settle_messages("second answer from a port that has answered");
    send(last, make_msg(ROUTE_GATHERED, MSG_PME_TO_ACK, 0, endpoint_id(last), 0, 0, 0, 0));
    settle_messages("the last port answers late");
  endtask

  // PME SAMPLE: the ports waited for are those reported up in the cycle of the
  // PME_Turn_Off's last beat. A port whose link leaves the down state at cycle u, with
  // nothing held for it, is reported up from cycle u + 10.
  localparam int REPORT_AFTER_LINK = 10;

  function automatic tlp_t turn_off();
    return make_msg(ROUTE_BROADCAST, MSG_PME_TURN_OFF, 0, ROOT_ID, 0, 0, 0, 0);
  endfunction

  // Sends a PME_Turn_Off whose beat is taken at cycle due or just after, returns that cycle
  task automatic turn_off_at(input longint due, output longint taken);
    longint sop_before;
    sop_before = rx_last_sop[0];
    rx_hold[0] = 1'b1;
    send(0, turn_off());
    while (cycle < due - 1) @(negedge clk);
    rx_hold[0] = 1'b0;
    while (rx_last_sop[0] == sop_before) @(negedge clk);
    taken = rx_last_sop[0];
  endtask

  task automatic expect_acks(input int earlier, input int expected, input int timeout, input string what);
    longint start;
    start = cycle;
    while (acks_upstream() - earlier < expected && cycle - start < timeout) @(negedge clk);
    repeat (200) @(negedge clk);
    if (acks_upstream() - earlier != expected) begin
      tb_error($sformatf("%s: %0d PME_TO_Ack at port 0, expected %0d", what, acks_upstream() - earlier, expected));
    end
  endtask

  task automatic test_pme_sample();
    int last;
    last = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    wake_all();
    for (int port = 1; port < NUM_PORTS; port++) pme_answer_max[port] = 20;

    for (int round = 0; round < 4; round++) begin
      int earlier;
      longint up;
      longint due;
      longint taken;
      bit waited;
      string what;
      // The turn-off's last beat 4 or 3 cycles before the report, or 3 or 4 cycles after it
      due = (round < 2) ? -4 + round : 3 + round - 2;
      what = $sformatf("port %0d reported up %0d cycles %s the PME_Turn_Off's last beat", last, (due < 0) ? -due : due,
                       (due < 0) ? "after" : "before");
      note_phase(what);
      for (int port = 1; port < last; port++) pme_answer[port] = 1'b1;
      pme_answer[last] = 1'b0;
      link_hold_down[last] = 1'b1;
      wait_link(last, LINK_DOWN);
      repeat (100) @(negedge clk);
      link_hold_down[last] = 1'b0;
      while (link_state[last] == LINK_DOWN) @(negedge clk);
      up = cycle;
      earlier = acks_upstream();
      turn_off_at(up + REPORT_AFTER_LINK + due, taken);
      waited = taken >= up + REPORT_AFTER_LINK;
      $display("[%0d] %s: link left 0 at cycle %0d, turn-off taken at %0d, port %0d %s", cycle, what, up, taken, last,
               waited ? "waited for" : "not waited for");
      if (taken - (up + REPORT_AFTER_LINK) >= -1 && taken - (up + REPORT_AFTER_LINK) <= 0) begin
        tb_error($sformatf("%s: the turn-off was taken at cycle %0d, too close to the report to tell", what, taken));
      end
      expect_acks(earlier, waited ? 0 : 1, 2000, what);
      if (waited) begin
        // The silent port answers by going down
        link_hold_down[last] = 1'b1;
        wait_link(last, LINK_DOWN);
        expect_acks(earlier, 1, 2000, $sformatf("%s, then its link down", what));
        link_hold_down[last] = 1'b0;
        wait_link(last, LINK_L0);
      end
      wake_port(last);
      settle_messages(what);
    end

    note_phase("a silent port goes down 2 cycles after the turn-off's last beat");
    begin
      int earlier;
      longint taken;
      earlier = acks_upstream();
      pme_answer[last] = 1'b0;
      turn_off_at(cycle + 4, taken);
      while (cycle < taken + 1) @(negedge clk);
      link_hold_down[last] = 1'b1;
      wait_link(last, LINK_DOWN);
      expect_acks(earlier, 1, 2000, "silent port down just after the turn-off");
      link_hold_down[last] = 1'b0;
      wait_link(last, LINK_L0);
      wake_port(last);
    end
    settle_messages("pme_sample end");
  endtask

  // PME OWED: with every downstream link down each PME_Turn_Off ends its wait at once.
  // An answer is owed until port 0's posted header credit for it is consumed. The
  // partner starts with no posted credit, so N - 1 answers are owed and the N-th
  // PME_Turn_Off gets none. Later the partner leaves room for exactly one answer and
  // holds tx_ready low. Once that answer is offered on tx_* it waits only for
  // tx_ready and is no longer owed, so N more PME_Turn_Off give N - 1 answers owed.
  // Credit is always granted with room to spare, so an answer too many would leave.
  task automatic send_turn_offs(input int count, input int spacing);
    for (int round = 0; round < count; round++) begin
      send(0, turn_off());
      repeat (spacing) @(negedge clk);
    end
  endtask

  task automatic test_pme_owed();
    int earlier;
    int ready_pct;
    longint start;
    tx_log_enable = 1'b1;
    for (int port = 1; port < NUM_PORTS; port++) link_hold_down[port] = 1'b1;
    for (int port = 1; port < NUM_PORTS; port++) wait_link(port, LINK_DOWN);
    repeat (50) @(negedge clk);

    // Waiting for posted credit
    note_phase($sformatf("%0d PME_Turn_Off with no posted credit", NUM_PORTS));
    earlier = acks_upstream();
    send_turn_offs(NUM_PORTS, 100);
    repeat (300) @(negedge clk);
    if (acks_upstream() != earlier) tb_error("pme_owed: a PME_TO_Ack left without posted credit");
    partner_grant[0][0][FC_PH] += 2 * NUM_PORTS;
    expect_acks(earlier, NUM_PORTS - 1, 2000, "answers owed while posted credit was missing");

    // Spend the spare credit but one, one answer at a time
    note_phase("answers that leave at once");
    for (int round = 0; round < NUM_PORTS; round++) begin
      earlier = acks_upstream();
      send_turn_offs(1, 0);
      expect_acks(earlier, 1, 2000, "an answer with posted credit");
    end

    // Waiting only for tx_ready
    note_phase("an answer that waits only for tx_ready");
    ready_pct = tx_ready_pct[0];
    tx_ready_pct[0] = 0;
    repeat (4) @(negedge clk);
    earlier = acks_upstream();
    start = cycle;
    send_turn_offs(1, 0);
    while (tx_first_sop[0] < start && cycle - start < 2000) @(negedge clk);
    if (tx_first_sop[0] < start) tb_error("pme_owed: the answer with posted credit was never offered on tx_*");
    note_phase($sformatf("%0d PME_Turn_Off behind it with no posted credit left", NUM_PORTS));
    send_turn_offs(NUM_PORTS, 100);
    repeat (300) @(negedge clk);
    if (acks_upstream() != earlier) tb_error("pme_owed: a PME_TO_Ack left while tx_ready was low");
    tx_ready_pct[0] = ready_pct;
    expect_acks(earlier, 1, 2000, "the answer that waited only for tx_ready");
    partner_grant[0][0][FC_PH] += 2 * NUM_PORTS;
    expect_acks(earlier, NUM_PORTS, 2000, "answers owed behind the one that waited only for tx_ready");

    for (int port = 1; port < NUM_PORTS; port++) link_hold_down[port] = 1'b0;
    for (int port = 1; port < NUM_PORTS; port++) wait_link(port, LINK_L0);
    wake_all();
    settle_messages("pme_owed end");
  endtask

  // PME TURN-OFF EDGE: the PME_Turn_Off's beat at each offset around a port's report
  // rising or falling. The ports waited for are those whose rx_fc_valid is high in the
  // cycle of the beat.
  localparam int EDGE_SPAN = 6;
  localparam int EDGE_SETTLE = 300;  // for the answers that are due to leave
  localparam int EDGE_AT_ONCE = 256;  // the local sink's latency bound

  longint edge_offs[NUM_PORTS];
  longint edge_answers[NUM_PORTS];
  int edge_earlier;
  int edge_log_start;

  function automatic void edge_mark();
    for (int port = 0; port < NUM_PORTS; port++) begin
      edge_offs[port] = pme_turn_offs[port];
      edge_answers[port] = pme_acks_sent[port];
    end
    edge_earlier = acks_upstream();
    edge_log_start = tx_log[0].size();
  endfunction

  // An int index of a per-port array leaves its upper bits unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit edge_copy(input int port);
    return pme_turn_offs[port] > edge_offs[port];
  endfunction

  function automatic bit edge_answered(input int port);
    return pme_acks_sent[port] > edge_answers[port];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A port waited for is done once it has answered or stopped being reported up
  function automatic bit edge_done(input int port, input longint taken);
    return edge_answered(port) || report_fell[port] > taken;
  endfunction

  // The earlier of its answer's last beat and its first cycle not reported up
  function automatic longint edge_end(input int port, input longint taken);
    longint ended;
    ended = -1;
    if (edge_answered(port)) ended = pme_last_ack[port];
    if (report_fell[port] > taken && (ended < 0 || report_fell[port] < ended)) ended = report_fell[port];
    return ended;
  endfunction

  // First beat of the first PME_TO_Ack at port 0 since the mark, or -1
  function automatic longint edge_ack_sop();
    for (int index = edge_log_start; index < tx_log[0].size(); index++) begin
      tlp_t seen;
      seen = tx_log[0][index];
      if (!seen.nullify && is_msg(seen) && msg_code_of(seen) == MSG_PME_TO_ACK) return seen.sop_cycle;
    end
    return -1;
  endfunction

  function automatic void edge_expect(input string what, input int expected);
    if (acks_upstream() - edge_earlier != expected) begin
      tb_error($sformatf("%s: %0d PME_TO_Ack at port 0, expected %0d", what, acks_upstream() - edge_earlier,
                         expected));
    end
  endfunction

  // The partners waited for answer, the held one last, and those that cannot answer
  // go down. Exactly one PME_TO_Ack must reach port 0, after the last of them.
  task automatic edge_check(input string what, input longint taken, input int held);
    logic [NUM_PORTS-1:0] waited;
    bit [NUM_PORTS-1:0] dropped;
    bit pending;
    longint start;
    longint last_end;
    longint ack_sop;
    waited = reported_in(taken);
    waited[0] = 1'b0;

    // Answers of the partners that are not held back
    start = cycle;
    do begin
      @(negedge clk);
      pending = 1'b0;
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (waited[port] && port != held && pme_answer[port] && !edge_done(port, taken)) pending = 1'b1;
      end
    end while (pending && cycle - start < 2000);
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (waited[port] && port != held && pme_answer[port] && !edge_done(port, taken)) begin
        tb_error($sformatf("%s: port %0d, reported up at the PME_Turn_Off, %s", what, port,
                           edge_copy(port) ? "never answered" : "got no copy of it"));
      end
    end
    repeat (EDGE_SETTLE) @(negedge clk);
    pending = 1'b0;
    for (int port = 1; port < NUM_PORTS; port++) if (waited[port] && !edge_done(port, taken)) pending = 1'b1;
    edge_expect($sformatf("%s, ports waited for %b, after the answers", what, waited), pending ? 0 : 1);

    // The held answer
    if (held >= 0) begin
      rx_hold[held] = 1'b0;
      repeat (EDGE_SETTLE) @(negedge clk);
      pending = 1'b0;
      for (int port = 1; port < NUM_PORTS; port++) if (waited[port] && !edge_done(port, taken)) pending = 1'b1;
      edge_expect($sformatf("%s, after port %0d %s", what, held, edge_copy(held) ? "answered" : "got no copy"),
                  pending ? 0 : 1);
    end

    // Ports still waited for answer by going down
    dropped = '0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (waited[port] && !edge_done(port, taken)) begin
        dropped[port] = 1'b1;
        link_hold_down[port] = 1'b1;
      end
    end
    if (dropped != '0) begin
      for (int port = 1; port < NUM_PORTS; port++) if (dropped[port]) wait_link(port, LINK_DOWN);
      repeat (EDGE_SETTLE) @(negedge clk);
      edge_expect($sformatf("%s, after ports %b went down", what, dropped), 1);
    end

    last_end = -1;
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (waited[port] && edge_end(port, taken) > last_end) last_end = edge_end(port, taken);
    end
    ack_sop = edge_ack_sop();
    if (ack_sop >= 0 && ack_sop <= last_end) begin
      tb_error($sformatf("%s: PME_TO_Ack began at port 0 in cycle %0d, the last port waited for was done in %0d",
                         what, ack_sop, last_end));
    end
    $display("[%0d] %s: beat in cycle %0d, ports waited for %b, last done in %0d, PME_TO_Ack in %0d", cycle, what,
             taken, waited, last_end, ack_sop);
    for (int port = 1; port < NUM_PORTS; port++) if (dropped[port]) link_hold_down[port] = 1'b0;
    for (int port = 1; port < NUM_PORTS; port++) if (dropped[port]) wait_link(port, LINK_L0);
  endtask

  // The port's link returns and its answer is held until the others have answered. The
  // offset is counted from the report that the specification gives, 10 cycles after the
  // return, and shift moves the beat to reach it.
  task automatic edge_rise_round(input int port, input int offset, input int shift, output int seen);
    string what;
    longint up;
    longint taken;
    longint reported;
    longint start;
    what = $sformatf("beat %0d cycles from port %0d's report rising", offset, port);
    for (int other = 1; other < NUM_PORTS; other++) pme_answer[other] = 1'b1;
    rx_hold[port] = 1'b1;
    link_hold_down[port] = 1'b1;
    wait_link(port, LINK_DOWN);
    repeat (50) @(negedge clk);
    link_hold_down[port] = 1'b0;
    while (link_state[port] == LINK_DOWN) @(negedge clk);
    up = cycle;
    edge_mark();
    turn_off_at(up + REPORT_AFTER_LINK + offset + shift, taken);
    start = cycle;
    while (rx_fc_valid[port] !== 1'b1 && cycle - start < 2048) @(negedge clk);
    @(negedge clk);
    reported = first_up_cycle[port];
    if (rx_fc_valid[port] !== 1'b1 || reported != link_return[port] + REPORT_AFTER_LINK) begin
      tb_error($sformatf("%s: link_state left 0 in cycle %0d, rx_fc_valid rose in cycle %0d", what,
                         link_return[port], (rx_fc_valid[port] === 1'b1) ? reported : -1));
    end
    seen = int'(taken - link_return[port] - REPORT_AFTER_LINK);
    edge_check($sformatf("%s (seen %0d)", what, seen), taken, port);

    // A broadcast this far from the report is routed by the state on either side
    if (seen < -ROUTE_FLUX && edge_copy(port)) begin
      tb_error($sformatf("%s: port %0d got a copy, its report came %0d cycles after the beat", what, port, -seen));
    end
    if (seen > ROUTE_FLUX && !edge_copy(port)) begin
      tb_error($sformatf("%s: port %0d got no copy, its report came %0d cycles before the beat", what, port, seen));
    end
    settle_messages(what);
  endtask

  // Set at a rising edge, so that the partner's next step sees it whatever the order of events
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic drop_link_at(input int port, input longint due);
    do @(posedge clk); while (cycle < due);
    link_hold_down[port] = 1'b1;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // A silent port's link goes down; lag is from the drop to its first cycle not reported up
  task automatic edge_fall_round(input int port, input int offset, input longint lag, output int seen);
    string what;
    longint due;
    longint taken;
    longint start;
    what = $sformatf("beat %0d cycles from port %0d's report falling", offset, port);
    for (int other = 1; other < NUM_PORTS; other++) pme_answer[other] = other != port;
    due = cycle + 20;
    edge_mark();
    fork
      drop_link_at(port, due);
    join_none
    turn_off_at(due + lag + offset, taken);
    start = cycle;
    while (report_fell[port] < due && cycle - start < 2048) @(negedge clk);
    if (report_fell[port] < due) tb_error($sformatf("%s: rx_fc_valid of port %0d never fell", what, port));
    seen = int'(taken - report_fell[port]);
    edge_check($sformatf("%s (seen %0d)", what, seen), taken, -1);
    link_hold_down[port] = 1'b0;
    wait_link(port, LINK_L0);
    settle_messages(what);
  endtask

  // Every downstream port but those in up held down
  task automatic edge_only_up(input bit [NUM_PORTS-1:0] up, input string what, input int held);
    longint taken;
    longint ack_sop;
    note_phase(what);
    for (int port = 1; port < NUM_PORTS; port++) link_hold_down[port] = !up[port];
    for (int port = 1; port < NUM_PORTS; port++) if (!up[port]) wait_link(port, LINK_DOWN);
    for (int port = 1; port < NUM_PORTS; port++) pme_answer[port] = 1'b1;
    repeat (50) @(negedge clk);
    if (held >= 0) rx_hold[held] = 1'b1;
    edge_mark();
    turn_off_at(cycle + 4, taken);
    edge_check(what, taken, held);
    ack_sop = edge_ack_sop();
    if (up == '0 && (ack_sop < 0 || ack_sop - taken > EDGE_AT_ONCE)) begin
      tb_error($sformatf("%s: PME_TO_Ack in cycle %0d for the beat in cycle %0d, not at once", what, ack_sop, taken));
    end
    for (int port = 1; port < NUM_PORTS; port++) link_hold_down[port] = 1'b0;
    for (int port = 1; port < NUM_PORTS; port++) wait_link(port, LINK_L0);
    settle_messages(what);
  endtask

  task automatic test_pme_turn_off_edge();
    bit [2*EDGE_SPAN:0] rise_seen;
    bit [2*EDGE_SPAN:0] fall_seen;
    int rising;
    int falling;
    int seen;
    int offset;
    int shift;
    int rounds;
    longint due;
    longint lag;
    rising = NUM_PORTS - 1;
    falling = 1;
    rise_seen = '0;
    fall_seen = '0;
    tx_log_enable = 1'b1;
    report_edges_clear();
    for (int port = 1; port < NUM_PORTS; port++) pme_answer_max[port] = 20;

    // The beat can land a cycle off the one asked for, so each offset is tried until
    // it is seen, moving the later requests by the miss
    note_phase("report rising");
    offset = -EDGE_SPAN;
    shift = 0;
    rounds = 0;
    while (offset <= EDGE_SPAN && rounds < 3 * EDGE_SPAN) begin
      edge_rise_round(rising, offset, shift, seen);
      rounds++;
      if (seen >= -EDGE_SPAN && seen <= EDGE_SPAN) rise_seen[seen+EDGE_SPAN] = 1'b1;
      shift += offset - seen;
      while (offset <= EDGE_SPAN && rise_seen[offset+EDGE_SPAN]) offset++;
    end

    // The drop's lag is measured once
    note_phase("report falling");
    due = cycle + 20;
    fork
      drop_link_at(falling, due);
    join_none
    while (report_fell[falling] < due) @(negedge clk);
    lag = report_fell[falling] - due;
    link_hold_down[falling] = 1'b0;
    wait_link(falling, LINK_L0);
    repeat (100) @(negedge clk);
    offset = -EDGE_SPAN;
    rounds = 0;
    while (offset <= EDGE_SPAN && rounds < 3 * EDGE_SPAN) begin
      edge_fall_round(falling, offset, lag, seen);
      rounds++;
      if (seen >= -EDGE_SPAN && seen <= EDGE_SPAN) fall_seen[seen+EDGE_SPAN] = 1'b1;
      lag += offset - seen;
      while (offset <= EDGE_SPAN && fall_seen[offset+EDGE_SPAN]) offset++;
    end
    if (rise_seen != '1 || fall_seen != '1) begin
      tb_error($sformatf("offsets -%0d to %0d not all covered: rising %b, falling %b", EDGE_SPAN, EDGE_SPAN,
                         rise_seen, fall_seen));
    end

    edge_only_up('0, "no downstream port up", -1);
    edge_only_up(NUM_PORTS'(2), "only port 1 up, its answer held", 1);
  endtask
