// Parity error injection, RAM corruption, containment and internal error tests, included in tb_tests.

  // ERROR REGISTERS
  localparam int REG_UE_STATUS = 'h104;
  localparam int REG_UE_MASK = 'h108;
  localparam int REG_UE_SEVERITY = 'h10c;
  localparam int REG_FIRST_ERROR = 'h118;
  localparam int REG_HEADER_LOG = 'h11c;
  localparam int REG_SAFETY = 'h150;
  localparam int REG_INT_ENABLE = 'h154;
  localparam int REG_CONTAIN = 'h1a0;
  localparam int REG_INJECT = 'h1a4;
  localparam int REG_PARITY_COUNT = 'h1a8;  // one register a hop, header errors in 15:0

  localparam int UE_INTERNAL = 22;
  localparam int SAFETY_FAULT = 1;
  localparam int SAFETY_UNCORR = 2;
  localparam int DEVSTA_NONFATAL = 17;
  localparam int DEVSTA_FATAL = 18;
  localparam int INJECT_ARM = 'h100;

  localparam int HOP_XBAR_IN = 0;
  localparam int HOP_XBAR_OUT = 1;
  localparam int HOP_EGRESS = 2;
  localparam int KIND_HEADER = 0;
  localparam int KIND_FIRST = 1;
  localparam int KIND_LATER = 2;

  localparam int OUTCOME_NONE = 0;
  localparam int OUTCOME_GOOD = 1;
  localparam int OUTCOME_POISONED = 2;
  localparam int OUTCOME_NULLIFIED = 3;

  localparam int ERROR_TAG = 'he0;  // tags of the error tests' own TLPs, below CFG_TAG_FIRST

  int parity_count[3][2];  // counts the specification gives, by hop and header or payload
  int error_index;

  // APB read whose value the test also checks
  task automatic apb_get(input int address, output int value);
    int id;
    id = apb_submit(1'b0, address, 0, 0, 0);
    while (apb_completed < id) @(negedge clk);
    value = apb_values[id];
    apb_values.delete(id);
  endtask

  // A 3-dword write of 16 dwords: a header, payload in the highest lane of its first beat,
  // and at least two beats in both builds. The address makes every header unique.
  function automatic tlp_t error_tlp(input int source, input int dest, input int length = 16);
    longint unsigned address;
    error_index++;
    address = ((dest == 0) ? UP_MEM : mem_base(dest)) + 'h40_0000 + 64'(error_index) * 'h200;
    return make_mem(1'b1, address, length, 0, 0, endpoint_id(source), ERROR_TAG + error_index % 16);
  endfunction

  function automatic string kind_name(input int kind);
    case (kind)
      KIND_HEADER: return "header";
      KIND_FIRST: return "first-beat payload";
      default: return "later-beat payload";
    endcase
  endfunction

  function automatic string hop_name(input int hop);
    case (hop)
      HOP_XBAR_IN: return "crossbar input";
      HOP_XBAR_OUT: return "crossbar output";
      default: return "egress port";
    endcase
  endfunction

  // The dword of the TLP whose lane carries the corrupted parity or data
  function automatic int error_dword(input int kind);
    case (kind)
      KIND_FIRST: return BEAT_DW - 1;
      KIND_LATER: return BEAT_DW;
      default: return -1;
    endcase
  endfunction

  task automatic wait_outcome();
    repeat (40) @(negedge clk);
    wait_quiet(200);
  endtask

  // The outcome at the pins that the specification gives for each kind
  task automatic check_outcome(input int kind, input string what);
    int outcome;
    outcome = cm_parity_outcome();
    $display("[%0d] %s: outcome %0d", cycle, what, outcome);
    case (kind)
      KIND_HEADER:
      if (outcome != OUTCOME_NONE && outcome != OUTCOME_NULLIFIED)
        tb_error($sformatf("%s: a TLP with a header error left (outcome %0d)", what, outcome));
      KIND_FIRST:
      if (outcome != OUTCOME_POISONED) tb_error($sformatf("%s: the TLP did not leave poisoned (outcome %0d)", what, outcome));
      default:
      if (outcome != OUTCOME_NONE && outcome != OUTCOME_NULLIFIED)
        tb_error($sformatf("%s: a TLP with a later-beat error left (outcome %0d)", what, outcome));
    endcase
  endtask

  task automatic check_counters(input int hop, input string what);
    int value;
    apb_get(reg_address(0, REG_PARITY_COUNT + 4 * hop), value);
    if (value != (parity_count[hop][1] << 16 | parity_count[hop][0])) begin
      tb_error($sformatf(
               "%s: %s counters read %08x, expected %0d header and %0d payload errors",
               what,
               hop_name(
                   hop
               ),
               value,
               parity_count[hop][0],
               parity_count[hop][1]
               ));
    end
  endtask

  task automatic check_contain(input int expected, input string what);
    int value;
    apb_get(reg_address(0, REG_CONTAIN), value);
    if (value != expected) tb_error($sformatf("%s: CONTAIN reads %02x, expected %02x", what, value, expected));
  endtask

  // Uncorrectable Internal Error in function 0, FAULT and the pins that follow it
  task automatic check_internal_error(input tlp_t tlp, input bit logged, input string what);
    int value;
    apb_get(reg_address(0, REG_UE_STATUS), value);
    if (!value[UE_INTERNAL]) tb_error($sformatf("%s: Uncorrectable Internal Error status not set", what));
    apb_get(reg_address(0, REG_SAFETY), value);
    if (!value[0]) tb_error($sformatf("%s: FAULT not set", what));
    if (fault !== 1'b1) tb_error($sformatf("%s: fault low", what));
    if (logged) begin
      apb_get(reg_address(0, REG_FIRST_ERROR), value);
      if (int'(value[4:0]) != UE_INTERNAL) tb_error($sformatf("%s: First Error Pointer %0d", what, value[4:0]));
      for (int index = 0; index < 3; index++) begin
        logic [31:0] expected;
        expected = tlp.dw[index];
        apb_get(reg_address(0, REG_HEADER_LOG + 4 * index), value);
        if (index == 0) begin
          value[14] = 1'b0;
          expected[14] = 1'b0;
        end
        if (value != expected) begin
          tb_error($sformatf("%s: header log dword %0d reads %08x, expected %08x", what, index, value, expected));
        end
      end
    end
  endtask

  task automatic clear_internal_error(input string what);
    apb_write(reg_address(0, REG_UE_STATUS), 1 << UE_INTERNAL);
    apb_write(reg_address(0, REG_SAFETY), SAFETY_FAULT | SAFETY_UNCORR);
    repeat (4) @(negedge clk);
    if (fault !== 1'b0) tb_error($sformatf("%s: fault still high after FAULT was cleared", what));
    if (irq !== 1'b0) tb_error($sformatf("%s: irq still high after FAULT was cleared", what));
  endtask

  // A contained port's TLPs never leave, the other ports' still do, and after the
  // release the port's own traffic flows again
  task automatic contained_round(input int port, input int dest, input string what);
    int other;
    other = (port == 0) ? dest % (NUM_PORTS - 1) + 1 : 0;
    if (other == dest) other = (dest == 1) ? 2 : 1;
    if (other == port) other = NUM_PORTS - 1;
    send(port, error_tlp(port, dest, 4));
    send(port, make_mem(1'b0, (dest == 0) ? UP_MEM : mem_base(dest), 4, 0, 0, endpoint_id(port), ERROR_TAG));
    send_expect(other, dest, error_tlp(other, dest, 4));
    wait_quiet(100);
    apb_write(reg_address(0, REG_CONTAIN), 1 << port);
    check_contain(0, $sformatf("%s, after the release", what));
    repeat (8) @(negedge clk);
    send_expect(port, dest, error_tlp(port, dest, 8));
    wait_quiet(100);
    check_arrivals(what);
  endtask

  // PAR_INJECT: every hop and kind, on several ports
  task automatic inject_case(input int hop, input int kind, input int port, input bit pressure);
    int source;
    int dest;
    int value;
    tlp_t tlp;
    string what;
    if (hop == HOP_XBAR_IN) begin
      source = port;
      dest   = (port == 0) ? 1 + (kind + hop) % (NUM_PORTS - 1) : ((kind == KIND_LATER) ? port % (NUM_PORTS - 1) + 1 : 0);
    end else begin
      dest   = port;
      source = (port == 0) ? 1 + kind % (NUM_PORTS - 1) : 0;
    end
    what = $sformatf("%s error at the %s of port %0d, port %0d to %0d", kind_name(kind), hop_name(hop), port, source, dest);
    note_phase(what);
    tx_log_enable = 1'b1;
    if (pressure) begin
      rx_gap_pct[source]  = 30;
      tx_ready_pct[dest] = 50;
    end

    tlp = error_tlp(source, dest);
    apb_write(reg_address(0, REG_INJECT), hop | kind << 2 | port << 4 | INJECT_ARM);
    apb_get(reg_address(0, REG_INJECT), value);
    if (!value[8]) tb_error($sformatf("%s: INJECT_ARM reads zero before any TLP passed", what));
    cm_parity_mark(source, tlp.dw, tlp.ndw, hop, kind, error_dword(kind), 1);
    send(source, tlp);
    wait_outcome();
    cm_parity_settle(cycle);
    check_outcome(kind, what);

    apb_get(reg_address(0, REG_INJECT), value);
    if (value[8]) tb_error($sformatf("%s: INJECT_ARM still set after the injection", what));
    parity_count[hop][kind != KIND_HEADER]++;
    check_counters(hop, what);
    check_internal_error(tlp, 1'b1, what);
    if (irq !== 1'b1) tb_error($sformatf("%s: irq low with FAULT and its INT_ENABLE set", what));
    rx_gap_pct[source]  = 0;
    tx_ready_pct[dest] = 100;

    if (kind == KIND_HEADER) begin
      check_contain(1 << source, what);
      contained_round(source, dest, what);
    end else begin
      check_contain(0, what);
      send_expect(source, dest, error_tlp(source, dest));
      wait_quiet(100);
      check_arrivals(what);
    end
    clear_internal_error(what);
  endtask

  task automatic unmask_internal_error();
    apb_write(reg_address(0, REG_UE_MASK), 0);
    apb_write(reg_address(0, REG_INT_ENABLE), 1);
  endtask

  task automatic test_par_inject();
    unmask_internal_error();
    for (int hop = 0; hop < 3; hop++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int port;
        port = 1 + (3 * hop + kind) % (NUM_PORTS - 1);
        inject_case(hop, kind, port, (hop + kind) % 2 == 1);
        port = ((hop + kind) % 2 == 0) ? 0 : port % (NUM_PORTS - 1) + 1;
        inject_case(hop, kind, port, (hop + kind) % 2 == 0);
      end
    end

    // Hop or kind 3 arms nothing
    apb_write(reg_address(0, REG_INJECT), 3 | 1 << 4 | INJECT_ARM);
    apb_read(reg_address(0, REG_INJECT));
    apb_write(reg_address(0, REG_INJECT), 3 << 2 | 1 << 4 | INJECT_ARM);
    apb_read(reg_address(0, REG_INJECT));
    for (int hop = 0; hop < 3; hop++) check_counters(hop, "after hop or kind 3");

    // A configuration write from the link leaves the counters and the injection register
    cfg_link(1'b1, 0, REG_PARITY_COUNT, 0);
    cfg_link(1'b1, 0, REG_INJECT, HOP_XBAR_IN | 1 << 4 | INJECT_ARM);
    check_counters(HOP_XBAR_IN, "after a configuration write from the link");
    apb_read(reg_address(0, REG_INJECT));

    // A write to a counter register clears both of its counters
    for (int hop = 0; hop < 3; hop++) begin
      apb_write(reg_address(0, REG_PARITY_COUNT + 4 * hop), 0, 'h1);
      parity_count[hop][0] = 0;
      parity_count[hop][1] = 0;
      check_counters(hop, "after a counter write");
    end
  endtask

  // PAR_CUT_THROUGH: a header error that meets a 512-byte write after its first beat left the ingress
  task automatic test_par_cut_through();
    int source;
    int dest;
    int other;
    int value;
    longint base;
    source = 1;
    dest = NUM_PORTS - 1;
    other = 0;
    unmask_internal_error();
    tx_log_enable = 1'b1;
    for (int hop = HOP_XBAR_OUT; hop <= HOP_EGRESS; hop++) begin
      tlp_t tlp;
      string what;
      what = $sformatf("header error at the %s of a cut-through write from port %0d to %0d", hop_name(hop), source, dest);
      note_phase(what);
      rx_gap_pct[source] = 75;
      tlp = error_tlp(source, dest, 128);
      apb_write(reg_address(0, REG_INJECT), hop | KIND_HEADER << 2 | dest << 4 | INJECT_ARM);
      cm_parity_mark(source, tlp.dw, tlp.ndw, hop, KIND_HEADER, -1, 1);
      send(source, tlp);
      wait_outcome();
      cm_parity_settle(cycle);
      check_outcome(KIND_HEADER, what);
      apb_get(reg_address(0, REG_INJECT), value);
      if (value[8]) tb_error($sformatf("%s: INJECT_ARM still set after the injection", what));
      parity_count[hop][0]++;
      check_counters(hop, what);
      check_internal_error(tlp, 1'b1, what);
      check_contain(1 << source, what);
      rx_gap_pct[source] = 0;
      apb_write(reg_address(0, REG_CONTAIN), 1 << source);
      repeat (8) @(negedge clk);

      // More writes than the partner's credits hold, from both ports, must all leave. The
      // other port sends no more than its own data credits hold, because the model cannot
      // tell when the switch frees them and would leave an overflow open in function 0.
      base = tx_good[dest];
      for (int index = 0; index < 8; index++) begin
        send_expect(source, dest, error_tlp(source, dest, 128));
        if (index < 4) send_expect(other, dest, error_tlp(other, dest, 128));
      end
      wait_good(dest, base + 12, 40000, $sformatf("%s, writes after the release", what));
      check_arrivals(what);
      clear_internal_error(what);

      // The partner's credits come back before the next write, which must not wait for them
      repeat (credit_loop[dest] + 100) @(negedge clk);
    end
  endtask

  // PAR_CONTAIN: containment and release with traffic on every port
  task automatic contain_round(input int port);
    tlp_t tlp;
    int dest;
    string what;
    dest = (port == 0) ? 1 : 0;
    what = $sformatf("containment of port %0d", port);
    note_phase(what);

    // The port falls quiet and its last TLPs pass the crossbar, so that the injected
    // TLP is the next one through its input
    source_quiet[port] = 1'b1;
    while (rx_queue[port].size() != 0 || rx_busy[port]) @(negedge clk);
    repeat (1500) @(negedge clk);
    tlp = error_tlp(port, dest);
    apb_write(reg_address(0, REG_INJECT), HOP_XBAR_IN | KIND_HEADER << 2 | port << 4 | INJECT_ARM);
    cm_parity_mark(port, tlp.dw, tlp.ndw, HOP_XBAR_IN, KIND_HEADER, -1, 1);
    send(port, tlp);
    repeat (400) @(negedge clk);
    cm_parity_settle(cycle);
    check_outcome(KIND_HEADER, what);
    check_contain(1 << port, what);

    // Traffic of the contained port is discarded while the rest flows
    source_quiet[port] = 1'b0;
    repeat (3000) @(negedge clk);

    // A configuration write from the link leaves CONTAIN as it is
    if (port != 0) begin
      cfg_link(1'b1, 0, REG_CONTAIN, 1 << port);
      check_contain(1 << port, $sformatf("%s, after a configuration write of CONTAIN from the link", what));
    end
    apb_write(reg_address(0, REG_CONTAIN), 1 << port);
    check_contain(0, $sformatf("%s, after the release", what));
    repeat (3000) @(negedge clk);
    clear_internal_error(what);
  endtask

  task automatic test_par_contain();
    traffic_stop = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_gap_pct[port]   = 10;
      tx_ready_pct[port] = 80;
    end
    start_traffic();
    repeat (1000) @(negedge clk);
    contain_round(NUM_PORTS - 1);
    contain_round(1);
    stop_traffic();
  endtask

  // PAR_RAM: a stored word corrupted in the ingress stores or the egress buffer
  localparam int RAM_HEAD = 0;
  localparam int RAM_DATA = 1;
  localparam int RAM_EGRESS = 2;
  localparam int EGRESS_DATA = (NUM_PORTS == 4) ? 12 : 20;  // first data bit of an egress buffer word
  localparam int EGRESS_SOP = 3;
  localparam int EGRESS_WORDS = (NUM_PORTS == 4) ? 128 : 64;

  // Column width of each RAM's macros
  function automatic int ram_column_bits(input int ram);
    return (ram == RAM_DATA) ? 256 : 64;
  endfunction

  // Word index of one macro column of a RAM of port, on VC0 of the ingress stores
  function automatic string ram_word_name(input int ram, input int port, input int index, input int column);
    string store;
    store = $sformatf("tb_top.u_dut.g_port[%0d].u_buf.g_vc[0].u_vc.u_store", port);
    case (ram)
      RAM_HEAD:
      return $sformatf(
          "%s.u_head_store.g_macro.g_row[0].g_column[%0d].g_deep.u_macro.words[%0d]", store, column, index);
      RAM_DATA:
      return $sformatf("%s.u_data_store.g_macro.g_row[0].g_wide[%0d].g_deep.u_macro.words[%0d]", store, column, index);
      default:
      return $sformatf(
          "tb_top.u_dut.g_port[%0d].u_tx.u_buffer.u_ram.g_macro.g_row[%0d].g_column[%0d].g_deep.u_macro.words[%0d]",
          port,
          index / 64,
          column,
          index % 64
      );
    endcase
  endfunction

  // Bits lsb and up of a stored word, or -1 when a bit is missing or unknown
  function automatic longint ram_read(input int ram, input int port, input int index, input int lsb, input int count);
    longint value;
    value = 0;
    for (int offset = 0; offset < count; offset++) begin
      int bit_value;
      int position;
      position  = lsb + offset;
      bit_value = tb_ram_bit(ram_word_name(ram, port, index, position / ram_column_bits(ram)), position % ram_column_bits(ram));
      if (bit_value < 0) return -1;
      value |= longint'(bit_value) << offset;
    end
    return value;
  endfunction

  function automatic bit ram_flip(input int ram, input int port, input int index, input int position);
    return tb_ram_flip(ram_word_name(ram, port, index, position / ram_column_bits(ram)),
                       position % ram_column_bits(ram)) == 0;
  endfunction

  // First bit of lane in a stored word
  function automatic int lane_bit(input int ram, input int lane);
    return (ram == RAM_EGRESS) ? EGRESS_DATA + 32 * lane : 32 * lane;
  endfunction

  function automatic bit header_stored(input int ram, input int port, input int index, input tlp_t tlp);
    for (int lane = 0; lane < 3; lane++) begin
      if (ram_read(ram, port, index, lane_bit(ram, lane), 32) != (longint'(tlp.dw[lane]) & 64'hffff_ffff)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Head store entry, or egress buffer address, whose first beat holds the TLP's header; -1 if none
  function automatic int find_stored(input int ram, input int port, input tlp_t tlp);
    int words;
    words = (ram == RAM_EGRESS) ? EGRESS_WORDS : 64;
    for (int index = 0; index < words; index++) begin
      if (ram == RAM_EGRESS && ram_read(ram, port, index, EGRESS_SOP, 1) != 1) continue;
      if (header_stored(ram, port, index, tlp)) return index;
    end
    return -1;
  endfunction

  // Only the corrupted port's buffer checker is silenced, because its assertion of good
  // lane parity at the stream output is what the stored error must break.
  task automatic buffer_checks(input int port, input bit on);
    case (port)
      0: if (on) $asserton(0, tb_top.u_dut.g_port[0].u_buf); else $assertoff(0, tb_top.u_dut.g_port[0].u_buf);
      1: if (on) $asserton(0, tb_top.u_dut.g_port[1].u_buf); else $assertoff(0, tb_top.u_dut.g_port[1].u_buf);
      2: if (on) $asserton(0, tb_top.u_dut.g_port[2].u_buf); else $assertoff(0, tb_top.u_dut.g_port[2].u_buf);
      default: if (on) $asserton(0, tb_top.u_dut.g_port[3].u_buf); else $assertoff(0, tb_top.u_dut.g_port[3].u_buf);
    endcase
  endtask

  // One TLP stored in the ingress of source behind two blockers to an egress without
  // credit, corrupted there, then let go
  task automatic ram_ingress_case(input int kind, input int source, input int dest);
    tlp_t tlp;
    int entry;
    int index;
    int position;
    longint first_cell;
    string what;
    what = $sformatf("%s error in the ingress %s store of port %0d", kind_name(kind),
                     (kind == KIND_LATER) ? "data" : "head", source);
    note_phase(what);
    for (int blocker = 0; blocker < 2; blocker++) send_expect(source, dest, error_tlp(source, dest, 32));
    tlp = error_tlp(source, dest, 32);
    send(source, tlp);
    wait_quiet(60);
    repeat (20) @(negedge clk);

    entry = find_stored(RAM_HEAD, source, tlp);
    if (entry < 0) begin
      tb_error($sformatf("%s: the TLP's header is in no head store entry of %s", what, ram_word_name(RAM_HEAD, source, 0, 0)));
      partner_grant[dest][0][FC_PH] += 3;
      partner_grant[dest][0][FC_PD] += 24;
      return;
    end
    buffer_checks(source, 1'b0);
    case (kind)
      KIND_HEADER: begin
        index = entry;
        position = lane_bit(RAM_HEAD, 1) + 8;
        void'(ram_flip(RAM_HEAD, source, index, position));
      end
      KIND_FIRST: begin
        index = entry;
        position = lane_bit(RAM_HEAD, BEAT_DW - 1) + 5;
        void'(ram_flip(RAM_HEAD, source, index, position));
      end
      default: begin
        first_cell = tb_ram_dword_of($sformatf("tb_top.u_dut.g_port[%0d].u_buf.g_vc[0].u_vc.u_store.entry_first_cell[%0d]",
                                         source, entry));
        index = int'(first_cell);
        position = 5;
        if (first_cell < 0 || !ram_flip(RAM_DATA, source, index, position)) tb_error($sformatf("%s: no cell %0d", what, first_cell));
      end
    endcase
    $display("[%0d] %s: entry %0d, word %0d, bit %0d inverted", cycle, what, entry, index, position);
    cm_parity_mark(source, tlp.dw, tlp.ndw, HOP_XBAR_IN, kind, error_dword(kind), 0);

    partner_grant[dest][0][FC_PH] += 3;
    partner_grant[dest][0][FC_PD] += 24;
    wait_outcome();
    cm_parity_settle(cycle);
    buffer_checks(source, 1'b1);
    ram_after(kind, HOP_XBAR_IN, source, dest, tlp, what);
  endtask

  // A TLP held in the egress buffer of dest behind a long TLP that its partner does not take
  task automatic ram_egress_case(input int kind, input int source, input int dest);
    tlp_t tlp;
    int address;
    int position;
    string what;
    what = $sformatf("%s error in the egress buffer of port %0d", kind_name(kind), dest);
    note_phase(what);
    tx_ready_pct[dest] = 0;
    send_expect(source, dest, error_tlp(source, dest, 64));
    tlp = error_tlp(source, dest, 32);
    send(source, tlp);
    repeat (300) @(negedge clk);

    address = find_stored(RAM_EGRESS, dest, tlp);
    if (address < 0) begin
      tb_error($sformatf("%s: the TLP's header is in no egress buffer word of %s", what, ram_word_name(RAM_EGRESS, dest, 0, 0)));
      tx_ready_pct[dest] = 100;
      return;
    end
    case (kind)
      KIND_HEADER: position = lane_bit(RAM_EGRESS, 1) + 8;
      KIND_FIRST: position = lane_bit(RAM_EGRESS, BEAT_DW - 1) + 5;
      default: begin
        address  = (address + 1) % EGRESS_WORDS;
        position = lane_bit(RAM_EGRESS, 0) + 5;
      end
    endcase
    if (!ram_flip(RAM_EGRESS, dest, address, position)) tb_error($sformatf("%s: word %0d not written", what, address));
    $display("[%0d] %s: address %0d, bit %0d inverted", cycle, what, address, position);
    cm_parity_mark(source, tlp.dw, tlp.ndw, HOP_EGRESS, kind, error_dword(kind), 0);
    tx_ready_pct[dest] = 100;
    wait_outcome();
    cm_parity_settle(cycle);
    ram_after(kind, HOP_EGRESS, source, dest, tlp, what);
  endtask

  task automatic ram_after(input int kind, input int hop, input int source, input int dest, input tlp_t tlp,
                           input string what);
    check_outcome(kind, what);
    parity_count[hop][kind != KIND_HEADER]++;
    check_counters(hop, what);
    check_internal_error(tlp, 1'b0, what);
    check_arrivals(what);
    if (kind == KIND_HEADER) begin
      check_contain(1 << source, what);
      partner_grant[dest][0][FC_PH] += 3;
      partner_grant[dest][0][FC_PD] += 24;
      contained_round(source, dest, what);
    end else check_contain(0, what);
    clear_internal_error(what);
  endtask

  function automatic longint tb_ram_dword_of(input string name);
    longint value;
    int width;
    width = tb_ram_width(name);
    if (width < 1) return -1;
    value = 0;
    for (int position = 0; position < width && position < 32; position++) begin
      int bit_value;
      bit_value = tb_ram_bit(name, position);
      if (bit_value < 0) return -1;
      value |= longint'(bit_value) << position;
    end
    return value;
  endfunction

  task automatic test_par_ram();
    int source;
    int dest;
    source = 1;
    dest = 2;
    unmask_internal_error();
    tx_log_enable = 1'b1;
    ram_ingress_case(KIND_LATER, source, dest);
    ram_ingress_case(KIND_FIRST, source, dest);
    ram_ingress_case(KIND_HEADER, source, dest);
    ram_egress_case(KIND_LATER, 0, NUM_PORTS - 1);
    ram_egress_case(KIND_FIRST, 0, NUM_PORTS - 1);
    ram_egress_case(KIND_HEADER, 0, NUM_PORTS - 1);
  endtask

  // AER_INTERNAL: mask, severity, first error pointer and header log, FAULT and irq
  task automatic internal_error_by_injection(output tlp_t tlp);
    tlp = error_tlp(0, 1);
    apb_write(reg_address(0, REG_INJECT), HOP_XBAR_IN | KIND_FIRST << 2 | 0 << 4 | INJECT_ARM);
    cm_parity_mark(0, tlp.dw, tlp.ndw, HOP_XBAR_IN, KIND_FIRST, error_dword(KIND_FIRST), 1);
    send(0, tlp);
    wait_outcome();
    cm_parity_settle(cycle);
    check_outcome(KIND_FIRST, "internal error");
  endtask

  task automatic expect_bits(input int address, input int mask, input int expected, input string what);
    int value;
    apb_get(address, value);
    if ((value & mask) != expected) tb_error($sformatf("%s: %04x reads %08x, expected %08x under %08x", what, address, value, expected, mask));
  endtask

  task automatic test_aer_internal();
    tlp_t first;
    tlp_t second;
    tlp_t third;

    // Masked by default: status, Device Status and FAULT, no log and no UNCORR
    note_phase("masked internal error");
    expect_bits(reg_address(0, REG_UE_MASK), 1 << UE_INTERNAL, 1 << UE_INTERNAL, "mask at reset");
    expect_bits(reg_address(0, REG_UE_SEVERITY), 1 << UE_INTERNAL, 1 << UE_INTERNAL, "severity at reset");
    internal_error_by_injection(first);
    check_internal_error(first, 1'b0, "masked internal error");
    expect_bits(reg_address(0, REG_FIRST_ERROR), 'h1f, 0, "masked internal error");
    expect_bits(reg_address(0, REG_HEADER_LOG), -1, 0, "masked internal error");
    expect_bits(reg_address(0, REG_SAFETY), 7, SAFETY_FAULT, "masked internal error");
    expect_bits(reg_address(0, REG_DEVCTL), 1 << DEVSTA_FATAL, 1 << DEVSTA_FATAL, "masked internal error");

    // FAULT stays until APB clears it, and irq follows INT_ENABLE
    repeat (200) @(negedge clk);
    if (fault !== 1'b1) tb_error("fault fell with FAULT still set");
    if (irq !== 1'b0) tb_error("irq high with INT_ENABLE clear");
    apb_write(reg_address(0, REG_INT_ENABLE), 1);
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) tb_error("irq low with FAULT and its INT_ENABLE set");
    cfg_link(1'b1, 0, REG_SAFETY, 7);
    repeat (4) @(negedge clk);
    if (fault !== 1'b1) tb_error("a configuration write from the link cleared FAULT");
    expect_bits(reg_address(0, REG_SAFETY), 1, 1, "after a configuration write from the link");
    apb_write(reg_address(0, REG_SAFETY), SAFETY_FAULT);
    repeat (3) @(negedge clk);
    if (fault !== 1'b0 || irq !== 1'b0) tb_error("fault or irq still high after FAULT was cleared over APB");
    apb_write(reg_address(0, REG_UE_STATUS), 1 << UE_INTERNAL);
    apb_write(reg_address(0, REG_DEVCTL), 'hf << 16 | MPS_512, 'h5);

    // Unmasked: first error pointer, header log and UNCORR
    note_phase("unmasked internal error");
    apb_write(reg_address(0, REG_UE_MASK), 0);
    internal_error_by_injection(second);
    check_internal_error(second, 1'b1, "unmasked internal error");
    expect_bits(reg_address(0, REG_SAFETY), 7, SAFETY_FAULT | SAFETY_UNCORR, "unmasked internal error");
    if (irq !== 1'b1) tb_error("irq low after an unmasked internal error");

    // The log holds while its status bit is set
    note_phase("second error with the log held");
    internal_error_by_injection(third);
    check_internal_error(second, 1'b1, "second error with the status still set");

    // Non-fatal severity sets Non-Fatal Error Detected
    note_phase("non-fatal severity");
    apb_write(reg_address(0, REG_UE_STATUS), 1 << UE_INTERNAL);
    apb_write(reg_address(0, REG_DEVCTL), 'hf << 16 | MPS_512, 'h5);
    apb_write(reg_address(0, REG_UE_SEVERITY), 32'h0006_0000);
    internal_error_by_injection(first);
    check_internal_error(first, 1'b1, "non-fatal internal error");
    expect_bits(reg_address(0, REG_DEVCTL), 3 << DEVSTA_NONFATAL, 1 << DEVSTA_NONFATAL, "non-fatal internal error");
    clear_internal_error("non-fatal internal error");
    apb_write(reg_address(0, REG_INT_ENABLE), 0);
  endtask

  // PARITY PATH CORNERS
  localparam int INJECT_REFUSED = 'h200;
  localparam int NO_PORT = 5;  // names no port in the small build

  task automatic arm_injection(input int hop, input int kind, input int port);
    apb_write(reg_address(0, REG_INJECT), hop | kind << 2 | port << 4 | INJECT_ARM);
  endtask

  task automatic expect_inject(input int mask, input int expected, input string what);
    int value;
    apb_get(reg_address(0, REG_INJECT), value);
    if ((value & mask) != expected) begin
      tb_error($sformatf("%s: the injection register reads %03x, expected %03x under %03x", what, value, expected,
                         mask));
    end
  endtask

  // PAR_LOCAL: a header error on a UR completion of the local source is dropped and
  // logged, and contains no port. Port 1's partner holds the completion back on
  // credit until the model knows which TLP is hit.
  task automatic test_par_local();
    localparam int PORT = 1;
    tlp_t request;
    tlp_t completion;
    string what;
    what = "header error on a UR completion of the local source";
    note_phase(what);
    tx_log_enable = 1'b1;
    unmask_internal_error();
    request = make_mem(1'b0, mem_base(PORT) + 'h780, 1, 0, 0, endpoint_id(PORT), ERROR_TAG);
    completion = make_cpl(0, (sec_bus(0) << 8) | ((PORT - 1) << 3), CPL_UR, endpoint_id(PORT), ERROR_TAG, 0, 0);
    arm_injection(HOP_XBAR_OUT, KIND_HEADER, PORT);
    send(PORT, request);
    repeat (300) @(negedge clk);
    cm_parity_mark(-1, completion.dw, completion.ndw, HOP_XBAR_OUT, KIND_HEADER, -1, 1);
    partner_grant[PORT][0][FC_CPLH] += 4;
    wait_outcome();
    cm_parity_settle(cycle);
    check_outcome(KIND_HEADER, what);
    expect_inject(INJECT_ARM, 0, what);
    parity_count[HOP_XBAR_OUT][0]++;
    check_counters(HOP_XBAR_OUT, what);
    check_internal_error(completion, 1'b1, what);
    check_contain(0, what);

    // Port 1's own traffic still flows
    send_expect(PORT, 0, error_tlp(PORT, 0, 4));
    send_expect(0, PORT, error_tlp(0, PORT, 4));
    wait_quiet(100);
    check_arrivals(what);
    clear_internal_error(what);
  endtask

  // PAR_HOT_RESET: containment kept through a hot reset, and injections whose
  // report meets the start of a hot reset
  task automatic hot_reset_at(input int offset);
    longint due;
    due = rx_last_sop[2] + longint'(offset);
    while (cycle < due) @(negedge clk);
    link_hold_down[0] = 1'b1;
    wait_link(0, LINK_DOWN);
    while (rx_fc_valid != '0) @(negedge clk);
    repeat (100) @(negedge clk);
    link_hold_down[0] = 1'b0;
    wait_links_up();
    configure();
  endtask

  task automatic test_par_hot_reset();
    tlp_t tlp;
    int value;
    int count;
    int found;
    int spent;
    longint taken;
    string what;
    tx_log_enable = 1'b1;

    what = "containment through a hot reset";
    note_phase(what);
    tlp = error_tlp(1, 0);
    arm_injection(HOP_XBAR_IN, KIND_HEADER, 1);
    cm_parity_mark(1, tlp.dw, tlp.ndw, HOP_XBAR_IN, KIND_HEADER, -1, 1);
    send(1, tlp);
    wait_outcome();
    cm_parity_settle(cycle);
    check_outcome(KIND_HEADER, what);
    check_contain(1 << 1, what);
    parity_count[HOP_XBAR_IN][0]++;
    hot_reset_at(0);
    check_contain(1 << 1, $sformatf("%s, after it", what));
    check_counters(HOP_XBAR_IN, $sformatf("%s, after it", what));
    if (fault !== 1'b1) tb_error($sformatf("%s: fault low after the hot reset", what));
    send(1, error_tlp(1, 0, 4));
    send(1, error_tlp(1, 2, 4));
    wait_quiet(200);
    if (tx_log[0].size() != 0 || tx_log[2].size() != 0) begin
      tb_error($sformatf("%s: a TLP of the contained port left after the hot reset", what));
    end
    apb_write(reg_address(0, REG_CONTAIN), 1 << 1);
    check_contain(0, $sformatf("%s, after the release", what));
    repeat (8) @(negedge clk);
    send_expect(1, 0, error_tlp(1, 0, 8));
    wait_quiet(100);
    check_arrivals(what);
    clear_internal_error(what);

    // Three outcomes are allowed. The error is found, counted, contains port 2 and sets
    // FAULT. The TLP never reached the hop, so the injection is still armed. The
    // injection was made and the reset took the TLP before the check, so the injection
    // is spent and nothing else shows.
    count = parity_count[HOP_XBAR_IN][0];
    found = 0;
    spent = 0;
    for (int offset = 0; offset < 16; offset++) begin
      bit arm;
      bit contained;
      bit faulted;
      int counted;
      what = $sformatf("hot reset %0d cycles after the first beat of an injected TLP", offset);
      note_phase(what);
      // One beat, so the TLP is received whole before any reset can meet it
      tlp = error_tlp(2, 1, 1);
      arm_injection(HOP_XBAR_IN, KIND_HEADER, 2);
      cm_parity_mark(2, tlp.dw, tlp.ndw, HOP_XBAR_IN, KIND_HEADER, -1, 1);
      taken = rx_tlps[2] + 1;
      send(2, tlp);
      while (rx_tlps[2] < taken) @(negedge clk);
      hot_reset_at(offset);
      apb_get(reg_address(0, REG_INJECT), value);
      arm = value[8];
      apb_get(reg_address(0, REG_CONTAIN), value);
      contained = value[2];
      apb_get(reg_address(0, REG_PARITY_COUNT + 4 * HOP_XBAR_IN), value);
      counted = int'(value[15:0]) - count;
      apb_get(reg_address(0, REG_SAFETY), value);
      faulted = value[0];
      $display("[%0d] %s: INJECT_ARM %0d, CONTAIN bit %0d, counted %0d, FAULT %0d, fault %b", cycle, what, arm,
               contained, counted, faulted, fault);
      if ((fault === 1'b1) != faulted) tb_error($sformatf("%s: fault is %b with FAULT %0d", what, fault, faulted));
      if (counted == 1 && !arm && contained && faulted) found++;
      else if (counted == 0 && !arm && !contained && !faulted) spent++;
      else if (!(counted == 0 && arm && !contained && !faulted)) begin
        tb_error($sformatf("%s: INJECT_ARM %0d, CONTAIN bit %0d, %0d errors counted and FAULT %0d do not agree", what,
                           arm, contained, counted, faulted));
      end
      check_counters(HOP_XBAR_OUT, what);
      check_counters(HOP_EGRESS, what);
      apb_write(reg_address(0, REG_PARITY_COUNT + 4 * HOP_XBAR_IN), 0);
      count = 0;
      apb_write(reg_address(0, REG_INJECT), 0);
      apb_write(reg_address(0, REG_CONTAIN), 1 << 2);
      apb_write(reg_address(0, REG_SAFETY), SAFETY_FAULT | SAFETY_UNCORR);
      apb_write(reg_address(0, REG_UE_STATUS), 1 << UE_INTERNAL);
      repeat (20) @(negedge clk);
    end
    $display("RESULT par_hot_reset_found=%0d spent=%0d of 16 injections met by a hot reset", found, spent);
    if (found == 0) tb_error("par_hot_reset: no injection was found before its hot reset, so no report met one");
    parity_count[HOP_XBAR_IN][0] = count;
  endtask

  // PAR_COUNT: many injections in a row, each counted once. Saturation at 0xFFFF needs
  // 65,535 of them, about 1.6 million cycles here, so CI makes PAR_COUNT (default 256)
  // and the full count runs with +PAR_COUNT=65540.
  task automatic test_par_count();
    int total;
    int value;
    if (!$value$plusargs("PAR_COUNT=%d", total)) total = 256;
    tx_log_enable = 1'b0;
    for (int index = 0; index < total; index++) begin
      tlp_t tlp;
      longint sent_before;
      // The address stays inside port 1's window however many TLPs are sent
      tlp = make_mem(1'b1, mem_base(1) + 'h40_0000 + 64'(index % 'h4000) * 'h200, 16, 0, 0, ROOT_ID,
                     ERROR_TAG + index % 16);
      sent_before = tx_tlps[1];
      arm_injection(HOP_EGRESS, KIND_FIRST, 1);
      cm_parity_mark(0, tlp.dw, tlp.ndw, HOP_EGRESS, KIND_FIRST, error_dword(KIND_FIRST), 1);
      send(0, tlp);
      while (tx_tlps[1] == sent_before) @(negedge clk);
      if (parity_count[HOP_EGRESS][1] < 'hffff) parity_count[HOP_EGRESS][1]++;
      if (index % 64 == 63) begin
        cm_parity_settle(cycle);
        check_counters(HOP_EGRESS, $sformatf("after %0d injections", index + 1));
      end
    end
    repeat (40) @(negedge clk);
    cm_parity_settle(cycle);
    check_counters(HOP_EGRESS, $sformatf("after %0d injections", total));
    apb_get(reg_address(0, REG_PARITY_COUNT + 4 * HOP_EGRESS), value);
    $display("RESULT par_count=%0d payload errors counted at the egress port after %0d injections", value >>> 16,
             total);
    clear_internal_error("par_count");
  endtask

  // PAR_REARM: a write while INJECT_ARM is set replaces the armed injection
  task automatic test_par_rearm();
    tlp_t tlp;
    string what;
    tx_log_enable = 1'b1;
    what = "injection rearmed over an armed one";
    note_phase(what);
    arm_injection(HOP_XBAR_IN, KIND_HEADER, 1);
    expect_inject('h1ff, HOP_XBAR_IN | KIND_HEADER << 2 | 1 << 4 | INJECT_ARM, what);
    arm_injection(HOP_EGRESS, KIND_FIRST, 2);
    expect_inject('h1ff, HOP_EGRESS | KIND_FIRST << 2 | 2 << 4 | INJECT_ARM, what);

    // A TLP that the first injection would have hit passes untouched
    send_expect(1, NUM_PORTS - 1, error_tlp(1, NUM_PORTS - 1));
    wait_quiet(100);
    check_arrivals($sformatf("%s, the replaced injection's TLP", what));
    check_contain(0, what);
    expect_inject(INJECT_ARM, INJECT_ARM, $sformatf("%s, after a TLP it does not name", what));

    tlp = error_tlp(0, 2);
    cm_parity_mark(0, tlp.dw, tlp.ndw, HOP_EGRESS, KIND_FIRST, error_dword(KIND_FIRST), 1);
    send(0, tlp);
    wait_outcome();
    cm_parity_settle(cycle);
    check_outcome(KIND_FIRST, what);
    expect_inject(INJECT_ARM, 0, what);
    parity_count[HOP_EGRESS][1]++;
    for (int hop = 0; hop < 3; hop++) check_counters(hop, what);
    clear_internal_error(what);
  endtask

  // PAR_REFUSED: a port that does not exist (hop 3 in the large build, where every
  // port value exists) arms nothing and drops an armed injection
  task automatic test_par_refused();
    string what;
    int bad_port;
    int bad_hop;
    bad_port = (NUM_PORTS == 4) ? NO_PORT : 1;
    bad_hop = (NUM_PORTS == 4) ? HOP_XBAR_IN : 3;
    tx_log_enable = 1'b1;
    what = $sformatf("injection at hop %0d of port %0d over an armed one", bad_hop, bad_port);
    note_phase(what);
    arm_injection(HOP_XBAR_OUT, KIND_HEADER, 1);
    expect_inject(INJECT_ARM | INJECT_REFUSED, INJECT_ARM, what);
    arm_injection(bad_hop, KIND_HEADER, bad_port);
    expect_inject(INJECT_ARM | INJECT_REFUSED, INJECT_REFUSED, what);

    // Nothing is injected: every port sends to every other
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (dest != source) send_expect(source, dest, error_tlp(source, dest));
      end
    end
    wait_quiet(200);
    check_arrivals(what);
    for (int hop = 0; hop < 3; hop++) check_counters(hop, what);
    check_contain(0, what);
    if (fault !== 1'b0) tb_error($sformatf("%s: fault high", what));

    note_phase("INJECT_REFUSED kept by a write with INJECT_ARM low, cleared by one that arms");
    apb_write(reg_address(0, REG_INJECT), HOP_EGRESS | KIND_FIRST << 2 | 2 << 4);
    expect_inject(INJECT_ARM | INJECT_REFUSED, INJECT_REFUSED, "a write with INJECT_ARM low");
    arm_injection(HOP_EGRESS, KIND_FIRST, 2);
    expect_inject(INJECT_ARM | INJECT_REFUSED, INJECT_ARM, "a write that arms");
    begin
      tlp_t tlp;
      tlp = error_tlp(0, 2);
      cm_parity_mark(0, tlp.dw, tlp.ndw, HOP_EGRESS, KIND_FIRST, error_dword(KIND_FIRST), 1);
      send(0, tlp);
      wait_outcome();
      cm_parity_settle(cycle);
      check_outcome(KIND_FIRST, "the injection armed after a refusal");
      parity_count[HOP_EGRESS][1]++;
      check_counters(HOP_EGRESS, "the injection armed after a refusal");
    end
    clear_internal_error(what);
  endtask

  // Link partner knobs set before the bring-up
  function automatic void setup_error_test();
    case (test_name)
      "par_cut_through": begin
        partner_credit[NUM_PORTS-1][0][FC_PH] = 4;
        partner_credit[NUM_PORTS-1][0][FC_PD] = 64;
        credit_loop[NUM_PORTS-1] = 400;
      end
      "par_local": begin
        partner_credit[1][0][FC_CPLH] = 0;
        credit_hold[1] = 1'b1;
      end
      "par_ram": begin
        partner_credit[2][0][FC_PH] = 0;
        partner_credit[2][0][FC_PD] = 0;
        credit_hold[2] = 1'b1;
      end
      default: ;
    endcase
    error_index = 0;
    for (int hop = 0; hop < 3; hop++) parity_count[hop] = '{0, 0};
  endfunction
