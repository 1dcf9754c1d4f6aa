// Unit testbench of the message unit: error messages, INTx collapse and PME_TO_Ack gathering.
module tb_cfg_msg;
  import cps_pkg::*;
  import cps_cfg_pkg::*;

  // Figures of the specification, kept apart from the design's package
  localparam int KINDS = 3;  // ERR_COR, ERR_NONFATAL, ERR_FATAL
  localparam int LINES = 4;
  localparam logic [7:0] ERR_CODE[KINDS] = '{8'h30, 8'h31, 8'h33};
  localparam logic [7:0] ACK_CODE = 8'h1B;
  localparam logic [7:0] TURN_OFF_CODE = 8'h19;
  localparam int MAX_OWED_ACKS = 3;  // the stimulus keeps PME_Turn_Off rarer than this
  localparam int TURN_OFF_LAG = 5;  // the cue follows the PME_Turn_Off at the pins by this many cycles

  // KNOBS AND COUNTS
  int seed;
  int random_cycles;
  int errors;
  longint cycle;
  int sent_err[KINDS];
  int sent_assert;
  int sent_deassert;
  int sent_ack;
  int merged_errors;
  int dropped_wires;
  int turn_offs_at_once;
  int stopped_messages;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic pcie_rst_n;

  always #1 clk = ~clk;

  // DESIGN UNDER TEST
  logic [NUM_PORTS-1:0]                  port_up;
  logic [NUM_PORTS-1:0][NUM_ERR_MSG-1:0] err_set;
  logic                                  up_serr;
  logic                                  up_bridge_serr;
  logic                                  rx_msg_valid;
  logic [          7:0]                  rx_msg_code;
  logic [   PORT_W-1:0]                  rx_msg_port;
  logic                                  turn_off;
  logic [          7:0]                  captured_bus;
  logic [          4:0]                  captured_dev;
  logic [          7:0]                  upstream_sec_bus;
  logic                                  msg_valid;
  msg_t                                  msg;
  logic                                  msg_ready;

  cps_cfg_msg u_dut (
      .clk                    (clk),
      .pcie_rst_n             (pcie_rst_n),
      .port_up                (port_up),
      .err_set                (err_set),
      .upstream_serr_en       (up_serr),
      .upstream_bridge_serr_en(up_bridge_serr),
      .rx_msg_valid           (rx_msg_valid),
      .rx_msg_code            (rx_msg_code),
      .rx_msg_port            (rx_msg_port),
      .turn_off               (turn_off),
      .captured_bus           (captured_bus),
      .captured_dev           (captured_dev),
      .upstream_sec_bus       (upstream_sec_bus),
      .msg_valid              (msg_valid),
      .msg                    (msg),
      .msg_ready              (msg_ready)
  );

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= 30) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  // REFERENCE
  // Every error owes one message that leaves after it; errors of one kind and function
  // that meet while one is owed share it.
  bit owed_err[NUM_PORTS][KINDS];
  bit down_wire[NUM_PORTS][LINES];
  bit last_sent[LINES];
  bit waiting;
  bit answer_due[NUM_PORTS];
  bit [NUM_PORTS-1:0] up_history[TURN_OFF_LAG];  // port_up of the cycles before, newest first
  int owed_acks;

  function automatic bit upstream_wire(int line);
    for (int port = 1; port < NUM_PORTS; port++) begin
      for (int source = 0; source < LINES; source++) begin
        if (down_wire[port][source] && (source + port - 1) % LINES == line) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [15:0] function_id(int func);
    if (func == 0) return {captured_bus, captured_dev, 3'b000};
    return {upstream_sec_bus, 5'(func - 1), 3'b000};
  endfunction

  function automatic void reference_reset();
    foreach (owed_err[func, kind]) owed_err[func][kind] = 1'b0;
    foreach (down_wire[port, line]) down_wire[port][line] = 1'b0;
    foreach (last_sent[line]) last_sent[line] = 1'b0;
    foreach (answer_due[port]) answer_due[port] = 1'b0;
    foreach (up_history[age]) up_history[age] = '0;
    waiting   = 1'b0;
    owed_acks = 0;
  endfunction

  // A message handed over in this cycle, checked against the state before the edge
  task automatic check_handoff();
    bit matched;
    matched = 1'b0;
    for (int func = 0; func < NUM_PORTS; func++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (msg.code == ERR_CODE[kind] && msg.requester_id == function_id(
                func
            ) && owed_err[func][kind] && msg.routing == 3'b000 && !matched) begin
          matched = 1'b1;
          owed_err[func][kind] = 1'b0;
          sent_err[kind]++;
        end
      end
    end
    if (msg.code[7:3] == 5'b00100) begin
      int line;
      bit asserted;
      line = int'(msg.code[1:0]);
      asserted = !msg.code[2];
      if (msg.routing != 3'b100 || msg.requester_id != function_id(0)) begin
        fail($sformatf("INTx message with routing %0d and requester %h", msg.routing, msg.requester_id));
      end else if (asserted == last_sent[line]) begin
        fail($sformatf("INTx message %h repeats the state last sent for wire %0d", msg.code, line));
      end else if (asserted != upstream_wire(line)) begin
        fail($sformatf("INTx message %h while upstream wire %0d is %0d", msg.code, line, upstream_wire(line)));
      end else begin
        matched = 1'b1;
        last_sent[line] = asserted;
        if (asserted) sent_assert++;
        else sent_deassert++;
      end
    end
    if (msg.code == ACK_CODE) begin
      if (msg.routing != 3'b101 || msg.requester_id != function_id(0)) begin
        fail($sformatf("PME_TO_Ack with routing %0d and requester %h", msg.routing, msg.requester_id));
      end else if (owed_acks == 0) begin
        fail("PME_TO_Ack before every port answered");
      end else begin
        matched = 1'b1;
        owed_acks--;
        sent_ack++;
      end
    end
    if (!matched && !(msg.code[7:3] == 5'b00100 || msg.code == ACK_CODE)) begin
      fail($sformatf("message %h from %h with routing %0d that nothing owes", msg.code, msg.requester_id, msg.routing));
    end
  endtask

  // Inputs of this cycle, applied after the edge
  task automatic reference_update();
    bit acked[NUM_PORTS];
    for (int func = 0; func < NUM_PORTS; func++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (err_set[func][kind]) begin
          if (owed_err[func][kind]) merged_errors++;
          owed_err[func][kind] = 1'b1;
        end
        // Function 0's bridge-control SERR# Enable passes the other functions' messages, and its
        // command SERR# Enable too for ERR_NONFATAL and ERR_FATAL; otherwise they are dropped.
        if (func != 0 && owed_err[func][kind] && (!up_bridge_serr || (kind != 0 && !up_serr))) begin
          owed_err[func][kind] = 1'b0;
          stopped_messages++;
        end
      end
    end

    foreach (acked[port]) acked[port] = 1'b0;
    if (rx_msg_valid) begin
      int port;
      port = int'(rx_msg_port);
      if (rx_msg_code == ACK_CODE) acked[port] = 1'b1;
      if (rx_msg_code[7:3] == 5'b00100 && port != 0) down_wire[port][rx_msg_code[1:0]] = !rx_msg_code[2];
    end
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (!port_up[port]) begin
        for (int line = 0; line < LINES; line++) begin
          if (down_wire[port][line]) dropped_wires++;
          down_wire[port][line] = 1'b0;
        end
      end
    end

    // A port answers with a PME_TO_Ack or by no longer being up. The ports waited for are those up
    // in every cycle from the PME_Turn_Off at the pins to the cue.
    if (turn_off) begin
      bit [NUM_PORTS-1:0] up_since;
      up_since = port_up;
      foreach (up_history[age]) up_since &= up_history[age];
      waiting = 1'b1;
      for (int port = 1; port < NUM_PORTS; port++) answer_due[port] = up_since[port];
      if (up_since[NUM_PORTS-1:1] == '0) turn_offs_at_once++;
    end else if (waiting) begin
      bit open;
      open = 1'b0;
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (acked[port] || !port_up[port]) answer_due[port] = 1'b0;
        if (answer_due[port]) open = 1'b1;
      end
      if (!open) begin
        waiting = 1'b0;
        owed_acks++;
        if (owed_acks > MAX_OWED_ACKS) fail("the stimulus owes more PME_TO_Ack than the test allows for");
      end
    end

    for (int age = TURN_OFF_LAG - 1; age > 0; age--) up_history[age] = up_history[age-1];
    up_history[0] = port_up;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!pcie_rst_n) begin
      reference_reset();
    end else begin
      if (msg_valid && msg_ready) check_handoff();
      reference_update();
    end
  end

  // STIMULUS
  function automatic bit chance(int percent_tenths);
    return ($urandom % 1000) < percent_tenths;
  endfunction

  task automatic idle_inputs();
    err_set      = '0;
    rx_msg_valid = 1'b0;
    rx_msg_code  = '0;
    rx_msg_port  = '0;
    turn_off     = 1'b0;
  endtask

  task automatic random_cycle(int err_tenths, int msg_tenths, int turn_off_tenths, int ready_tenths);
    idle_inputs();
    if (chance(err_tenths)) err_set[$urandom%NUM_PORTS][$urandom%KINDS] = 1'b1;
    if (chance(err_tenths / 4)) err_set[$urandom%NUM_PORTS] = NUM_ERR_MSG'($urandom);
    if (chance(msg_tenths)) begin
      rx_msg_valid = 1'b1;
      rx_msg_port  = PORT_W'($urandom % NUM_PORTS);
      case ($urandom % 3)
        0: rx_msg_code = 8'h20 + 8'($urandom % 4);
        1: rx_msg_code = 8'h24 + 8'($urandom % 4);
        default: rx_msg_code = ACK_CODE;
      endcase
    end
    if (owed_acks < MAX_OWED_ACKS - 1 && chance(turn_off_tenths)) turn_off = 1'b1;
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (chance(3)) port_up[port] = !port_up[port];
    end
    if (chance(5)) begin
      up_serr = chance(800);
      up_bridge_serr = chance(800);
    end
    if (chance(2)) begin
      captured_bus = 8'($urandom);
      captured_dev = 5'($urandom);
      upstream_sec_bus = 8'($urandom);
    end
    msg_ready = chance(ready_tenths);
  endtask

  // Every port drops, so the gather ends, and the unit sends all it owes.
  task automatic drain();
    @(negedge clk);
    idle_inputs();
    msg_ready = 1'b1;
    port_up[NUM_PORTS-1:1] = '0;
    repeat (4 * (NUM_PORTS * KINDS + LINES + 1) + 8) @(negedge clk);
    foreach (owed_err[func, kind]) begin
      if (owed_err[func][kind]) fail($sformatf("function %0d never sent its message of kind %0d", func, kind));
    end
    foreach (last_sent[line]) begin
      if (last_sent[line] != upstream_wire(line)) fail($sformatf("upstream wire %0d was never sent", line));
    end
    if (waiting || owed_acks != 0) fail($sformatf("PME_TO_Ack still owed: waiting %0d, owed %0d", waiting, owed_acks));
    if (msg_valid) fail("messages offered with nothing owed");
    port_up = '1;
  endtask

  task automatic reset_unit();
    @(negedge clk);
    pcie_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    pcie_rst_n = 1'b1;
  endtask

  // DIRECTED CASES
  // Wire x of port p drives upstream wire (x + p - 1) mod 4.
  task automatic swizzle_case();
    for (int port = 1; port < NUM_PORTS; port++) begin
      for (int line = 0; line < LINES; line++) begin
        msg_t expected;
        @(negedge clk);
        idle_inputs();
        msg_ready    = 1'b0;
        rx_msg_valid = 1'b1;
        rx_msg_port  = PORT_W'(port);
        rx_msg_code  = 8'h20 + 8'(line);
        @(negedge clk);
        idle_inputs();
        @(negedge clk);
        if (!msg_valid || msg.code != 8'h20 + 8'((line + port - 1) % LINES)) begin
          fail($sformatf("Assert_INT%c on port %0d gave valid %0d code %h", "A" + line, port, msg_valid, msg.code));
        end
        msg_ready = 1'b1;
        @(negedge clk);
        msg_ready    = 1'b0;
        rx_msg_valid = 1'b1;
        rx_msg_port  = PORT_W'(port);
        rx_msg_code  = 8'h24 + 8'(line);
        @(negedge clk);
        idle_inputs();
        msg_ready = 1'b1;
        repeat (3) @(negedge clk);
      end
    end
    drain();
  endtask

  // A change undone before its message is made sends nothing.
  task automatic undone_case();
    @(negedge clk);
    idle_inputs();
    msg_ready    = 1'b0;
    rx_msg_valid = 1'b1;
    rx_msg_port  = PORT_W'(1);
    rx_msg_code  = 8'h21;
    @(negedge clk);
    rx_msg_code = 8'h25;
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    if (msg_valid) fail($sformatf("an undone INTx change still offers %h", msg.code));
    msg_ready = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  // PME_Turn_Off with no port up answers at once, and a second one restarts the wait.
  task automatic gather_case();
    @(negedge clk);
    idle_inputs();
    msg_ready = 1'b1;
    port_up   = NUM_PORTS'(1);
    turn_off  = 1'b1;
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    if (sent_ack == 0) fail("no PME_TO_Ack after a PME_Turn_Off with no port up");

    port_up  = '1;
    turn_off = 1'b1;
    @(negedge clk);
    idle_inputs();
    for (int port = 1; port < NUM_PORTS; port++) begin
      repeat (2) @(negedge clk);
      if (port == NUM_PORTS - 1) begin
        turn_off = 1'b1;  // restart before the last answer
        @(negedge clk);
        idle_inputs();
      end
      rx_msg_valid = 1'b1;
      rx_msg_port  = PORT_W'(port);
      rx_msg_code  = ACK_CODE;
      @(negedge clk);
      idle_inputs();
    end
    repeat (4) @(negedge clk);
    if (!waiting) fail("the second PME_Turn_Off did not restart the wait");
    drain();

    // A PME_Turn_Off in the cycle of the last answer restarts the wait and sends nothing yet.
    @(negedge clk);
    turn_off = 1'b1;
    @(negedge clk);
    idle_inputs();
    for (int port = 1; port < NUM_PORTS; port++) begin
      @(negedge clk);
      rx_msg_valid = 1'b1;
      rx_msg_port  = PORT_W'(port);
      rx_msg_code  = ACK_CODE;
      turn_off     = port == NUM_PORTS - 1;
    end
    @(negedge clk);
    idle_inputs();
    repeat (4) @(negedge clk);
    if (!waiting) fail("a PME_Turn_Off with the last answer did not restart the wait");
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 40000;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    port_up = '1;
    up_serr = 1'b1;
    up_bridge_serr = 1'b1;
    captured_bus = 8'h5A;
    captured_dev = 5'h03;
    upstream_sec_bus = 8'h21;
    msg_ready = 1'b0;
    idle_inputs();
    reset_unit();

    swizzle_case();
    undone_case();
    gather_case();

    for (int phase = 0; phase < 4; phase++) begin
      for (int step = 0; step < random_cycles / 4; step++) begin
        @(negedge clk);
        case (phase)
          0: random_cycle(40, 100, 2, 700);
          1: random_cycle(200, 300, 5, 300);
          2: random_cycle(10, 400, 10, 950);
          default: random_cycle(100, 100, 3, 50);
        endcase
      end
      drain();
      if (phase == 2) reset_unit();
    end

    $display(
        "messages: ERR_COR %0d, ERR_NONFATAL %0d, ERR_FATAL %0d, Assert_INTx %0d, Deassert_INTx %0d, PME_TO_Ack %0d",
        sent_err[0], sent_err[1], sent_err[2], sent_assert, sent_deassert, sent_ack);
    $display("errors merged into a pending message %0d, wires cleared by a port going down %0d, answers at once %0d",
             merged_errors, dropped_wires, turn_offs_at_once);
    $display("messages dropped by function 0's SERR# enables %0d", stopped_messages);
    if (sent_err[0] == 0 || sent_err[1] == 0 || sent_err[2] == 0 || sent_assert == 0 || sent_deassert == 0
        || sent_ack == 0 || merged_errors == 0 || dropped_wires == 0 || stopped_messages == 0) begin
      fail("a kind of message or case never occurred");
    end
    if (errors == 0) $display("cps_cfg_msg: PASSED");
    else $fatal(1, "cps_cfg_msg: FAILED with %0d errors", errors);
    $finish;
  end

endmodule
