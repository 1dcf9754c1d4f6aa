// Unit testbench of the time-aware scheduler: registers, commits, look-ahead and guard band against a reference.
module tb;
  import cps_pkg::*;
  import cps_tas_pkg::*;

  localparam int GRANT_TO_PINS = 6;
  localparam int DELAY = guard_delay_ns(GRANT_TO_PINS);
  localparam int HIST = 16;
  localparam int SETTLE = 6;  // cycles the look-ahead may lag a commit, cancel or swap
  localparam int WEIGHT_BITS = NUM_PORTS * WEIGHT_W;
  localparam longint unsigned PTP_START = 64'h0000_0001_FFFF_4000;  // crosses 2^33 within the run

  typedef longint unsigned u64;

  // Registers read back in the reset test; TABLE_DATA would read a bank never written
  localparam logic [REG_ADDR_W-1:0] SREG_LIST[16] = '{
      SREG_SELECT,
      SREG_CTRL,
      SREG_STATUS,
      SREG_INDEX,
      SREG_COUNT,
      SREG_COMMIT,
      SREG_START_HIGH,
      SREG_CANCEL,
      SREG_RATE,
      SREG_WEIGHT,
      SREG_WEIGHT_LOCAL,
      SREG_MIN_LEAD,
      SREG_MIN_SLOT,
      SREG_WINDOW,
      SREG_INT_STATUS,
      SREG_INT_ENABLE
  };

  typedef struct {
    logic [7:0] ingress;
    logic [7:0] tc;
    u64         start;
    u64         stop;
  } rslot_t;

  // Reference state of one egress
  typedef struct {
    bit                     enable;
    logic [15:0]            rate;
    logic [WEIGHT_BITS-1:0] weight;
    logic [3:0]             weight_local;
    logic [31:0]            min_lead;
    logic [15:0]            min_slot;
    logic [15:0]            window;
    int                     index;
    int                     count[2];
    bit                     active;
    bit                     bank;
    u64                     active_start;
    bit                     pending;
    bit                     ready;
    bit                     doomed;         // the pending table will fail its check
    longint                 check_done;     // cycle in which the check ends
    u64                     start;
    bit                     rejected;
    reject_e                cause;
    bit                     refused;
    bit                     cancel_hit;
    bit                     cancel_miss;
    logic [NAMED_W-1:0]     named_pending;
    logic [NAMED_W-1:0]     named_active;
    longint                 last_event;
  } egress_ref_t;

  // KNOBS
  int seed;
  int scenarios;
  bit trace;
  int errors;
  longint cycle;

  // CLOCK, TIME AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  u64 ptp;
  u64 ptp_acc_ps;
  logic [TIME_W-1:0] now_ns;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle      <= cycle + 1;
    ptp_acc_ps <= ptp_acc_ps + CYCLE_PS;
    ptp        <= PTP_START + (ptp_acc_ps + CYCLE_PS) / 1000;
    now_ns     <= ptp;
  end

  // DESIGN UNDER TEST
  logic                                              req_valid;
  logic                                              req_write;
  logic          [     REG_ADDR_W-1:0]               req_addr;
  logic          [               31:0]               req_wdata;
  logic          [                3:0]               req_strb;
  logic          [               31:0]               rsp_rdata;
  logic          [      NUM_PORTS-1:0]               vc1_en;
  logic          [                2:0]               cand_tc     [NUM_EGRESS] [    NUM_VC] [NUM_CLS];
  logic          [        BEATS_W-1:0]               cand_beats  [NUM_EGRESS] [    NUM_VC] [NUM_CLS];
  logic                                              cand_stored [NUM_EGRESS] [    NUM_VC] [NUM_CLS];
  logic          [         BUSY_W-1:0]               stream_busy [NUM_EGRESS] [    NUM_VC];
  logic          [BACKLOG_BYTES_W-1:0]               backlog     [ NUM_PORTS];
  logic                                              late_ahead  [ NUM_PORTS] [NUM_EGRESS] [ NUM_VC];
  logic          [         NEED_W-1:0]               flight_bytes[ NUM_PORTS];
  logic          [         NEED_W-1:0]               flight_start[ NUM_PORTS];
  logic          [         NEED_W-1:0]               cand_start  [ NUM_PORTS] [NUM_EGRESS] [ NUM_VC] [NUM_CLS];
  logic                                              gate        [ NUM_PORTS] [NUM_EGRESS] [ NUM_VC] [NUM_CLS];
  prot_slot_t                                        slot        [ NUM_PORTS] [         2];
  logic          [         TIME_W-1:0]               horizon_ns  [ NUM_PORTS];
  logic                                              irq;

  table_cmd_t                                        table_cmd   [ NUM_PORTS];
  table_status_t                                     table_status[ NUM_PORTS];
  table_event_t                                      table_events[ NUM_PORTS];
  logic          [               31:0]               table_rdata [ NUM_PORTS];
  logic          [      NUM_PORTS-1:0]               enable;
  logic          [         RATE_W-1:0]               rate        [ NUM_PORTS];
  logic          [     NUM_EGRESS-1:0][WEIGHT_W-1:0] weight      [ NUM_PORTS];
  logic          [               31:0]               min_lead    [ NUM_PORTS];
  logic          [       LENGTH_W-1:0]               min_slot    [ NUM_PORTS];
  logic          [          REM_W-1:0]               window      [ NUM_PORTS];
  ahead_t                                            ahead       [ NUM_PORTS];
  ingress_slot_t                                     ingress_slot[ NUM_PORTS];
  sched_report_t                                     report      [ NUM_PORTS];
  sched_cfg_t                                        cfg         [ NUM_PORTS];

  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_port
    assign report[egress].status = table_status[egress];
    assign report[egress].events = table_events[egress];
    assign report[egress].rdata  = table_rdata[egress];
    assign enable[egress]        = cfg[egress].enable;
    assign rate[egress]          = cfg[egress].rate;
    assign weight[egress]        = cfg[egress].weight;
    assign min_lead[egress]      = cfg[egress].min_lead;
    assign min_slot[egress]      = cfg[egress].min_slot;
    assign window[egress]        = cfg[egress].window;
  end

  cps_tas_regs u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_write(req_write),
      .req_addr (req_addr),
      .req_wdata(req_wdata),
      .req_strb (req_strb),
      .rsp_rdata(rsp_rdata),
      .table_cmd(table_cmd),
      .report   (report),
      .cfg      (cfg),
      .irq      (irq)
  );

  cps_tas_cross u_cross (
      .clk         (clk),
      .rst_n       (rst_n),
      .ahead       (ahead),
      .ingress_slot(ingress_slot)
  );

  cps_admit_if sched_admit[NUM_PORTS] ();

  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_sched
    cps_tas_sched #(
        .EGRESS       (egress),
        .GRANT_TO_PINS(GRANT_TO_PINS)
    ) u_sched (
        .clk         (clk),
        .rst_n       (rst_n),
        .now_ns      (now_ns),
        .enable      (enable[egress]),
        .rate        (rate[egress]),
        .min_lead    (min_lead[egress]),
        .min_slot    (min_slot[egress]),
        .window      (window[egress]),
        .vc1_en      (vc1_en[egress]),
        .table_cmd   (table_cmd[egress]),
        .table_status(table_status[egress]),
        .table_events(table_events[egress]),
        .table_rdata (table_rdata[egress]),
        .ahead       (ahead[egress]),
        .ingress_slot(ingress_slot),
        .egress_ahead(backlog[egress]),
        .flight_bytes(flight_bytes[egress]),
        .flight_start(flight_start[egress]),
        .stream_late (late_ahead[egress]),
        .cand_tc     (cand_tc),
        .cand_beats  (cand_beats),
        .cand_stored (cand_stored),
        .stream_busy (stream_busy),
        .cand_start  (cand_start[egress]),
        .gate        (gate[egress]),
        .adm         (sched_admit[egress]),
        .slot        (slot[egress]),
        .horizon_ns  (horizon_ns[egress])
    );
  end

  // EGRESS SCHEDULER WITH ITS ARBITER, run alongside
  tb_egress u_egress ();
  tb_egress #(.MODE(1)) u_burst ();
  tb_egress #(.MODE(2)) u_credit ();

  // HISTORY, indexed by cycle
  u64                                  hist_ptp         [HIST];
  u64                                  hist_real_ps     [HIST];
  u64                                  hist_now         [HIST];
  prot_slot_t                          hist_slot        [HIST] [ NUM_PORTS] [         2];
  u64                                  hist_horizon     [HIST] [ NUM_PORTS];
  logic          [               15:0] hist_rate        [HIST] [ NUM_PORTS];
  logic          [               15:0] hist_window      [HIST] [ NUM_PORTS];
  logic          [      NUM_PORTS-1:0] hist_enable      [HIST];
  logic          [         BUSY_W-1:0] hist_busy        [HIST] [NUM_EGRESS] [    NUM_VC];
  logic          [BACKLOG_BYTES_W-1:0] hist_backlog     [HIST] [ NUM_PORTS];
  logic          [         NEED_W-1:0] hist_flight_bytes[HIST] [ NUM_PORTS];
  logic          [         NEED_W-1:0] hist_flight_start[HIST] [ NUM_PORTS];
  logic                                hist_late        [HIST] [ NUM_PORTS] [NUM_EGRESS] [NUM_VC];
  ingress_slot_t                       hist_ingress_slot[HIST] [ NUM_PORTS];
  ahead_t                              hist_ahead       [HIST] [ NUM_PORTS];

  function automatic int at(longint back);
    return int'((cycle - back) % HIST);
  endfunction

  // REFERENCE
  egress_ref_t                 ref_e            [NUM_PORTS];
  logic        [         31:0] ref_bank         [NUM_PORTS] [2][SLOT_ENTRIES];
  int                          ref_select;
  logic        [NUM_PORTS-1:0] ref_int_status;
  logic        [NUM_PORTS-1:0] ref_int_enable;
  bit                          ref_irq;
  bit                          expect_valid;
  logic        [         31:0] expect_rdata;
  int                          reads_checked;
  int                          swaps_seen;
  int                          gates_checked;
  int                          gates_open;
  int                          lookahead_checks;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: tb: cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit protected_entry(logic [31:0] entry);
    return |entry[7:0] && |entry[15:8];
  endfunction

  function automatic logic [NAMED_W-1:0] named_of(int egress, int bank);
    logic [NAMED_W-1:0] pairs = '0;
    for (int index = 0; index < ref_e[egress].count[bank]; index++) begin
      logic [31:0] entry;
      entry = ref_bank[egress][bank][index];
      if (protected_entry(entry)) begin
        for (int ingress = 0; ingress < 8; ingress++) begin
          for (int tc = 0; tc < 8; tc++) begin
            if (entry[ingress] && entry[8+tc]) begin
              pairs[ingress*8+tc] = 1'b1;
            end
          end
        end
      end
    end
    return pairs;
  endfunction

  function automatic void reset_reference();
    ref_select     = 0;
    ref_int_status = '0;
    ref_int_enable = '0;
    ref_irq        = 1'b0;
    expect_valid   = 1'b0;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      ref_e[egress]              = '{default: 0, cause: REJECT_LEAD};
      ref_e[egress].rate         = RATE_RESET;
      ref_e[egress].weight       = {NUM_PORTS{4'h1}};
      ref_e[egress].weight_local = 4'h1;
      ref_e[egress].min_lead     = MIN_LEAD_RESET;
      ref_e[egress].min_slot     = MIN_SLOT_RESET;
      ref_e[egress].window       = WINDOW_RESET;
      ref_e[egress].last_event   = 0;
    end
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) begin
        old[8*lane+:8] = data[8*lane+:8];
      end
    end
    return old;
  endfunction

  // Value of a register, as software sees it before this cycle's access
  function automatic logic [31:0] reg_value(int addr);
    int egress = ref_select;
    logic [31:0] value = '0;
    if (addr == int'(SREG_SELECT)) return 32'(ref_select);
    if (addr == int'(SREG_INT_STATUS)) return 32'(ref_int_status);
    if (addr == int'(SREG_INT_ENABLE)) return 32'(ref_int_enable);
    if (egress >= NUM_PORTS) return '0;
    case (addr)
      int'(SREG_CTRL):         value = 32'(ref_e[egress].enable);
      int'(SREG_STATUS): begin
        value[0]     = ref_e[egress].pending;
        value[1]     = ref_e[egress].bank;
        value[2]     = ref_e[egress].active;
        value[3]     = ref_e[egress].enable;
        value[8]     = ref_e[egress].rejected;
        value[9]     = ref_e[egress].refused;
        value[10]    = ref_e[egress].cancel_hit;
        value[11]    = ref_e[egress].cancel_miss;
        value[13:12] = ref_e[egress].cause;
      end
      int'(SREG_INDEX):        value = 32'(ref_e[egress].index);
      int'(SREG_COUNT): begin
        value[15:0]  = 16'(ref_e[egress].count[!ref_e[egress].bank]);
        value[31:16] = 16'(ref_e[egress].count[ref_e[egress].bank]);
      end
      int'(SREG_COMMIT):       value = ref_e[egress].start[31:0];
      int'(SREG_START_HIGH):   value = ref_e[egress].start[63:32];
      int'(SREG_RATE):         value = 32'(ref_e[egress].rate);
      int'(SREG_WEIGHT):       value = 32'(ref_e[egress].weight);
      int'(SREG_WEIGHT_LOCAL): value = 32'(ref_e[egress].weight_local);
      int'(SREG_MIN_LEAD):     value = ref_e[egress].min_lead;
      int'(SREG_MIN_SLOT):     value = 32'(ref_e[egress].min_slot);
      int'(SREG_WINDOW):       value = 32'(ref_e[egress].window);
      default:                 value = '0;
    endcase
    return value;
  endfunction

  function automatic void reject(int egress, reject_e cause);
    ref_e[egress].rejected = 1'b1;
    ref_e[egress].cause    = cause;
    ref_int_status[egress] = 1'b1;
  endfunction

  // Time events of one egress in this cycle: swap, late start, end of the table check
  function automatic void time_events(int egress, u64 now);
    if (ref_e[egress].pending && ref_e[egress].ready && now >= ref_e[egress].start) begin
      ref_e[egress].active       = 1'b1;
      ref_e[egress].bank         = !ref_e[egress].bank;
      ref_e[egress].active_start = ref_e[egress].start;
      ref_e[egress].pending      = 1'b0;
      ref_e[egress].ready        = 1'b0;
      ref_e[egress].named_active = ref_e[egress].named_pending;
      ref_e[egress].last_event   = cycle;
      swaps_seen++;
    end else if (ref_e[egress].pending && !ref_e[egress].ready && now >= ref_e[egress].start) begin
      ref_e[egress].pending    = 1'b0;
      ref_e[egress].last_event = cycle;
      reject(egress, REJECT_LATE);
    end else if (ref_e[egress].pending && !ref_e[egress].ready && cycle == ref_e[egress].check_done) begin
      if (ref_e[egress].doomed) begin
        ref_e[egress].pending    = 1'b0;
        ref_e[egress].last_event = cycle;
        reject(egress, REJECT_SHORT);
      end else begin
        ref_e[egress].ready         = 1'b1;
        ref_e[egress].named_pending = named_of(egress, !ref_e[egress].bank);
        ref_e[egress].last_event    = cycle;
      end
    end
  endfunction

  function automatic bit table_has_short(int egress, int bank);
    for (int index = 0; index < ref_e[egress].count[bank]; index++) begin
      if (ref_bank[egress][bank][index][31:16] < ref_e[egress].min_slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One register access in this cycle
  function automatic void access (logic write, int addr, logic [31:0] data, logic [3:0] strb, u64 write_ns);
    int egress = ref_select;
    bit in_window = egress < NUM_PORTS;
    bit full = strb == 4'hF;
    expect_valid = !write;
    expect_rdata = write ? '0 : reg_value(addr);
    if (!write && addr == int'(SREG_DATA) && in_window) begin
      expect_rdata = '0;
      if (ref_e[egress].pending) begin
        ref_e[egress].refused = 1'b1;
      end else begin
        expect_rdata = ref_bank[egress][!ref_e[egress].bank][ref_e[egress].index];
        ref_e[egress].index = (ref_e[egress].index + 1) % SLOT_ENTRIES;
      end
    end
    if (!write) return;
    case (addr)
      int'(SREG_SELECT): if (strb[0]) ref_select = int'(data[2:0]);
      int'(SREG_INT_STATUS): if (strb[0]) ref_int_status &= ~data[NUM_PORTS-1:0];
      int'(SREG_INT_ENABLE): if (strb[0]) ref_int_enable = data[NUM_PORTS-1:0];
      default: ;
    endcase
    if (!in_window) return;
    case (addr)
      int'(SREG_CTRL):         if (strb[0]) ref_e[egress].enable = data[0];
      int'(SREG_STATUS): begin
        if (strb[1]) begin
          if (data[8]) ref_e[egress].rejected = 1'b0;
          if (data[9]) ref_e[egress].refused = 1'b0;
          if (data[10]) ref_e[egress].cancel_hit = 1'b0;
          if (data[11]) ref_e[egress].cancel_miss = 1'b0;
        end
      end
      int'(SREG_INDEX):        if (strb[0]) ref_e[egress].index = int'(data[7:0]) % SLOT_ENTRIES;
      int'(SREG_DATA): begin
        if (full) begin
          if (ref_e[egress].pending) begin
            ref_e[egress].refused = 1'b1;
          end else begin
            ref_bank[egress][!ref_e[egress].bank][ref_e[egress].index] = data;
            ref_e[egress].index = (ref_e[egress].index + 1) % SLOT_ENTRIES;
          end
        end
      end
      int'(SREG_COUNT): begin
        if (full) begin
          if (ref_e[egress].pending) ref_e[egress].refused = 1'b1;
          else ref_e[egress].count[!ref_e[egress].bank] = int'(data[COUNT_W-1:0]);
        end
      end
      int'(SREG_COMMIT): begin
        if (full) begin
          logic [31:0] lead_low;
          u64 lead;
          int shadow_count;
          lead_low = data - write_ns[31:0];
          lead = u64'(lead_low);
          shadow_count = ref_e[egress].count[!ref_e[egress].bank];
          if (lead < u64'(ref_e[egress].min_lead)) begin
            reject(egress, REJECT_LEAD);
          end else if (shadow_count == 0 || shadow_count > SLOT_ENTRIES) begin
            reject(egress, REJECT_COUNT);
          end else begin
            ref_e[egress].start = write_ns + lead;
            ref_e[egress].last_event = cycle;
            if (!ref_e[egress].pending) begin
              ref_e[egress].pending    = 1'b1;
              ref_e[egress].ready      = 1'b0;
              ref_e[egress].check_done = cycle + shadow_count + 2;
              ref_e[egress].doomed     = table_has_short(egress, !ref_e[egress].bank);
            end
          end
        end
      end
      int'(SREG_CANCEL): begin
        if (strb[0] && data[0]) begin
          if (ref_e[egress].pending) begin
            ref_e[egress].pending    = 1'b0;
            ref_e[egress].ready      = 1'b0;
            ref_e[egress].cancel_hit = 1'b1;
            ref_e[egress].last_event = cycle;
          end else begin
            ref_e[egress].cancel_miss = 1'b1;
          end
        end
      end
      int'(SREG_RATE):         ref_e[egress].rate = 16'(merge(32'(ref_e[egress].rate), data, strb));
      int'(SREG_WEIGHT):       ref_e[egress].weight = WEIGHT_BITS'(merge(32'(ref_e[egress].weight), data, strb));
      int'(SREG_WEIGHT_LOCAL): if (strb[0]) ref_e[egress].weight_local = data[3:0];
      int'(SREG_MIN_LEAD):     ref_e[egress].min_lead = merge(ref_e[egress].min_lead, data, strb);
      int'(SREG_MIN_SLOT):     ref_e[egress].min_slot = 16'(merge(32'(ref_e[egress].min_slot), data, strb));
      int'(SREG_WINDOW):       ref_e[egress].window = 16'(merge(32'(ref_e[egress].window), data, strb));
      default:                 ;
    endcase
  endfunction

  // TRUE SCHEDULE
  // Protected slots of one table repeating from origin that end after from and start before cut_at
  function automatic void table_slots(int egress, int bank, u64 origin, u64 from, u64 cut_at, int limit,
                                      ref rslot_t list[$]);
    u64 length = 0;
    u64 time_ns;
    int count = ref_e[egress].count[bank];
    for (int index = 0; index < count; index++) begin
      length += u64'(ref_bank[egress][bank][index][31:16]);
    end
    if (count == 0 || length == 0) return;
    time_ns = origin;
    if (from > origin) begin
      time_ns = origin + ((from - origin) / length) * length;
    end
    for (int step = 0; step < count * (limit + 2) && list.size() < limit; step++) begin
      logic [31:0] entry;
      u64 stop;
      entry = ref_bank[egress][bank][step%count];
      stop  = time_ns + u64'(entry[31:16]);
      if (time_ns >= cut_at) break;
      if (protected_entry(entry) && stop > from) begin
        rslot_t found;
        found.ingress = entry[7:0];
        found.tc      = entry[15:8];
        found.start   = time_ns;
        found.stop    = (stop > cut_at) ? cut_at : stop;
        list.push_back(found);
      end
      time_ns = stop;
    end
  endfunction

  function automatic void true_slots(int egress, u64 from, int limit, ref rslot_t list[$]);
    u64 cut = ref_e[egress].pending ? ref_e[egress].start : '1;
    list.delete();
    if (ref_e[egress].active) begin
      table_slots(egress, ref_e[egress].bank, ref_e[egress].active_start, from, cut, limit, list);
    end
    if (ref_e[egress].pending && list.size() < limit) begin
      table_slots(egress, !ref_e[egress].bank, ref_e[egress].start, from, '1, limit, list);
    end
  endfunction

  function automatic bit calm(int egress, int cycles);
    return cycle - ref_e[egress].last_event > cycles && !(ref_e[egress].pending && ref_e[egress].doomed)
        && !(ref_e[egress].pending && !ref_e[egress].ready);
  endfunction

  function automatic bit same_slot(prot_slot_t dut, rslot_t want);
    return dut.valid && dut.ingress == want.ingress && dut.tc == want.tc && dut.start_ns == want.start
        && dut.end_ns == want.stop;
  endfunction

  // LOOK-AHEAD CHECK
  // Shown slots are true slots that the guard may still need, and every true slot below the
  // horizon is shown. Near a retire the one-cycle skew of the retire is not checked.
  function automatic void check_lookahead(int egress);
    rslot_t list[$];
    u64 guard_time = now_ns + u64'(DELAY);
    if (!calm(egress, SETTLE)) return;
    true_slots(egress, guard_time - 8, 6, list);
    for (int index = 0; index < 2; index++) begin
      if (slot[egress][index].valid) begin
        bit found;
        found = 1'b0;
        foreach (list[item]) found |= same_slot(slot[egress][index], list[item]);
        if (!found) begin
          fail($sformatf(
               "egress %0d shows slot %0d [%0d, %0d) that the schedule does not have",
               egress,
               index,
               slot[egress][index].start_ns,
               slot[egress][index].end_ns
               ));
        end
      end
    end
    foreach (list[item]) begin
      if (list[item].stop > guard_time + 8 && list[item].start < horizon_ns[egress]) begin
        if (!same_slot(slot[egress][0], list[item]) && !same_slot(slot[egress][1], list[item])) begin
          fail($sformatf(
               "egress %0d hides slot [%0d, %0d) below its horizon %0d",
               egress,
               list[item].start,
               list[item].stop,
               horizon_ns[egress]
               ));
        end
      end
    end
    if (calm(egress, 64) && horizon_ns[egress] <= guard_time - 8) begin
      fail($sformatf("egress %0d horizon %0d is behind the guard time %0d", egress, horizon_ns[egress], guard_time));
    end
    lookahead_checks++;
  endfunction

  // GUARD REFERENCE
  function automatic u64 rem_of(u64 point, u64 base);
    if (point <= base) return 0;
    if (point - base > 65535) return 65535;
    return point - base;
  endfunction

  function automatic bit pair_in(logic [7:0] ingress_map, logic [7:0] tc_map, int ingress, int tc);
    return ingress < NUM_PORTS && ingress_map[ingress] && tc_map[tc];
  endfunction

  function automatic void check_ahead_and_cross();
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      u64 base = hist_now[at(3)] + u64'(DELAY);
      for (int index = 0; index < 2; index++) begin
        prot_slot_t seen;
        bit want_valid;
        seen = hist_slot[at(2)][egress][index];
        want_valid = hist_enable[at(1)][egress] && seen.valid && seen.start_ns > base;
        if (ahead[egress].valid[index] !== want_valid || (want_valid && (ahead[egress].rem[index] != 16'(rem_of(
                seen.start_ns, base
            )) || ahead[egress].ingress[index] != seen.ingress))) begin
          fail($sformatf("egress %0d ahead slot %0d differs", egress, index));
        end
      end
    end
    for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
      int first = 65535;
      int first_egress = 0;
      int second = 65535;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        ahead_t seen;
        int value;
        seen  = hist_ahead[at(2)][egress];
        value = 65535;
        if (seen.valid[0] && seen.ingress[0][ingress]) value = int'(seen.rem[0]);
        else if (seen.valid[1] && seen.ingress[1][ingress]) value = int'(seen.rem[1]);
        if (value < first) begin
          second = first;
          first = value;
          first_egress = egress;
        end else if (value < second) begin
          second = value;
        end
      end
      if (int'(ingress_slot[ingress].first) != first || int'(ingress_slot[ingress].second) != second
          || (first != 65535 && int'(ingress_slot[ingress].first_egress) != first_egress)) begin
        fail($sformatf(
             "ingress %0d earliest slot %0d/%0d/%0d, expected %0d/%0d/%0d",
             ingress,
             ingress_slot[ingress].first,
             ingress_slot[ingress].first_egress,
             ingress_slot[ingress].second,
             first,
             first_egress,
             second
             ));
      end
    end
  endfunction

  // Expected gate from the look-ahead that the guard sampled, and a check against the true schedule
  function automatic void check_guard(int egress);
    u64 base = hist_now[at(5)] + u64'(DELAY);
    prot_slot_t seen[2];
    u64 horizon = hist_horizon[at(4)][egress];
    u64 limit[2];
    bit cur_valid = 1'b0;
    bit next_valid = 1'b0;
    bit current[2] = '{1'b0, 1'b0};
    int next_index = 0;
    u64 allow[2];
    u64 cur_left;
    u64 late_window;
    bit window_ok[2];
    logic [NAMED_W-1:0] named = ref_e[egress].named_active;
    rslot_t list[$];
    u64 real_ps = hist_real_ps[at(0)] + u64'(GRANT_TO_PINS * CYCLE_PS);
    bit check_real = calm(egress, 2 * HIST) && ref_e[egress].enable;

    seen[0] = hist_slot[at(4)][egress][0];
    seen[1] = hist_slot[at(4)][egress][1];
    for (int index = 1; index >= 0; index--) begin
      if (seen[index].valid && seen[index].start_ns > base) begin
        next_valid = 1'b1;
        next_index = index;
      end
      if (seen[index].valid && seen[index].start_ns <= base && base - 2 < seen[index].end_ns) begin
        cur_valid = 1'b1;
        current[index] = 1'b1;
      end
    end
    limit[0] = next_valid ? rem_of(seen[next_index].start_ns, base) : rem_of(horizon, base);
    limit[1] = (next_valid && next_index == 0 && seen[1].valid) ? rem_of(seen[1].start_ns, base) :
        rem_of(horizon, base);
    cur_left = (rem_of(current[1] ? seen[1].end_ns : seen[0].end_ns, base) * u64'(hist_rate[at(2)][egress])) >> 8;
    if (cur_left > 32767) cur_left = 32767;
    // A stream holding a TLP that was not stored at its grant may need the whole window
    late_window = (u64'(hist_window[at(2)][egress]) * u64'(hist_rate[at(2)][egress])) >> 8;
    if (late_window > 32767) late_window = 32767;
    for (int index = 0; index < 2; index++) begin
      allow[index] = (limit[index] * u64'(hist_rate[at(2)][egress])) >> 8;
      window_ok[index] = limit[index] >= u64'(hist_window[at(2)][egress]);
    end
    if (check_real) begin
      true_slots(egress, real_ps / 1000 - 4, 8, list);
    end

    for (int ingress = 0; ingress < NUM_EGRESS; ingress++) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          int tc;
          u64 beats;
          bit stored;
          bit link1;
          bit named_pair;
          bit admit_cur;
          bit admit_next;
          int which;
          u64 ahead_bytes;
          u64 egress_bytes;
          u64 start_bytes;
          bit late;
          u64 need;
          bit fits;
          bit slot_ok;
          bit cross_ok;
          bit want;
          tc = int'(cand_tc[ingress][vc][cls]);
          beats = u64'(cand_beats[ingress][vc][cls]);
          stored = cand_stored[ingress][vc][cls];
          link1 = vc == 1 && vc1_en[egress];
          named_pair = link1 && ingress < NUM_PORTS && named[ingress*8+tc];
          admit_cur = link1 && cur_valid && (!current[0] || pair_in(seen[0].ingress, seen[0].tc, ingress, tc)) &&
              (!current[1] || pair_in(seen[1].ingress, seen[1].tc, ingress, tc));
          admit_next = link1 && next_valid && pair_in(seen[next_index].ingress, seen[next_index].tc, ingress, tc);
          which = admit_next ? 1 : 0;
          late = hist_late[at(0)][egress][ingress][vc];
          ahead_bytes = u64'(hist_busy[at(0)][ingress][vc]) * BEAT_BYTES;
          if (late && ahead_bytes < late_window) ahead_bytes = late_window;
          // The grant in flight starts after the egress bound and after its own stream's start
          egress_bytes = u64'(hist_backlog[at(0)][egress]);
          if (egress_bytes < u64'(hist_flight_start[at(0)][egress])) egress_bytes = u64'(hist_flight_start[at(0)][egress]);
          egress_bytes += u64'(hist_flight_bytes[at(0)][egress]);
          if (ahead_bytes < egress_bytes) ahead_bytes = egress_bytes;
          start_bytes = u64'(hist_busy[at(0)][ingress][vc]) * BEAT_BYTES;
          if ((late || !stored) && start_bytes < late_window) start_bytes = late_window;
          if (u64'(cand_start[egress][ingress][vc][cls]) != start_bytes) begin
            fail($sformatf("egress %0d start of ingress %0d vc %0d cls %0d is %0d, expected %0d", egress, ingress, vc,
                           cls, cand_start[egress][ingress][vc][cls], start_bytes));
          end
          // An admitted TLP must also reach the link before the covering slot ends
          admit_cur = admit_cur && ahead_bytes < cur_left;
          cross_ok = 1'b1;
          need = beats * BEAT_BYTES + ahead_bytes + TLP_OVERHEAD_BYTES;
          fits = need <= allow[which] && (stored || window_ok[which]);
          slot_ok = cur_valid ? admit_cur : !named_pair;
          if (link1 && ingress < NUM_PORTS) begin
            ingress_slot_t other;
            u64 room;
            other = hist_ingress_slot[at(1)][ingress];
            room = (int'(other.first_egress) == egress) ? u64'(other.second) : u64'(other.first);
            cross_ok = room >= u64'(hist_window[at(1)][egress]) + 2 * u64'(hist_busy[at(1)][ingress][1]) + 2;
          end
          want = !hist_enable[at(0)][egress] || (slot_ok && fits && cross_ok);
          gates_checked++;
          if (gate[egress][ingress][vc][cls] !== want) begin
            fail($sformatf(
                 "egress %0d gate of ingress %0d vc %0d cls %0d is %b, expected %b",
                 egress,
                 ingress,
                 vc,
                 cls,
                 gate[egress][ingress][vc][cls],
                 want
                 ));
          end
          if (gate[egress][ingress][vc][cls] === 1'b1 && check_real) begin
            bit in_slot;
            in_slot = 1'b0;
            gates_open++;
            // A TLP whose first beat reaches the pins at real_ps or later, after its wait, must end
            // before every protected slot that does not admit it. A named one must start inside a
            // slot that admits it, give or take the 2 ns of the time's granularity.
            foreach (list[item]) begin
              bit admitted;
              u64 bytes;
              u64 slot_start_ps;
              u64 slot_stop_ps;
              admitted = link1 && pair_in(list[item].ingress, list[item].tc, ingress, tc);
              bytes = need;
              slot_start_ps = list[item].start * 1000;
              slot_stop_ps = list[item].stop * 1000;
              if (admitted) begin
                in_slot |= slot_start_ps <= real_ps + 2000 && real_ps < slot_stop_ps + 2000;
              end else if (slot_stop_ps > real_ps) begin
                if (slot_start_ps <= real_ps) begin
                  fail($sformatf(
                       "egress %0d lets ingress %0d vc %0d tc %0d start inside slot [%0d, %0d)",
                       egress,
                       ingress,
                       vc,
                       tc,
                       list[item].start,
                       list[item].stop
                       ));
                end else if (bytes * 256 * 1000 > (slot_start_ps - real_ps) * u64'(hist_rate[at(2)][egress])) begin
                  fail($sformatf(
                       "egress %0d lets %0d beats from ingress %0d run into slot at %0d (pins at %0d ps)",
                       egress,
                       beats,
                       ingress,
                       list[item].start,
                       real_ps
                       ));
                end
              end
            end
            if (named_pair && !in_slot && trace) begin
              $display("  named: want %b slot_ok %b fits %b cross %b cur %b %b%b admit %b base %0d real %0d", want,
                       slot_ok, fits, cross_ok, cur_valid, current[0], current[1], admit_cur, base, real_ps);
              for (int index = 0; index < 2; index++) begin
                $display("  seen %0d: %b [%0d, %0d) %h %h", index, seen[index].valid, seen[index].start_ns,
                         seen[index].end_ns, seen[index].ingress, seen[index].tc);
              end
              foreach (list[item]) begin
                $display("  true: [%0d, %0d) %h %h", list[item].start, list[item].stop, list[item].ingress,
                         list[item].tc);
              end
            end
            if (named_pair && !in_slot) begin
              fail($sformatf("egress %0d lets named ingress %0d tc %0d start outside its slots", egress, ingress, tc));
            end
          end
        end
      end
    end
  endfunction

  // MONITOR: checks this cycle's outputs, then steps the reference over this cycle
  always @(posedge clk) begin
    int slot_index;
    slot_index = at(0);
    hist_ptp[slot_index] = ptp;
    hist_real_ps[slot_index] = PTP_START * 1000 + ptp_acc_ps;
    hist_now[slot_index] = now_ns;
    hist_enable[slot_index] = enable;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      hist_slot[slot_index][egress][0] = slot[egress][0];
      hist_slot[slot_index][egress][1] = slot[egress][1];
      hist_horizon[slot_index][egress] = horizon_ns[egress];
      hist_rate[slot_index][egress] = rate[egress];
      hist_window[slot_index][egress] = window[egress];
      hist_ahead[slot_index][egress] = ahead[egress];
      hist_ingress_slot[slot_index][egress] = ingress_slot[egress];
    end
    hist_busy[slot_index] = stream_busy;
    hist_backlog[slot_index] = backlog;
    hist_flight_bytes[slot_index] = flight_bytes;
    hist_flight_start[slot_index] = flight_start;
    hist_late[slot_index] = late_ahead;

    if (!rst_n) begin
      reset_reference();
    end else begin
      // STATE
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        if (table_status[egress].pending !== ref_e[egress].pending
            || table_status[egress].active !== ref_e[egress].active
            || table_status[egress].active_bank !== ref_e[egress].bank
            || int'(table_status[egress].index) != ref_e[egress].index) begin
          fail($sformatf(
               "egress %0d state pending %b active %b bank %b index %0d, expected %b %b %b %0d",
               egress,
               table_status[egress].pending,
               table_status[egress].active,
               table_status[egress].active_bank,
               table_status[egress].index,
               ref_e[egress].pending,
               ref_e[egress].active,
               ref_e[egress].bank,
               ref_e[egress].index
               ));
        end
        if (enable[egress] !== ref_e[egress].enable || rate[egress] !== ref_e[egress].rate
            || min_lead[egress] !== ref_e[egress].min_lead || window[egress] !== ref_e[egress].window
            || min_slot[egress] !== ref_e[egress].min_slot
            || weight[egress][NUM_PORTS] !== ref_e[egress].weight_local) begin
          fail($sformatf("egress %0d configuration outputs differ from the registers", egress));
        end
        for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
          if (weight[egress][ingress] !== ref_e[egress].weight[4*ingress+:4]) begin
            fail($sformatf("egress %0d weight of ingress %0d differs", egress, ingress));
          end
        end
      end
      if (irq !== ref_irq) begin
        fail($sformatf("irq %b, expected %b", irq, ref_irq));
      end

      if (cycle > HIST) begin
        check_ahead_and_cross();
        for (int egress = 0; egress < NUM_PORTS; egress++) begin
          check_lookahead(egress);
          check_guard(egress);
        end
      end

      // STEP THE REFERENCE
      ref_irq = |(ref_int_status & ref_int_enable);
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        time_events(egress, now_ns);
      end
      if (req_valid && req_addr >= SREG_SELECT && req_addr <= SREG_INT_ENABLE) begin
        if (trace) begin
          $display("cycle %0d: %s %h %h now %0d", cycle, req_write ? "write" : "read", req_addr, req_wdata, now_ns);
        end
        access (req_write, int'(req_addr), req_wdata, req_strb, hist_now[at(1)]);
      end

      // READ DATA, in the cycle of the access
      if (expect_valid) begin
        reads_checked++;
        if (rsp_rdata !== expect_rdata) begin
          fail($sformatf("read data %h, expected %h", rsp_rdata, expect_rdata));
        end
      end
      expect_valid = 1'b0;
    end
  end

  // REGISTER PORT DRIVER
  task automatic idle();
    req_valid <= 1'b0;
    req_write <= 1'b0;
    req_addr  <= '0;
    req_wdata <= '0;
    req_strb  <= '0;
  endtask

  task automatic write_reg(logic [REG_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    @(posedge clk);
    req_valid <= 1'b1;
    req_write <= 1'b1;
    req_addr  <= addr;
    req_wdata <= data;
    req_strb  <= strb;
    @(posedge clk);
    idle();
  endtask

  task automatic read_reg(logic [REG_ADDR_W-1:0] addr, output logic [31:0] data);
    @(posedge clk);
    req_valid <= 1'b1;
    req_write <= 1'b0;
    req_addr  <= addr;
    req_strb  <= '0;
    @(negedge clk);
    data = rsp_rdata;
    @(posedge clk);
    idle();
  endtask

  // Commit with the start given as a lead after the write time that the design will use
  task automatic commit_in(longint lead_ns);
    @(posedge clk);
    req_valid <= 1'b1;
    req_write <= 1'b1;
    req_addr  <= SREG_COMMIT;
    req_wdata <= 32'(now_ns + u64'(lead_ns));
    req_strb  <= 4'hF;
    @(posedge clk);
    idle();
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic expect_status(int bit_index, bit value, string what);
    logic [31:0] data;
    read_reg(SREG_STATUS, data);
    if (data[bit_index] !== value) begin
      fail($sformatf("%s: status bit %0d is %b", what, bit_index, data[bit_index]));
    end
  endtask

  task automatic clear_status();
    write_reg(SREG_STATUS, 32'h0000_0F00);
  endtask

  // A random entry; protected with the given chance in percent
  function automatic logic [31:0] random_entry(int protect_percent, int min_length, int max_length);
    logic [ 7:0] ingress_map;
    logic [ 7:0] tc_map;
    logic [15:0] length = 16'(min_length + $urandom_range(max_length - min_length));
    if (int'($urandom_range(99)) < protect_percent) begin
      ingress_map = 8'(1 << $urandom_range(NUM_PORTS - 1));
      if ($urandom_range(3) == 0) ingress_map |= 8'(1 << $urandom_range(NUM_PORTS - 1));
      tc_map = 8'(1 << $urandom_range(7));
      if ($urandom_range(2) == 0) tc_map |= 8'(1 << $urandom_range(7));
    end else begin
      ingress_map = ($urandom_range(1) == 0) ? 8'h00 : 8'($urandom);
      tc_map = (ingress_map == 0) ? 8'($urandom) : 8'h00;
    end
    return {length, tc_map, ingress_map};
  endfunction

  task automatic write_table(int count, int protect_percent, int min_length, int max_length);
    write_reg(SREG_INDEX, 32'h0);
    for (int index = 0; index < count; index++) begin
      write_reg(SREG_DATA, random_entry(protect_percent, min_length, max_length));
    end
    write_reg(SREG_COUNT, 32'(count));
  endtask

  task automatic read_back(int count);
    logic [31:0] data;
    write_reg(SREG_INDEX, 32'h0);
    for (int index = 0; index < count; index++) begin
      read_reg(SREG_DATA, data);
    end
  endtask

  task automatic wait_idle(int egress);
    int guard = 0;
    while ((ref_e[egress].pending || cycle - ref_e[egress].last_event < 2) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
  endtask

  // DIRECTED TESTS
  task automatic test_reset_values();
    logic [31:0] data;
    foreach (ref_e[egress]) begin
      write_reg(SREG_SELECT, 32'(egress));
      foreach (SREG_LIST[item]) begin
        read_reg(SREG_LIST[item], data);
      end
    end
    write_reg(SREG_SELECT, 32'd7, 4'h1);
    read_reg(SREG_STATUS, data);
    write_reg(SREG_SELECT, 32'd0);
  endtask

  task automatic test_commits();
    logic [31:0] data;
    longint swaps;
    write_reg(SREG_SELECT, 32'd0);
    write_reg(SREG_INT_ENABLE, 32'h1);
    write_reg(SREG_MIN_LEAD, 32'd1000);

    // Table access with auto-increment, partial strobes ignored on the data register
    write_table(12, 40, 20, 200);
    read_back(12);
    write_reg(SREG_INDEX, 32'd3);
    write_reg(SREG_DATA, 32'hFFFF_FFFF, 4'h3);
    read_back(4);

    // Rejection by lead, then the interrupt
    commit_in(999);
    expect_status(8, 1'b1, "lead rejection");
    wait_cycles(2);
    if (irq !== 1'b1) fail("no interrupt after a rejection");
    write_reg(SREG_INT_STATUS, 32'h1);
    wait_cycles(3);
    clear_status();

    // Exact start and swap, the reference checks the cycle
    swaps = swaps_seen;
    commit_in(1000);
    expect_status(0, 1'b1, "pending after commit");
    read_reg(SREG_START_HIGH, data);
    wait_idle(0);
    if (swaps_seen != swaps + 1) fail("no swap");

    // Shadow refused while pending: data, count and reads
    write_table(6, 50, 20, 100);
    commit_in(3000);
    write_reg(SREG_INDEX, 32'd1);
    write_reg(SREG_DATA, 32'h0010_0101);
    write_reg(SREG_COUNT, 32'd2);
    read_reg(SREG_DATA, data);
    expect_status(9, 1'b1, "refusal");
    clear_status();

    // Replacement by an earlier start, and by a later one
    commit_in(1500);
    wait_cycles(200);
    commit_in(2500);
    wait_idle(0);

    // Cancel before the swap, then a cancel with nothing pending
    write_table(5, 50, 20, 100);
    commit_in(2000);
    wait_cycles(300);
    write_reg(SREG_CANCEL, 32'h1);
    expect_status(10, 1'b1, "cancel hit");
    wait_cycles(1200);
    write_reg(SREG_CANCEL, 32'h1);
    expect_status(11, 1'b1, "cancel miss");
    clear_status();

    // Count zero and too large
    write_reg(SREG_COUNT, 32'd0);
    commit_in(5000);
    write_reg(SREG_COUNT, 32'(SLOT_ENTRIES + 1));
    commit_in(5000);
    read_reg(SREG_STATUS, data);
    clear_status();

    // A slot shorter than the minimum, found by the check
    write_reg(SREG_INDEX, 32'd0);
    write_reg(SREG_DATA, 32'h0040_0101);
    write_reg(SREG_DATA, 32'h000A_0101);
    write_reg(SREG_DATA, 32'h0040_0000);
    write_reg(SREG_COUNT, 32'd3);
    commit_in(4000);
    wait_cycles(8);
    read_reg(SREG_STATUS, data);
    clear_status();

    // Start before the check of a full table ends
    write_table(SLOT_ENTRIES, 10, 16, 40);
    write_reg(SREG_MIN_LEAD, 32'd0);
    commit_in(30);
    wait_cycles(SLOT_ENTRIES + 8);
    read_reg(SREG_STATUS, data);
    clear_status();

    // Full table swapped in, and a start in the next 2^32 epoch that is cancelled
    write_reg(SREG_MIN_LEAD, 32'd1000);
    commit_in(SLOT_ENTRIES * 4 + 1000);
    wait_idle(0);
    commit_in(-64'sd100);
    read_reg(SREG_START_HIGH, data);
    write_reg(SREG_CANCEL, 32'h1);
    clear_status();
    write_reg(SREG_INT_STATUS, 32'hFF);
  endtask

  // RANDOM SCHEDULES ON EVERY EGRESS
  task automatic configure_random(int egress);
    logic [15:0] rates[4] = '{RATE_RESET, 16'h0400, 16'h0100, 16'h0C00};
    write_reg(SREG_SELECT, 32'(egress));
    write_reg(SREG_CTRL, 32'h1);
    write_reg(SREG_RATE, 32'(rates[$urandom_range(3)]));
    write_reg(SREG_MIN_LEAD, 32'd1500);
    write_reg(SREG_WINDOW, 32'(48 + $urandom_range(64)));
    write_reg(SREG_WEIGHT, $urandom, 4'($urandom));
  endtask

  task automatic scenario();
    int egress = $urandom_range(NUM_PORTS - 1);
    int count = ($urandom_range(9) == 0) ? SLOT_ENTRIES : 1 + $urandom_range(15);
    write_reg(SREG_SELECT, 32'(egress));
    if (ref_e[egress].pending) begin
      if ($urandom_range(1) == 0) begin
        write_reg(SREG_CANCEL, 32'h1);
      end else begin
        write_reg(SREG_DATA, $urandom);
        commit_in(1500 + $urandom_range(2000));
      end
      return;
    end
    write_table(count, 35, 16, 300);
    if ($urandom_range(3) == 0) read_back(count < 8 ? count : 8);
    if ($urandom_range(5) == 0) commit_in($urandom_range(1400));
    commit_in(1500 + $urandom_range(3000));
    if ($urandom_range(4) == 0) begin
      wait_cycles(50 + $urandom_range(400));
      commit_in(1500 + $urandom_range(3000));
    end
  endtask

  // CANDIDATE STIMULUS
  always @(posedge clk) begin
    for (int ingress = 0; ingress < NUM_EGRESS; ingress++) begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        stream_busy[ingress][vc] <= ($urandom_range(3) == 0) ? BUSY_W'($urandom_range(40)) : '0;
        if (ingress < NUM_PORTS && vc == 0) begin
          backlog[ingress] <= ($urandom_range(2) == 0) ? '0 : BACKLOG_BYTES_W'($urandom_range(1200));
          if ($urandom_range(2) == 0) begin
            flight_bytes[ingress] <= '0;
            flight_start[ingress] <= '0;
          end else begin
            flight_bytes[ingress] <= NEED_W'(BEAT_BYTES * (1 + $urandom_range(MAX_TLP_BEATS - 1)) + TLP_OVERHEAD_BYTES);
            flight_start[ingress] <= ($urandom_range(1) == 0) ? '0 : NEED_W'($urandom_range(1500));
          end
        end
        for (int egress = 0; egress < NUM_PORTS; egress++) begin
          late_ahead[egress][ingress][vc] <= $urandom_range(4) == 0;
        end
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          cand_tc[ingress][vc][cls]     <= 3'($urandom);
          cand_beats[ingress][vc][cls]  <= BEATS_W'(1 + $urandom_range(MAX_TLP_BEATS - 1));
          cand_stored[ingress][vc][cls] <= $urandom_range(3) != 0;
        end
      end
    end
    if ($urandom_range(2047) == 0) begin
      vc1_en <= NUM_PORTS'($urandom) | NUM_PORTS'($urandom);
    end
  end

  // ARBITER WEIGHTS
  logic wrr_done;
  int   wrr_errors;

  wrr_harness u_wrr (
      .clk   (clk),
      .done  (wrr_done),
      .errors(wrr_errors)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenarios=%d", scenarios)) scenarios = 60;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    ptp = PTP_START;
    ptp_acc_ps = 0;
    now_ns = PTP_START;
    vc1_en = '1;
    idle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    test_reset_values();
    test_commits();
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      configure_random(egress);
    end
    for (int run = 0; run < scenarios; run++) begin
      scenario();
      wait_cycles($urandom_range(600));
    end
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      wait_idle(egress);
    end
    wait_cycles(2000);
    wait (u_egress.done && u_burst.done && u_credit.done);
    errors += u_egress.errors + u_burst.errors + u_credit.errors;

    $display("tb: %0d cycles, %0d reads, %0d swaps, %0d look-ahead checks, %0d gates (%0d open) checked", cycle,
             reads_checked, swaps_seen, lookahead_checks, gates_checked, gates_open);
    wait (wrr_done);
    if (errors != 0 || wrr_errors != 0 || swaps_seen < 10 || gates_open == 0 || lookahead_checks == 0) begin
      $error("tb: FAILED with %0d errors", errors);
    end else begin
      $display("tb: PASSED");
    end
    $finish;
  end

endmodule
