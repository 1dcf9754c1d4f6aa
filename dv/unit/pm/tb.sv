// Unit testbench of power management: idle timers, refusal near protected slots, upstream rule, D3hot and resets.
module tb_pm;
  import cps_pkg::*;
  import cps_cfg_pkg::*;

  typedef longint unsigned u64;

  // Figures of the specification, kept apart from the design's package
  localparam int HIST = 64;
  localparam int MARGIN_NS = 18;
  localparam int WAKE_HOLD = 8;  // after a beat; a lone credit return has no tail
  localparam int BEAT_TAIL = 6;
  // The specification counts two cycles from the buffer's free to the
  // counters. The return reaches this unit through a register, one cycle on.
  localparam int CREDIT_TAIL = 1;
  localparam int RESET_TAIL = 8;
  localparam int LEAVE_NS = 22;
  localparam int LEAVE_CYCLES = 5;
  localparam int IDLE_RESET = 4096;
  localparam int WINDOW_RESET = 6000;
  localparam logic [31:0] HDR_VALUE = 32'h0001_000B;  // last in the list
  localparam logic [31:0] ID_VALUE = 32'h0180_0002;
  localparam logic [9:0] ADDR_HDR = 10'h080;
  localparam logic [9:0] ADDR_ID = 10'h081;
  localparam logic [9:0] ADDR_ENABLE = 10'h082;
  localparam logic [9:0] ADDR_IDLE = 10'h083;
  localparam logic [9:0] ADDR_WINDOW = 10'h084;
  localparam logic [9:0] ADDR_STATUS = 10'h085;

  // KNOBS AND COUNTS
  int seed;
  int random_cycles;
  bit trace;
  int errors;
  longint cycle;
  bit checking;
  int requests_seen;
  int refusals_seen;
  int upstream_seen;
  int d3hot_seen;
  int reads_checked;
  int leaves_seen;
  int gated_edges;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // DESIGN UNDER TEST
  logic                    [NUM_PORTS-1:0]      port_up;
  logic                    [NUM_PORTS-1:0][1:0] link_state;
  logic                    [NUM_PORTS-1:0]      d3hot;
  logic                    [NUM_PORTS-1:0]      busy;
  logic                    [NUM_PORTS-1:0]      rx_wake;
  logic                    [         63:0]      ptp_time_ns;
  cps_tas_pkg::prot_slot_t                      prot_slot   [NUM_PORTS];
  logic                                         acc_valid;
  reg_access_t                                  acc;
  logic                    [         31:0]      rdata;
  logic                    [NUM_PORTS-1:0]      l1_req;
  logic                    [NUM_PORTS-1:0]      l1_ack;
  logic                    [NUM_PORTS-1:0]      rx_clock_en;

  cps_pm u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .port_up    (port_up),
      .link_state (link_state),
      .d3hot      (d3hot),
      .busy       (busy),
      .rx_wake    (rx_wake),
      .ptp_time_ns(ptp_time_ns),
      .prot_slot  (prot_slot),
      .acc_valid  (acc_valid),
      .acc        (acc),
      .rdata      (rdata),
      .l1_req     (l1_req),
      .l1_ack     (l1_ack),
      .rx_clock_en(rx_clock_en)
  );

  // REFERENCE STATE
  // Inputs of one cycle as driven, with the register values in force and the
  // last busy and down cycles of each port up to that cycle.
  typedef struct {
    bit                        rst;
    logic [NUM_PORTS-1:0]      port_up;
    logic [NUM_PORTS-1:0]      busy;
    logic [NUM_PORTS-1:0]      rx_wake;
    logic [NUM_PORTS-1:0]      d3hot;
    logic [NUM_PORTS-1:0][1:0] link_state;
    logic [NUM_PORTS-1:0]      enable;
    longint                    idle_time;
    longint                    window;
    u64                        ptp;
    bit                        slot_valid[NUM_PORTS];
    u64                        slot_start[NUM_PORTS];
    u64                        slot_end[NUM_PORTS];
    logic [7:0]                names[NUM_PORTS];
    bit                        hold[NUM_PORTS];
    logic [NUM_PORTS-1:0]      hold_names[NUM_PORTS];
    longint                    last_busy[NUM_PORTS];
    longint                    last_down[NUM_PORTS];
  } record_t;

  record_t hist[HIST];
  longint last_busy[NUM_PORTS];
  longint last_down[NUM_PORTS];
  longint last_wake[NUM_PORTS];
  longint last_beat[NUM_PORTS];
  longint last_return[NUM_PORTS];
  longint last_reset_tail[NUM_PORTS];

  // Hold of the refusal after a slot leaves the look-ahead, in force in the next cycle
  bit hold_now[NUM_PORTS];
  logic [NUM_PORTS-1:0] hold_names_now[NUM_PORTS];
  u64 hold_end[NUM_PORTS];

  // Registers as the testbench wrote them, in force from the cycle after the write
  logic [NUM_PORTS-1:0] reg_enable;
  longint reg_idle;
  longint reg_window;
  bit write_pending;
  reg_access_t write_access;

  function automatic record_t at(input longint n);
    return hist[n%HIST];
  endfunction

  // Refusal in force in cycle m: slots of cycle m-2 against the time of cycle
  // m-4 and the window of cycle m-3. A reset in cycle m-1 or m-2 refuses, and
  // one in cycle m-3 or m-4 makes every valid slot near.
  function automatic bit ref_refuse(input int port, input longint m);
    record_t slots;
    record_t timing;
    record_t held;
    u64 horizon;
    if (hist[(m-1)%HIST].rst || hist[(m-2)%HIST].rst) return 1'b1;
    slots   = at(m - 2);
    timing  = at(m - 4);
    held    = at(m - 1);
    horizon = (timing.rst || at(m - 3).rst) ? '1 : timing.ptp + u64'(at(m - 3).window) + u64'(MARGIN_NS);
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      if (slots.slot_valid[egress] && slots.slot_start[egress] <= horizon &&
          (egress == port || slots.names[egress][port] || slots.slot_end[egress] <= horizon))
        return 1'b1;
      if (held.hold[egress] && (egress == port || held.hold_names[egress][port])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Idle in cycle m: T quiet cycles counted from two cycles after the last busy
  // cycle and one cycle after the last cycle with the port down.
  function automatic bit ref_idle(input int port, input longint m, input longint idle_time);
    longint from;
    from = hist[(m-2)%HIST].last_busy[port] + 2;
    if (hist[(m-1)%HIST].last_down[port] + 1 > from) from = hist[(m-1)%HIST].last_down[port] + 1;
    return m - from >= idle_time;
  endfunction

  function automatic bit ref_request(input int port, input longint n);
    record_t last;
    bit aspm;
    bit sleep;
    last = at(n - 1);
    if (last.rst || !last.port_up[port] || !port_up[port]) return 1'b0;
    aspm  = last.enable[port] && ref_idle(port, n - 1, last.idle_time);
    sleep = last.d3hot[port];
    if (!(aspm || sleep) || hist[(n-2)%HIST].busy[port] || hist[(n-2)%HIST].rst) return 1'b0;
    if (ref_refuse(port, n - 1)) return 1'b0;
    if (port == 0) begin
      if (hist[(n-2)%HIST].rst) return 1'b0;
      for (int other = 1; other < NUM_PORTS; other++) begin
        if (hist[(n-2)%HIST].link_state[other] != LINK_L1 && hist[(n-2)%HIST].link_state[other] != LINK_DOWN)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit ref_clock_enable(input int port, input longint n);
    return rx_wake[port] || !port_up[port] || last_wake[port] >= n - WAKE_HOLD;
  endfunction

  function automatic logic [31:0] ref_read(input reg_access_t access, input longint n);
    logic [31:0] value;
    if (access.func != '0) return '0;
    case (access.addr)
      ADDR_HDR:    return HDR_VALUE;
      ADDR_ID:     return ID_VALUE;
      ADDR_ENABLE: return 32'(reg_enable);
      ADDR_IDLE:   return 32'(reg_idle);
      ADDR_WINDOW: return 32'(reg_window);
      ADDR_STATUS: begin
        value = '0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          value[port]    = ref_request(port, n);
          value[8+port]  = l1_ack[port];
          value[16+port] = ref_refuse(port, n);
          value[24+port] = ref_idle(port, n, reg_idle);
        end
        return value;
      end
      default:     return '0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_bits(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // A write of cycle n-1 or a reset in it takes effect in cycle n
  function automatic void apply_registers(input longint n);
    logic [31:0] mask;
    if (hist[(n-1)%HIST].rst) begin
      reg_enable = '0;
      reg_idle   = IDLE_RESET;
      reg_window = WINDOW_RESET;
    end else if (write_pending && write_access.func == '0) begin
      mask = strobe_bits(write_access.strb);
      case (write_access.addr)
        ADDR_ENABLE: if (write_access.strb[0]) reg_enable = write_access.wdata[NUM_PORTS-1:0];
        ADDR_IDLE:   reg_idle = longint'(((32'(reg_idle) & ~mask) | (write_access.wdata & mask)) & 32'h000F_FFFF);
        ADDR_WINDOW: reg_window = longint'(((32'(reg_window) & ~mask) | (write_access.wdata & mask)) & 32'h0000_FFFF);
        default:     ;
      endcase
    end
    write_pending = 1'b0;
  endfunction

  // Names of a slot as the refusal of cycle n+1 sees them
  function automatic logic [NUM_PORTS-1:0] slot_names(input int egress, input longint n);
    record_t slots;
    record_t timing;
    slots  = at(n);
    timing = at(n - 2);
    if (slots.rst || at(n - 1).rst || timing.rst) return '1;
    if (slots.slot_end[egress] <= timing.ptp + u64'(at(n - 1).window) + u64'(MARGIN_NS)) return '1;
    return NUM_PORTS'(slots.names[egress]);
  endfunction

  // A slot leaves in cycle n when its start moves on while it stays valid, and its start
  // lies before the time of LEAVE_CYCLES earlier plus LEAVE_NS. That sum bounds its end.
  function automatic bit slot_left(input int egress, input longint n, output u64 bound);
    record_t now;
    record_t previous;
    record_t timing;
    now    = at(n);
    previous = at(n - 1);
    timing = at(n - LEAVE_CYCLES);
    bound  = timing.ptp + u64'(LEAVE_NS);
    for (int back = 1; back <= LEAVE_CYCLES; back++) begin
      if (hist[(n-back)%HIST].rst) return 1'b0;
    end
    return previous.slot_valid[egress] && now.slot_valid[egress] &&
        now.slot_start[egress] != previous.slot_start[egress] && previous.slot_start[egress] < bound;
  endfunction

  function automatic void step_holds(input longint n);
    u64 bound;
    record_t now;
    record_t previous;
    now    = at(n);
    previous = at(n - 1);
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      bit left;
      bit held;
      if (now.rst) begin
        hold_now[egress] = 1'b1;
        hold_names_now[egress] = '1;
        hold_end[egress] = 0;
        continue;
      end
      left = slot_left(egress, n, bound);
      held = hold_now[egress];
      hold_now[egress] = left || (!previous.rst && hold_end[egress] > previous.ptp);
      if (left) begin
        leaves_seen++;
        hold_names_now[egress] = slot_names(egress, n - 1) | (held ? hold_names_now[egress] : '0);
        hold_end[egress] = bound;
      end
    end
  endfunction

  // Traffic: busy, a wake, a slice in reset and the tails after a beat, a lone credit
  // return and a slice reset. A core reset drops the tails.
  function automatic void record(input longint n);
    record_t entry;
    entry.rst        = !rst_n;
    entry.port_up    = port_up;
    entry.rx_wake    = rx_wake;
    entry.d3hot      = d3hot;
    entry.link_state = link_state;
    entry.enable     = reg_enable;
    entry.idle_time  = reg_idle;
    entry.window     = reg_window;
    entry.ptp        = ptp_time_ns;
    for (int port = 0; port < NUM_PORTS; port++) begin
      entry.busy[port] = busy[port] || rx_wake[port] || !port_up[port] || last_beat[port] >= n - BEAT_TAIL ||
          last_return[port] >= n - CREDIT_TAIL || last_reset_tail[port] >= n - RESET_TAIL;
      if (!rst_n) begin
        last_beat[port] = -100;
        last_return[port] = -100;
        last_reset_tail[port] = -100;
      end else begin
        if (rx_wake[port] && busy[port]) last_beat[port] = n;
        if (rx_wake[port]) last_return[port] = n;
        if (!port_up[port]) last_reset_tail[port] = n;
      end
      entry.hold[port] = hold_now[port];
      entry.hold_names[port] = hold_names_now[port];
      if (!rst_n || entry.busy[port]) last_busy[port] = n;
      if (!rst_n || !port_up[port]) last_down[port] = n;
      if (!rst_n) last_wake[port] = -100;
      else if ((rx_wake[port] && busy[port]) || !port_up[port]) last_wake[port] = n;
      entry.slot_valid[port] = prot_slot[port].valid;
      entry.slot_start[port] = prot_slot[port].start_ns;
      entry.slot_end[port]   = prot_slot[port].end_ns;
      entry.names[port]      = prot_slot[port].ingress;
      entry.last_busy[port]  = last_busy[port];
      entry.last_down[port]  = last_down[port];
    end
    hist[n%HIST] = entry;
    step_holds(n);
    if (acc_valid && acc.write && !entry.rst) begin
      write_pending = 1'b1;
      write_access  = acc;
    end
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // LINK PARTNERS
  // Each partner enters L1 on a request when allowed, and leaves it through a
  // short recovery as soon as the request drops.
  bit partner_accept[NUM_PORTS];
  bit partner_down  [NUM_PORTS];
  int recovery_left [NUM_PORTS];

  function automatic void step_partners();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (partner_down[port]) begin
        link_state[port] = LINK_DOWN;
      end else begin
        case (link_state[port])
          LINK_DOWN: link_state[port] = LINK_L0;
          LINK_L0:   if (l1_req[port] && partner_accept[port]) link_state[port] = LINK_L1;
          LINK_L1: begin
            if (!l1_req[port]) begin
              link_state[port] = LINK_RECOVERY;
              recovery_left[port] = 3;
            end
          end
          default: begin
            recovery_left[port]--;
            if (recovery_left[port] <= 0) link_state[port] = LINK_L0;
          end
        endcase
      end
      l1_ack[port]  = link_state[port] == LINK_L1;
      port_up[port] = link_state[port] != LINK_DOWN;
    end
  endfunction

  // CYCLE
  // Inputs change at the falling edge. The outputs of the cycle are checked
  // once the new inputs have settled, against the history of earlier cycles.
  logic [NUM_PORTS-1:0] next_busy;
  logic [NUM_PORTS-1:0] next_wake;
  logic [NUM_PORTS-1:0] next_d3hot;
  logic next_rst_n;
  cps_tas_pkg::prot_slot_t next_slot[NUM_PORTS];
  int ptp_step;
  bit next_read;
  bit next_write;
  reg_access_t next_access;
  logic [NUM_PORTS-1:0] last_req;

  task automatic tick();
    @(negedge clk);
    cycle++;
    apply_registers(cycle);
    step_partners();
    rst_n       = next_rst_n;
    prot_slot   = next_slot;
    busy        = next_busy;
    rx_wake     = next_wake;
    d3hot       = next_d3hot;
    ptp_time_ns = ptp_time_ns + 64'(ptp_step);
    acc_valid   = next_read || next_write;
    acc         = next_access;
    acc.write   = next_write;
    next_read   = 1'b0;
    next_write  = 1'b0;
    #0.25;
    if (checking) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (l1_req[port] !== ref_request(port, cycle)) begin
          fail($sformatf("port %0d l1_req %b, expected %b", port, l1_req[port], ref_request(port, cycle)));
        end
        if (rx_clock_en[port] !== ref_clock_enable(port, cycle)) begin
          fail($sformatf("port %0d rx_clock_en %b, expected %b", port, rx_clock_en[port], ref_clock_enable(port, cycle)
               ));
        end
        if (l1_req[port] && !last_req[port]) begin
          requests_seen++;
          if (port == 0) upstream_seen++;
          if (d3hot[port] && !hist[(cycle-1)%HIST].enable[port]) d3hot_seen++;
        end
        if (!l1_req[port] && last_req[port] && ref_refuse(port, cycle - 1)) refusals_seen++;
      end
      if (acc_valid && !acc.write) begin
        reads_checked++;
        if (rdata !== ref_read(acc, cycle)) begin
          fail($sformatf("read of 0x%03h gave %08h, expected %08h", acc.addr, rdata, ref_read(acc, cycle)));
        end
      end
    end
    last_req = l1_req;
    record(cycle);
    if (trace)
      $display("[%0d] busy %b up %b link %p req %b en %b", cycle, busy, port_up, link_state, l1_req, rx_clock_en);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) tick();
  endtask

  task automatic reg_write(input logic [9:0] addr, input logic [31:0] value, input logic [3:0] strb);
    next_access       = '0;
    next_access.addr  = addr;
    next_access.wdata = value;
    next_access.strb  = strb;
    next_access.apb   = 1'b1;
    next_write        = 1'b1;
    tick();
  endtask

  task automatic reg_read(input logic [9:0] addr, output logic [31:0] value);
    next_access      = '0;
    next_access.addr = addr;
    next_read        = 1'b1;
    tick();
    value = rdata;
  endtask

  // The end stands for the look-ahead's horizon
  task automatic set_slot(input int egress, input bit valid, input u64 start, input u64 stop,
                          input logic [7:0] ingress);
    next_slot[egress].valid    = valid;
    next_slot[egress].start_ns = start;
    next_slot[egress].end_ns   = stop;
    next_slot[egress].ingress  = ingress;
    next_slot[egress].tc       = 8'h80;
  endtask

  task automatic quiet_inputs();
    next_busy  = '0;
    next_wake  = '0;
    next_d3hot = '0;
    ptp_step   = 2;
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_slot(port, 1'b0, 64'd0, 64'd0, 8'h00);
      partner_accept[port] = 1'b1;
      partner_down[port]   = 1'b0;
    end
  endtask

  task automatic core_reset(input int length);
    next_rst_n = 1'b0;
    wait_cycles(length);
    next_rst_n = 1'b1;
  endtask

  // Cycle of the first rise of a port's request within a limit, or -1
  task automatic first_rise(input int port, input int limit, output longint when);
    when = -1;
    for (int step = 0; step < limit && when < 0; step++) begin
      tick();
      if (l1_req[port]) when = cycle;
    end
  endtask

  function automatic void expect_equal(input string what, input longint seen, input longint wanted);
    if (seen != wanted) fail($sformatf("%s: %0d, expected %0d", what, seen, wanted));
  endfunction

  // DIRECTED TESTS
  task automatic test_reset_values();
    logic [31:0] value;
    reg_read(ADDR_HDR, value);
    expect_equal("header", value, HDR_VALUE);
    reg_read(ADDR_ID, value);
    expect_equal("capability ID", value, ID_VALUE);
    reg_read(ADDR_ENABLE, value);
    expect_equal("L1 enable after reset", value, 0);
    reg_read(ADDR_IDLE, value);
    expect_equal("idle time after reset", value, IDLE_RESET);
    reg_read(ADDR_WINDOW, value);
    expect_equal("L1 window after reset", value, WINDOW_RESET);
    wait_cycles(IDLE_RESET + 20);
    expect_equal("requests with L1 disabled", longint'(l1_req), 0);
  endtask

  // The request rises idle time plus three cycles after the last busy cycle
  // and falls two cycles after a busy cycle.
  task automatic test_idle_timing();
    longint busy_cycle;
    longint rise;
    reg_write(ADDR_IDLE, 32'd20, 4'hF);
    reg_write(ADDR_ENABLE, 32'h2, 4'h1);
    next_busy[1] = 1'b1;
    tick();
    busy_cycle = cycle + 1;
    tick();
    next_busy[1] = 1'b0;
    first_rise(1, 100, rise);
    expect_equal("idle rise", rise, busy_cycle + 3 + 20);
    wait_cycles(5);
    next_busy[1] = 1'b1;
    tick();
    next_busy[1] = 1'b0;
    busy_cycle   = cycle;
    tick();
    expect_equal("request one cycle after busy", l1_req[1], 1);
    tick();
    expect_equal("request two cycles after busy", l1_req[1], 0);
    first_rise(1, 100, rise);
    expect_equal("second idle rise", rise, busy_cycle + 3 + 20);

    // A lone credit return counts until the counters change at the pins
    next_wake[1] = 1'b1;
    tick();
    next_wake[1] = 1'b0;
    busy_cycle   = cycle + CREDIT_TAIL;
    wait_cycles(3);
    expect_equal("request after a credit return", l1_req[1], 0);
    first_rise(1, 100, rise);
    expect_equal("rise after a credit return", rise, busy_cycle + 3 + 20);

    // A beat counts until it is written or its discard reaches the pins
    next_wake[1] = 1'b1;
    next_busy[1] = 1'b1;
    tick();
    next_wake[1] = 1'b0;
    next_busy[1] = 1'b0;
    busy_cycle   = cycle + BEAT_TAIL;
    wait_cycles(3);
    expect_equal("request after a beat", l1_req[1], 0);
    first_rise(1, 100, rise);
    expect_equal("rise after a beat", rise, busy_cycle + 3 + 20);
    reg_write(ADDR_ENABLE, 32'h0, 4'h1);
    wait_cycles(4);
  endtask

  // A slot on egress 2 naming ingress 1: ports 1 and 2 are refused from five
  // cycles after the time plus window plus margin reaches the start, port 3 is not.
  task automatic test_refusal();
    u64 start;
    longint reached;
    longint rise;
    int other;
    other = NUM_PORTS - 1;
    reg_write(ADDR_IDLE, 32'd4, 4'hF);
    reg_write(ADDR_WINDOW, 32'd1000, 4'h3);
    reg_write(ADDR_ENABLE, 32'(NUM_PORTS'(4'b1110)) | (32'h1 << other), 4'h1);
    wait_cycles(12);
    expect_equal("port 1 before the slot", l1_req[1], 1);
    expect_equal("port 2 before the slot", l1_req[2], 1);
    start = ptp_time_ns + 64'd1400;
    set_slot(2, 1'b1, start, start + 64'd100_000, 8'h02);
    reached = -1;
    for (int step = 0; step < 400; step++) begin
      tick();
      if (reached < 0 && ptp_time_ns + 64'd1000 + 64'(MARGIN_NS) >= start) reached = cycle;
      if (reached >= 0 && cycle == reached + 4) begin
        expect_equal("egress port one cycle before refusal", l1_req[2], 1);
        expect_equal("named ingress one cycle before refusal", l1_req[1], 1);
      end
      if (reached >= 0 && cycle >= reached + 5) begin
        expect_equal("egress port refused", l1_req[2], 0);
        expect_equal("named ingress refused", l1_req[1], 0);
        if (other != 1 && other != 2) expect_equal("unnamed port", l1_req[other], 1);
      end
    end
    if (reached < 0) fail("the window never reached the slot");

    // The slot leaves the look-ahead early, and the refusal holds until it has surely ended
    while (ptp_time_ns < start + 64'd4) tick();
    set_slot(2, 1'b1, start + 64'd100_000, start + 64'd200_000, 8'h02);
    wait_cycles(4);
    expect_equal("egress port just after the slot left", l1_req[2], 0);
    expect_equal("named ingress just after the slot left", l1_req[1], 0);
    first_rise(2, 30, rise);
    if (rise < 0) fail("no request after the slot that left had ended");
    set_slot(2, 1'b1, start, start + 64'd100_000, 8'h02);
    wait_cycles(6);

    // A horizon inside the window may hide a slot naming any port
    set_slot(2, 1'b1, start, ptp_time_ns + 64'd900, 8'h02);
    wait_cycles(3);
    if (other != 1 && other != 2) expect_equal("port before the horizon is seen", l1_req[other], 1);
    tick();
    if (other != 1 && other != 2) expect_equal("port with the horizon inside the window", l1_req[other], 0);

    // Once the slot has passed, the requests come back after the pipeline
    set_slot(2, 1'b0, 64'd0, 64'd0, 8'h00);
    first_rise(2, 20, rise);
    if (rise < 0) fail("no request after the slot");
    reg_write(ADDR_ENABLE, 32'h0, 4'h1);
    wait_cycles(4);
  endtask

  // The upstream port waits for every downstream link to be in L1 or down
  task automatic test_upstream();
    longint rise;
    int last;
    last = NUM_PORTS - 1;
    reg_write(ADDR_IDLE, 32'd8, 4'hF);
    partner_accept[last] = 1'b0;
    reg_write(ADDR_ENABLE, 32'(NUM_PORTS'('1)), 4'h1);
    wait_cycles(40);
    expect_equal("upstream while a downstream link is in L0", l1_req[0], 0);
    for (int port = 1; port < last; port++) begin
      if (link_state[port] != LINK_L1) fail($sformatf("port %0d not in L1", port));
    end
    partner_down[last] = 1'b1;
    first_rise(0, 40, rise);
    if (rise < 0) fail("upstream never requested L1 after the last port went down");
    partner_down[last]   = 1'b0;
    partner_accept[last] = 1'b1;
    wait_cycles(3);
    expect_equal("upstream after the last port came back", l1_req[0], 0);
    reg_write(ADDR_ENABLE, 32'h0, 4'h1);
    wait_cycles(10);
  endtask

  // D3hot requests L1 with ASPM disabled, three cycles after the last busy cycle
  task automatic test_d3hot();
    longint busy_cycle;
    longint rise;
    next_busy[2]  = 1'b1;
    next_d3hot[2] = 1'b1;
    tick();
    busy_cycle = cycle + 1;
    tick();
    next_busy[2] = 1'b0;
    first_rise(2, 20, rise);
    expect_equal("D3hot rise", rise, busy_cycle + 3);
    next_busy[2] = 1'b1;
    wait_cycles(3);
    expect_equal("D3hot with traffic", l1_req[2], 0);
    next_busy[2]  = 1'b0;
    next_d3hot[2] = 1'b0;
    wait_cycles(6);
  endtask

  // A port reset and a core reset while in L1
  task automatic test_reset_in_l1();
    logic [31:0] value;
    reg_write(ADDR_IDLE, 32'd6, 4'hF);
    reg_write(ADDR_ENABLE, 32'h2, 4'h1);
    wait_cycles(20);
    if (link_state[1] != LINK_L1) fail("port 1 did not reach L1");
    partner_down[1] = 1'b1;
    tick();
    tick();
    expect_equal("request of a port whose link went down", l1_req[1], 0);
    expect_equal("receive clock of a port in reset", rx_clock_en[1], 1);
    partner_down[1] = 1'b0;
    wait_cycles(30);
    if (link_state[1] != LINK_L1) fail("port 1 did not reach L1 again");
    core_reset(3);
    expect_equal("requests after a core reset", longint'(l1_req), 0);
    reg_read(ADDR_ENABLE, value);
    expect_equal("L1 enable after a core reset", value, 0);
    reg_read(ADDR_IDLE, value);
    expect_equal("idle time after a core reset", value, IDLE_RESET);
    wait_cycles(20);
    expect_equal("requests after a core reset with L1 disabled", longint'(l1_req), 0);
  endtask

  // RANDOM PHASE
  // Traffic in bursts, links that drop, D3hot, slots near the window and
  // register writes and reads, all checked against the reference every cycle.
  task automatic random_phase();
    int phase_left;
    int busy_pct;
    u64 start;
    phase_left = 0;
    busy_pct   = 10;
    reg_write(ADDR_IDLE, 32'd10, 4'hF);
    reg_write(ADDR_WINDOW, 32'd200, 4'h3);
    for (int step = 0; step < random_cycles; step++) begin
      if (phase_left <= 0) begin
        phase_left = $urandom_range(50, 400);
        busy_pct   = ($urandom_range(3) == 0) ? 0 : $urandom_range(1, 8);
      end
      phase_left--;
      for (int port = 0; port < NUM_PORTS; port++) begin
        next_busy[port] = $urandom_range(999) < busy_pct * 10;
        next_wake[port] = next_busy[port] && $urandom_range(1);
        if ($urandom_range(999) == 0) next_d3hot[port] = !next_d3hot[port];
        if ($urandom_range(1999) == 0) partner_down[port] = 1'b1;
        else if (partner_down[port] && $urandom_range(9) == 0) partner_down[port] = 1'b0;
        if ($urandom_range(499) == 0) partner_accept[port] = !partner_accept[port];
        if ($urandom_range(199) == 0) begin
          start = ptp_time_ns + 64'($urandom_range(100, 500));
          set_slot(port, $urandom_range(1), start, start + 64'($urandom_range(2000)), 8'($urandom));
        end
      end
      ptp_step = $urandom_range(1, 3);
      if ($urandom_range(99) == 0) begin
        next_access = '0;
        next_access.func = ($urandom_range(7) == 0) ? 3'($urandom_range(1, 7)) : '0;
        next_access.addr = 10'(ADDR_HDR + $urandom_range(6));
        next_access.wdata = $urandom;
        case (next_access.addr)
          ADDR_IDLE:   next_access.wdata = $urandom_range(40);
          ADDR_WINDOW: next_access.wdata = $urandom_range(400);
          default:     ;
        endcase
        next_access.strb = 4'($urandom_range(1, 15));
        next_access.apb  = $urandom_range(1);
        if ($urandom_range(1) == 0) next_write = 1'b1;
        else next_read = 1'b1;
      end
      if ($urandom_range(4999) == 0) begin
        core_reset($urandom_range(1, 4));
        reg_write(ADDR_IDLE, 32'd10, 4'hF);
        reg_write(ADDR_WINDOW, 32'd200, 4'h3);
      end else begin
        tick();
      end
    end
  endtask

  // CLOCK GATE MODEL
  // A register behind the gate must take the value that a register on the
  // free clock held before the same edge, and the gated clock never pulses
  // while the clock is low.
  logic gate_enable_q;
  logic [7:0] gate_count_q = '0;
  logic [7:0] gate_sample_q = '0;
  logic gated_clk;
  logic [7:0] gate_expected = '0;

  cps_clock_gate u_gate (
      .clk      (clk),
      .enable   (gate_enable_q),
      .gated_clk(gated_clk)
  );

  always_ff @(posedge clk) begin
    gate_enable_q <= 1'($urandom);
    gate_count_q  <= gate_count_q + 8'd1;
    if (gate_enable_q) gate_expected <= gate_count_q;
  end

  always_ff @(posedge gated_clk) begin
    gate_sample_q <= gate_count_q;
  end

  always @(posedge gated_clk) begin
    gated_edges++;
    if (!clk) fail("gated clock rose while the clock was low");
  end

  always @(negedge clk) begin
    if (checking && gate_sample_q !== gate_expected) fail("register behind the clock gate sampled a new value");
  end

  // RUN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 60000;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    checking = 1'b0;
    gated_edges = 0;
    requests_seen = 0;
    refusals_seen = 0;
    upstream_seen = 0;
    d3hot_seen = 0;
    reads_checked = 0;
    leaves_seen = 0;
    rst_n = 1'b0;
    next_rst_n = 1'b0;
    reg_enable = '0;
    reg_idle = IDLE_RESET;
    reg_window = WINDOW_RESET;
    ptp_time_ns = 64'h0000_0001_FFFF_F000;
    acc_valid = 1'b0;
    acc = '0;
    next_read = 1'b0;
    next_write = 1'b0;
    next_access = '0;
    write_pending = 1'b0;
    last_req = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      link_state[port] = LINK_DOWN;
      l1_ack[port] = 1'b0;
      port_up[port] = 1'b0;
      last_busy[port] = 0;
      last_down[port] = 0;
      last_wake[port] = -100;
      last_beat[port] = -100;
      last_return[port] = -100;
      last_reset_tail[port] = -100;
      hold_now[port] = 1'b1;
      hold_names_now[port] = '1;
      hold_end[port] = 0;
    end
    quiet_inputs();
    busy = '0;
    rx_wake = '0;
    d3hot = '0;
    wait_cycles(HIST);
    next_rst_n = 1'b1;
    tick();
    checking = 1'b1;
    tick();

    test_reset_values();
    test_idle_timing();
    test_refusal();
    test_upstream();
    test_d3hot();
    test_reset_in_l1();
    quiet_inputs();
    random_phase();

    $display(
        "tb_pm: %0d cycles, %0d requests (%0d upstream, %0d D3hot), %0d refusals, %0d slots left, %0d reads, %0d gated edges",
        cycle, requests_seen, upstream_seen, d3hot_seen, refusals_seen, leaves_seen, reads_checked, gated_edges);
    if (errors != 0 || requests_seen < 100 || refusals_seen < 10 || upstream_seen == 0 || d3hot_seen == 0 ||
        leaves_seen < 10 || gated_edges == 0) begin
      $error("tb_pm: FAILED with %0d errors", errors);
    end else begin
      $display("tb_pm: PASSED");
    end
    $finish;
  end

endmodule
