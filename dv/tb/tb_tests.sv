// Test sequences, register access and end-of-test checks of the switch testbench.
module tb_tests
  import cps_pkg::*;
  import tb_pkg::*;
  import cps_model_pkg::*;
(
    input  logic clk,
    output logic rst_n,

    // APB
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr,

    output logic [63:0] ptp_time_ns,

    // OBSERVED
    input logic [NUM_PORTS-1:0]                            rx_fc_valid,
    input logic [NUM_PORTS-1:0][NUM_VC-1:0][ FC_HDR_W-1:0] rx_fc_ph,
    input logic [NUM_PORTS-1:0][NUM_VC-1:0][FC_DATA_W-1:0] rx_fc_pd,
    input logic [NUM_PORTS-1:0][NUM_VC-1:0][ FC_HDR_W-1:0] rx_fc_nph,
    input logic [NUM_PORTS-1:0][NUM_VC-1:0][FC_DATA_W-1:0] rx_fc_npd,
    input logic [NUM_PORTS-1:0][NUM_VC-1:0][ FC_HDR_W-1:0] rx_fc_cplh,
    input logic [NUM_PORTS-1:0][NUM_VC-1:0][FC_DATA_W-1:0] rx_fc_cpld,
    input logic [NUM_PORTS-1:0]                            tx_valid,
    input logic [NUM_PORTS-1:0][       1:0]                link_state,
    input logic [NUM_PORTS-1:0]                            link_rst_req,
    input logic                                            irq,
    input logic                                            fault
);

  // REGISTERS OUTSIDE THE TYPE 1 HEADER
  localparam int REG_PMCSR = 'h044;
  localparam int REG_DEVCTL = 'h058;
  localparam int REG_VC_MAP = 'h148;
  localparam int REG_VC1_ENABLE = 'h14c;
  localparam int MPS_512 = 'h40;
  localparam int BRIDGE_SBR = 'h0040_0000;
  localparam int BRIDGE_SERR = 'h0002_0000;
  localparam int CFG_TAG_FIRST = 'hf0;  // tags of the testbench's own configuration requests

  localparam int MIX_RANDOM = 0;
  localparam int MIX_THROUGHPUT = 1;

  string test_name;
  int seed;
  longint max_cycles;
  bit cfg_by_apb;
  int cfg_tag;
  int tlps_per_port;
  bit traffic_stop;
  int traffic_streams;
  bit permuted;  // every source sends to permutation[source]
  bit tc0_only;  // the throughput mix puts every TLP on TC0
  int permutation[NUM_PORTS];
  bit [NUM_PORTS-1:0] source_quiet;  // traffic() sends nothing from these ports

  // CLOCK-DRIVEN OUTPUTS
  // ptp_time_ns at rising edge k is ptp_base + floor(1.875 k), as the model takes it
  longint ptp_base;

  always @(negedge clk) drive_time();

  function automatic void drive_time();
    ptp_time_ns = 64'(ptp_base + cycle * 1875 / 1000);
  endfunction

  always @(posedge clk) begin
    if (max_cycles > 0 && cycle >= max_cycles) begin
      $display("TEST %s FAILED seed=%0d: watchdog at cycle %0d", test_name, seed, cycle);
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, max_cycles);
    end
    note_slices_up();
  end

  // First cycle of rx_fc_valid of every port, in which it is reported up
  longint first_up_cycle[NUM_PORTS];
  logic [NUM_PORTS-1:0] fc_valid_seen;

  function automatic void note_slices_up();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rx_fc_valid[port] === 1'b1 && !fc_valid_seen[port]) first_up_cycle[port] = cycle;
      fc_valid_seen[port] = rx_fc_valid[port] === 1'b1;
    end
  endfunction

  // APB MASTER
  // One process makes every access, so the access sequence exists once.
  typedef struct {
    bit     write;
    int     address;
    int     value;
    int     strobe;
    longint start;      // cycle whose rising edge samples the setup phase
    bit     unchecked;  // a read of a register that the model does not predict
  } apb_request_t;

  apb_request_t apb_requests[$];
  int apb_issued;
  int apb_completed;
  int apb_values[int];

  task automatic apb_access(input apb_request_t request, output int read_value);
    int waits;
    bit refused;
    longint done_cycle;
    int status;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = request.write;
    paddr = 16'(request.address);
    pwdata = request.value;
    pstrb = request.write ? 4'(request.strobe) : 4'h0;
    pprot = 3'b000;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      waits++;
      if (pready === 1'b1) break;
      if (waits > 64) $fatal(1, "APB access to %04x never completed", request.address);
    end
    done_cycle = cycle;
    read_value = prdata;
    if (verbose) begin
      $display("[%0d] APB %s %04x %08x strobe %x, setup at %0d", cycle, request.write ? "write" : "read",
               request.address, request.write ? request.value : read_value, request.strobe,
               cycle - longint'(waits));
    end
    refused = request.address[15] || (int'(request.address[14:12]) >= NUM_PORTS);
    if (refused) begin
      if (pslverr !== 1'b1 || waits != 1) begin
        tb_error($sformatf(
                 "APB %04x: an unmapped function must end with pslverr in the first cycle (%0d, %b)",
                 request.address,
                 waits,
                 pslverr
                 ));
      end
    end else begin
      if (pslverr !== 1'b0) tb_error($sformatf("APB %04x: pslverr on a mapped register", request.address));
      if (waits < 3 || waits > 4) begin
        tb_error($sformatf("APB %04x: pready after %0d access cycles, not 3 or 4", request.address, waits));
      end
      if (request.write) cm_apb_write(request.address, request.value, request.strobe, done_cycle - longint'(waits), done_cycle);
      else if (!request.unchecked) begin
        status = cm_apb_read(request.address, read_value, done_cycle);
        if (status == 1) begin
          tb_error($sformatf("APB read %04x gave %08x: %s", request.address, read_value, cm_last_error()));
        end
      end
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin : apb_server
    apb_request_t request;
    int value;
    forever begin
      @(negedge clk);
      if (apb_requests.size() != 0 && apb_requests[0].start <= cycle) begin
        request = apb_requests.pop_front();
        apb_access(request, value);
        apb_completed++;
        apb_values[apb_completed] = value;
      end
    end
  end

  function automatic int apb_submit(input bit write, input int address, input int value, input int strobe,
                                    input longint start);
    apb_request_t request;
    request.write = write;
    request.address = address;
    request.value = value;
    request.strobe = strobe;
    request.start = start;
    request.unchecked = 1'b0;
    apb_requests.push_back(request);
    apb_issued++;
    return apb_issued;
  endfunction

  task automatic apb_sync(input int id);
    while (apb_completed < id) @(negedge clk);
    apb_values.delete(id);
  endtask

  task automatic apb_write(input int address, input int value, input int strobe = 'hf);
    apb_sync(apb_submit(1'b1, address, value, strobe, 0));
  endtask

  // Read data is checked against the model as the access completes
  task automatic apb_read(input int address);
    apb_sync(apb_submit(1'b0, address, 0, 0, 0));
  endtask

  function automatic int reg_address(input int func, input int offset);
    return func * 32'h1000 + offset;
  endfunction

  // CONFIGURATION FROM THE LINK
  function automatic int next_cfg_tag();
    cfg_tag = (cfg_tag == 'hff) ? CFG_TAG_FIRST : cfg_tag + 1;
    root_cpl_seen[cfg_tag] = 0;
    return cfg_tag;
  endfunction

  function automatic tlp_t cfg_request(input bit write, input int func, input int offset, input int value,
                                       input int byte_enable);
    int tag;
    tag = next_cfg_tag();
    if (func == 0) return make_cfg(write, 1'b0, 0, 0, 0, offset, ROOT_ID, tag, byte_enable, value);
    return make_cfg(write, 1'b1, sec_bus(0), func - 1, 0, offset, ROOT_ID, tag, byte_enable, value);
  endfunction

  task automatic wait_root_cpl(input int tag);
    longint start;
    start = cycle;
    while (root_cpl_seen[tag] == 0) begin
      @(negedge clk);
      if (cycle - start > 4000) begin
        tb_error($sformatf("no completion for the configuration request with tag %02x", tag));
        return;
      end
    end
  endtask

  task automatic cfg_link(input bit write, input int func, input int offset, input int value,
                          input int byte_enable = 'hf);
    tlp_t request;
    request = cfg_request(write, func, offset, value, byte_enable);
    rx_queue[0].push_back(request);
    wait_root_cpl(tag_of(request));
  endtask

  task automatic cfg_write(input int func, input int offset, input int value, input int byte_enable = 'hf);
    if (cfg_by_apb) apb_write(reg_address(func, offset), value, byte_enable);
    else cfg_link(1'b1, func, offset, value, byte_enable);
  endtask

  task automatic configure();
    int offset[9];
    int value [9];
    int strobe[9];
    for (int func = 0; func < NUM_PORTS; func++) begin
      offset = '{
          CFG_BUS,
          CFG_IO,
          CFG_IO_HI,
          CFG_MEM,
          CFG_PREF,
          CFG_PREF_BASE_HI,
          CFG_PREF_LIMIT_HI,
          REG_DEVCTL,
          CFG_COMMAND
      };
      value = '{
          bus_value(func),
          io_value(func),
          io_hi_value(func),
          mem_value(func),
          pref_value(func),
          pref_base_hi(func),
          pref_limit_hi(func),
          MPS_512,
          COMMAND_IO | COMMAND_MEM | COMMAND_MASTER
      };
      strobe = '{'h7, 'h3, 'hf, 'hf, 'hf, 'hf, 'hf, 'h1, 'h3};
      for (int index = 0; index < 9; index++) cfg_write(func, offset[index], value[index], strobe[index]);
    end
    offset[0:1] = '{REG_VC_MAP, REG_VC1_ENABLE};
    value[0:1]  = '{{16'h0, 8'hff, 8'(tc_vc1)}, 32'(vc1_enable)};
    strobe[0:1] = '{'h3, 'hf};
    for (int index = 0; index < 2; index++) cfg_write(0, offset[index], value[index], strobe[index]);
  endtask

  // RESET AND LINKS
  task automatic wait_links_up();
    longint start;
    start = cycle;
    forever begin
      bit all_up;
      @(negedge clk);
      all_up = 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!link_hold_down[port] && (!link_up[port] || rx_fc_valid[port] !== 1'b1 || link_rst_req[port] !== 1'b0)) begin
          all_up = 1'b0;
        end
      end
      if (all_up) break;
      if (cycle - start > 20000) $fatal(1, "links did not come up");
    end
  endtask

  // Core reset; the first APB access starts in the first cycle after it
  task automatic core_reset(input int cycles, input bit first_access, input int first_address = CFG_BUS);
    int id;
    @(negedge clk);
    rst_n = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) rx_queue[port].delete();

    // Beats taken at the first two reset edges still belong to the traffic before
    // it, because the reset is registered inside, so the model is reset after them.
    repeat (2) @(negedge clk);
    cm_core_reset();
    for (int port = 0; port < NUM_PORTS; port++) if (!link_up[port]) cm_port_down(port, cycle);
    repeat (cycles - 3) @(negedge clk);
    started = 1'b1;
    if (first_access) id = apb_submit(1'b0, first_address, 0, 0, cycle + 1);
    @(negedge clk);
    rst_n = 1'b1;
    if (first_access) apb_sync(id);
  endtask

  task automatic bring_up();
    core_reset(16, 1'b0);
    wait_links_up();
    configure();
  endtask

  // TRAFFIC
  tlp_t check_sent[$];  // TLPs that must leave unchanged, and where
  int   check_port[$];

  // An int index of a per-port array leaves its upper bits unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void send(input int port, input tlp_t tlp);
    rx_queue[port].push_back(tlp);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A list of TLPs to send; dest -1 marks one whose outcome only the model checks
  typedef struct {
    int   source;
    int   dest;
    tlp_t tlp;
  } plan_t;

  function automatic void plan_add(inout plan_t list[$], input int source, input int dest, input tlp_t tlp);
    plan_t entry;
    entry.source = source;
    entry.dest = dest;
    entry.tlp = tlp;
    list.push_back(entry);
  endfunction

  task automatic run_plan(input plan_t list[$]);
    foreach (list[index]) begin
      send(list[index].source, list[index].tlp);
      if (list[index].dest >= 0) begin
        check_sent.push_back(list[index].tlp);
        check_port.push_back(list[index].dest);
      end
    end
  endtask

  function automatic int pick_dest(inout longint unsigned state, input int source);
    int dest;
    if (source == 0) return rnd_between(state, 1, NUM_PORTS - 1);
    dest = rnd_between(state, 0, NUM_PORTS - 2);
    return (dest >= source) ? dest + 1 : dest;
  endfunction

  // A dword-aligned address of a space of dest (0 memory, 1 prefetchable, 2 I/O) for
  // bytes bytes that stay inside one 4 KB page
  function automatic longint unsigned pick_addr(inout longint unsigned state, input int dest, input int space,
                                                input int bytes);
    longint unsigned page;
    longint unsigned offset;
    int unsigned draw;
    draw   = rnd_next(state) % 32'(4097 - bytes);
    offset = longint'(draw) & ~64'h3;
    case (space)
      0: begin
        draw = rnd_next(state) % 32'd4096;
        page = longint'(draw) << 12;
        return ((dest == 0) ? UP_MEM : mem_base(dest)) + page + offset;
      end
      1: begin
        draw = rnd_next(state) % 32'h10_0000;
        page = longint'(draw) << 12;
        return ((dest == 0) ? UP_PREF : pref_base(dest)) + page + offset;
      end
      default: begin
        draw = (dest == 0) ? UP_IO : io_base(dest);
        return longint'(draw) + (offset & 64'hffc);
      end
    endcase
  endfunction

  // An ID on the far side of dest: the root, or a device in dest's bus range
  function automatic int pick_id(inout longint unsigned state, input int dest);
    int bus;
    logic [7:0] device;
    if (dest == 0) bus = rnd_chance(state, 50) ? 0 : 'h80 + rnd_between(state, 0, 127);
    else bus = rnd_between(state, sec_bus(dest), sub_bus(dest));
    device = 8'(rnd_between(state, 0, 255));
    return (bus == 0) ? ROOT_ID : {16'h0, 8'(bus), device};
  endfunction

  function automatic int pick_tag(inout longint unsigned state);
    return rnd_between(state, 0, CFG_TAG_FIRST - 1);
  endfunction

  function automatic int pick_tc(inout longint unsigned state);
    int tc;
    tc = rnd_between(state, 0, 7);
    return rnd_chance(state, 60) ? 0 : tc;
  endfunction

  // Every draw has its own statement, so the order of draws is fixed
  function automatic tlp_t random_tlp(inout longint unsigned state, input int source, input int dest, input int mix,
                                      input int wanted_class = -1);
    /*verilator no_inline_task*/
    tlp_t tlp;
    int choice;
    int length;
    int requester;
    int tc;
    int attr;
    int tag;
    int id;
    int space;
    int variant;
    int value;
    bit flag;
    longint unsigned address;
    requester = endpoint_id(source);
    tc = pick_tc(state);
    attr = rnd_between(state, 0, 7);
    if (!rnd_chance(state, 10)) attr = 0;
    tag = pick_tag(state);
    id = pick_id(state, dest);
    space = rnd_between(state, 0, 1);
    variant = rnd_between(state, 0, 2);
    flag = rnd_chance(state, 50);
    value = int'(rnd_next(state));
    if (mix == MIX_THROUGHPUT) begin
      if (wanted_class >= 0) variant = wanted_class;
      address = pick_addr(state, dest, space, 512);
      address[8:0] = 0;
      case (variant)
        0: tlp = make_mem(1'b1, address, 128, tc, attr, requester, tag);
        1: tlp = make_mem(1'b0, address, 128, tc, attr, requester, tag);
        default: tlp = make_cpl(128, requester, CPL_SC, id, tag, tc, attr);
      endcase
      return tlp;
    end

    choice = rnd_between(state, 0, 99);
    length = rnd_between(state, 1, MAX_PAYLOAD_DW);
    if (rnd_chance(state, 30)) length = 1 + length % 4;
    if (choice < 30) begin
      address = pick_addr(state, dest, space, 4 * length);
      tlp = make_mem(1'b1, address, length, tc, attr, requester, tag);
    end else if (choice < 50) begin
      address = pick_addr(state, dest, space, 4 * length);
      tlp = make_mem(1'b0, address, length, tc, attr, requester, tag);
    end else if (choice < 65) begin
      tlp = make_cpl(length, requester, CPL_SC, id, tag, tc, attr);
    end else if (choice < 70) begin
      tlp = make_cpl(0, requester, flag ? CPL_UR : CPL_SC, id, tag, tc, attr);
    end else if (choice < 80) begin
      tlp = make_vendor_msg(ROUTE_ID, id, flag ? 0 : 1 + length % 16, requester, tag, tc);
    end else if (choice < 86) begin
      address = pick_addr(state, dest, 2, 4);
      tlp = make_io(flag, int'(address), requester, tag, value);
    end else if (choice < 92) begin
      address = pick_addr(state, dest, 0, 64);
      address[3:0] = 0;
      case (variant)
        0: tlp = make_atomic(TYPE_FETCH_ADD, address, flag ? 2 : 1, tc, requester, tag);
        1: tlp = make_atomic(TYPE_SWAP, address, flag ? 2 : 1, tc, requester, tag);
        default: tlp = make_atomic(TYPE_CAS, address, flag ? 4 : 2, tc, requester, tag);
      endcase
    end else if (source == 0) begin
      // Configuration requests past the switch: converted or forwarded Type 1
      tlp = make_cfg(flag, 1'b1, id >> 8, 0, 0, 4 * (4 + length % 60), ROOT_ID, tag, 'hf, value);
    end else begin
      tlp = make_msg(ROUTE_TO_ROOT, MSG_ERR_COR, 0, requester, 0, 0, 0, 0);
    end
    if (rnd_chance(state, 2)) set_poisoned(tlp);
    if (rnd_chance(state, 5)) finish_tlp(tlp, 1'b1);

    // An eop one dword early or up to a beat late; header-only TLPs only run late
    if (rnd_chance(state, 1)) begin
      if (has_data(tlp) && flag) tlp = resize(tlp, -1);
      else tlp = resize(tlp, 1 + length % BEAT_DW);
    end
    return tlp;
  endfunction

  // An int index of a per-port array leaves its upper bits unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int queued_of_class(input int port, input int kind);
    int count;
    count = 0;
    for (int index = 0; index < rx_queue[port].size(); index++) if (class_of(rx_queue[port][index]) == kind) count++;
    return count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Keeps every source's queue topped up until traffic_stop, or until each has sent its count.
  // The throughput mix keeps depth TLPs of each class waiting, so that a class held by credit
  // never leaves the partner without another class to send.
  task automatic traffic(input int mix, input int count, input int depth);
    int sent [NUM_PORTS];
    bit more;
    for (int port = 0; port < NUM_PORTS; port++) sent[port] = 0;
    traffic_streams++;
    do begin
      @(negedge clk);
      more = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (mix == MIX_THROUGHPUT) begin
          for (int kind = CLASS_P; kind <= CLASS_CPL; kind++) begin
            while (link_up[port] && !source_quiet[port] && queued_of_class(port, kind) < depth &&
                   (count == 0 || sent[port] < count)) begin
              int dest;
              tlp_t tlp;
              dest = permuted ? permutation[port] : pick_dest(rng_state[TEST_STREAM], port);
              tlp = random_tlp(rng_state[TEST_STREAM], port, dest, mix, kind);
              if (tc0_only) set_tc(tlp, 0);
              send(port, tlp);
              sent[port]++;
            end
          end
        end else begin
          while (link_up[port] && !source_quiet[port] && rx_queue[port].size() < depth &&
                 (count == 0 || sent[port] < count)) begin
            int dest;
            dest = permuted ? permutation[port] : pick_dest(rng_state[TEST_STREAM], port);
            send(port, random_tlp(rng_state[TEST_STREAM], port, dest, mix));
            sent[port]++;
          end
        end
        if (count == 0 || sent[port] < count) more = 1'b1;
      end
    end while (more && !traffic_stop);
    traffic_streams--;
  endtask

  // DRAIN AND END CHECKS
  function automatic int outstanding_total();
    int total;
    total = 0;
    for (int port = 0; port < NUM_PORTS; port++) total += cm_outstanding(port);
    return total;
  endfunction

  function automatic bit partners_busy();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rx_queue[port].size() != 0 || rx_busy[port] || tx_busy[port] || tx_valid[port] === 1'b1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint progress();
    longint total;
    total = 0;
    for (int port = 0; port < NUM_PORTS; port++) total += rx_tlps[port] + tx_tlps[port];
    return total;
  endfunction

  // Every TLP received has been freed, so its credits are back
  function automatic bit switch_empty();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rx_fc_valid[port] !== 1'b1) continue;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        for (int kind = 0; kind < NUM_FC_TYPES; kind++) begin
          if (allocated_now(
                  port, vc, kind
              ) != ((advertised(
                  vc, kind
              ) + rx_good_credits[port][vc][kind]) & fc_mask(
                  kind
              )))
            return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Waits until the switch is empty: nothing queued, nothing on the pins for
  // quiet cycles and nothing expected by the model, or nothing moving for long.
  task automatic drain(input int quiet = 300);
    longint last_activity;
    longint last_progress;
    longint moved;
    for (int port = 0; port < NUM_PORTS; port++) begin
      credit_hold[port]  = 1'b0;
      tx_ready_pct[port] = 100;
    end
    last_activity = cycle;
    last_progress = cycle;
    moved = progress();
    forever begin
      @(negedge clk);
      if (partners_busy()) last_activity = cycle;
      if (progress() != moved || tx_valid != '0) begin
        moved = progress();
        last_progress = cycle;
      end
      if (cycle - last_activity >= longint'(quiet) && outstanding_total() == 0 && switch_empty()) break;
      if (cycle - last_progress >= 10 * quiet) begin
        if (partners_busy()) tb_error("drain: TLPs wait at the link partners and nothing moves");
        break;
      end
    end
    repeat (64) @(negedge clk);
  endtask

  function automatic int allocated_now(input int port, input int vc, input int kind);
    case (kind)
      int'(FC_PH): return int'(rx_fc_ph[port][vc]);
      int'(FC_PD): return int'(rx_fc_pd[port][vc]);
      int'(FC_NPH): return int'(rx_fc_nph[port][vc]);
      int'(FC_NPD): return int'(rx_fc_npd[port][vc]);
      int'(FC_CPLH): return int'(rx_fc_cplh[port][vc]);
      default: return int'(rx_fc_cpld[port][vc]);
    endcase
  endfunction

  function automatic void end_checks();
    int mask;
    int expected;
    int own;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (cm_outstanding(port) != 0) begin
        tb_error($sformatf("port %0d: the model still expects %0d TLPs to leave (lost)", port, cm_outstanding(port)));
      end
      if (rx_fc_valid[port] !== 1'b1) continue;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        for (int kind = 0; kind < NUM_FC_TYPES; kind++) begin
          mask = fc_mask(kind);
          expected = cm_expected_alloc(port, vc, kind) & mask;
          own = (advertised(vc, kind) + rx_good_credits[port][vc][kind]) & mask;
          if (allocated_now(port, vc, kind) != expected) begin
            tb_error($sformatf(
                     "port %0d vc %0d type %0d: CREDITS_ALLOCATED %0d, model expects %0d",
                     port,
                     vc,
                     kind,
                     allocated_now(
                         port, vc, kind
                     ),
                     expected
                     ));
          end
          if (allocated_now(port, vc, kind) != own) begin
            tb_error($sformatf(
                     "port %0d vc %0d type %0d: CREDITS_ALLOCATED %0d, advertised plus received is %0d",
                     port,
                     vc,
                     kind,
                     allocated_now(
                         port, vc, kind
                     ),
                     own
                     ));
          end
        end
      end
    end
    if (cm_final_check() != 0)
      tb_error($sformatf("the model counted %0d errors, the last: %s", cm_error_count(), cm_last_error()));
  endfunction

  task automatic finish_test();
    drain();
    end_checks();
    if (cm_unmodelled_reads() != 0) begin
      $display("NOTE %0d APB reads of registers the model does not predict", cm_unmodelled_reads());
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      $display("STAT port %0d: rx %0d TLPs, tx %0d TLPs (%0d nullified)", port, rx_tlps[port], tx_tlps[port],
               tx_nullified[port]);
    end
    if (errors == 0) $display("TEST %s PASSED seed=%0d cycles=%0d", test_name, seed, cycle);
    else begin
      $display("TEST %s FAILED seed=%0d errors=%0d", test_name, seed, errors);
      $fatal(1, "test %s failed with %0d errors", test_name, errors);
    end
    $finish;
  endtask

  // ARRIVAL LOG
  function automatic bit same_tlp(input tlp_t seen, input tlp_t sent);
    if (seen.ndw != sent.ndw || seen.nullify) return 1'b0;
    for (int index = 0; index < sent.ndw; index++) if (seen.dw[index] != sent.dw[index]) return 1'b0;
    return 1'b1;
  endfunction

  // An int index of a per-port array leaves its upper bits unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int arrival(input int port, input tlp_t sent);
    for (int index = 0; index < tx_log[port].size(); index++) begin
      if (same_tlp(tx_log[port][index], sent)) return index;
    end
    return -1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic expect_arrival(input int port, input tlp_t sent, input string what);
    if (arrival(port, sent) < 0) tb_error($sformatf("%s did not leave at port %0d: %s", what, port, tlp_text(sent)));
  endtask

  task automatic wait_count(ref longint counter, input longint target, input int timeout, input string what);
    longint start;
    start = cycle;
    while (counter < target) begin
      @(negedge clk);
      if (cycle - start > longint'(timeout)) begin
        tb_error($sformatf("%s: %0d of %0d after %0d cycles", what, counter, target, timeout));
        return;
      end
    end
  endtask

  function automatic void note_phase(input string what);
    $display("[%0d] PHASE %s", cycle, what);
  endfunction

  task automatic wait_quiet(input int quiet = 60);
    longint last_activity;
    longint last_progress;
    longint moved;
    last_activity = cycle;
    last_progress = cycle;
    moved = progress();
    while (cycle - last_activity < longint'(quiet)) begin
      @(negedge clk);
      if (partners_busy()) last_activity = cycle;
      if (progress() != moved || tx_valid != '0) begin
        moved = progress();
        last_progress = cycle;
      end
      if (cycle - last_progress > 5000) begin
        tb_error("TLPs wait at the link partners and nothing has moved for 5000 cycles");
        return;
      end
    end
  endtask

  // TEST LIST

  // Sends a TLP and remembers where it must leave unchanged
  function automatic void send_expect(input int source, input int dest, input tlp_t tlp);
    send(source, tlp);
    check_sent.push_back(tlp);
    check_port.push_back(dest);
  endfunction

  task automatic check_arrivals(input string what);
    for (int index = 0; index < check_sent.size(); index++) begin
      expect_arrival(check_port[index], check_sent[index], what);
    end
    check_sent.delete();
    check_port.delete();
  endtask

  task automatic wait_good(input int port, input longint target, input int timeout, input string what);
    longint start;
    start = cycle;
    while (tx_good[port] < target) begin
      @(negedge clk);
      if (cycle - start > longint'(timeout)) begin
        tb_error($sformatf(
                 "%s: %0d of %0d TLPs at port %0d after %0d cycles", what, tx_good[port], target, port, timeout));
        return;
      end
    end
  endtask

  task automatic wait_link(input int port, input logic [1:0] wanted);
    longint start;
    start = cycle;
    while (link_state[port] != wanted || (wanted == LINK_L0 && rx_fc_valid[port] !== 1'b1)) begin
      @(negedge clk);
      if (cycle - start > 20000) $fatal(1, "port %0d never reached link state %0d", port, wanted);
    end
  endtask

  // SMOKE: one TLP of each type each way
  // SMOKE: one TLP of each type each way
  function automatic void smoke_plan(inout plan_t list[$]);
    /*verilator no_inline_task*/
    int tag;
    tag = 0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      int id;
      int peer;
      id   = endpoint_id(port);
      peer = (port == NUM_PORTS - 1) ? 1 : port + 1;

      // From the root
      plan_add(list, 0, port, make_mem(1'b1, mem_base(port) + 'h100, 8, 0, 0, ROOT_ID, tag++));
      plan_add(list, 0, port, make_mem(1'b1, pref_base(port) + 'h2000, 32, 1, 0, ROOT_ID, tag++));
      plan_add(list, 0, port, make_mem(1'b0, mem_base(port) + 'h40, 16, 0, 0, ROOT_ID, tag++));
      plan_add(list, 0, port, make_mem(1'b0, pref_base(port) + 'h80, 4, 6, 0, ROOT_ID, tag++));
      plan_add(list, 0, port, make_io(1'b0, io_base(port) + 4, ROOT_ID, tag++, 0));
      plan_add(list, 0, port, make_io(1'b1, io_base(port) + 8, ROOT_ID, tag++, 'h1234_5678));
      plan_add(list, 0, port, make_atomic(TYPE_FETCH_ADD, mem_base(port) + 'h200, 1, 0, ROOT_ID, tag++));
      plan_add(list, 0, port, make_atomic(TYPE_SWAP, mem_base(port) + 'h210, 2, 0, ROOT_ID, tag++));
      plan_add(list, 0, port, make_atomic(TYPE_CAS, mem_base(port) + 'h220, 4, 2, ROOT_ID, tag++));
      plan_add(list, 0, port, make_cpl(4, ROOT_ID, CPL_SC, id, tag++, 0, 0));
      plan_add(list, 0, port, make_cpl(0, ROOT_ID, CPL_UR, id | 1, tag++, 0, 0));
      plan_add(list, 0, port, make_vendor_msg(ROUTE_ID, id, 0, ROOT_ID, tag++, 0));
      plan_add(list, 0, port, make_vendor_msg(ROUTE_ID, id, 4, ROOT_ID, tag++, 7));
      plan_add(list, 0, port, make_cfg(1'b1, 1'b1, sec_bus(port) + 1, 2, 0, 'h10, ROOT_ID, tag++, 'hf, 'hface));
      plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sec_bus(port), 0, 0, 'h0, ROOT_ID, tag++, 'hf, 0));

      // From the endpoint to the root
      plan_add(list, port, 0, make_mem(1'b1, UP_MEM + (longint'(port) << 16), 8, 0, 0, id, tag++));
      plan_add(list, port, 0, make_mem(1'b1, UP_PREF + (longint'(port) << 16), 16, 3, 0, id, tag++));
      plan_add(list, port, 0, make_mem(1'b0, UP_MEM + (longint'(port) << 16) + 'h800, 32, 0, 0, id, tag++));
      plan_add(list, port, 0, make_mem(1'b0, UP_PREF + (longint'(port) << 16) + 'h800, 1, 7, 0, id, tag++));
      plan_add(list, port, 0, make_io(1'b0, UP_IO + 4 * port, id, tag++, 0));
      plan_add(list, port, 0, make_io(1'b1, UP_IO + 4 * port, id, tag++, 'h0bad_cafe));
      plan_add(list, port, 0, make_atomic(TYPE_FETCH_ADD, UP_MEM + 'h40, 2, 0, id, tag++));
      plan_add(list, port, 0, make_cpl(8, id, CPL_SC, ROOT_ID, tag++, 0, 0));
      plan_add(list, port, 0, make_cpl(0, id, CPL_SC, ROOT_ID, tag++, 5, 0));
      plan_add(list, port, 0, make_vendor_msg(ROUTE_ID, ROOT_ID, 0, id, tag++, 0));
      plan_add(list, port, 0, make_vendor_msg(ROUTE_ID, ROOT_ID, 2, id, tag++, 0));
      plan_add(list, port, 0, make_msg(ROUTE_TO_ROOT, MSG_ERR_COR, 0, id, 0, 0, 0, 0));

      // Peer to peer
      plan_add(list, port, peer, make_mem(1'b1, mem_base(peer) + 'h300, 4, 0, 0, id, tag++));
      plan_add(list, port, peer, make_mem(1'b0, pref_base(peer) + 'h300, 4, 0, 0, id, tag++));
      plan_add(list, port, peer, make_cpl(2, id, CPL_SC, endpoint_id(peer), tag++, 0, 0));

    end
  endfunction

  task automatic test_smoke();
    plan_t list[$];
    tx_log_enable = 1'b1;

    // ERR_COR from below passes both bridges only with their SERR# enables
    for (int func = 0; func < NUM_PORTS; func++) cfg_write(func, CFG_BRIDGE_CONTROL, BRIDGE_SERR, 'h4);
    smoke_plan(list);
    run_plan(list);

    // The switch's own functions
    for (int func = 0; func < NUM_PORTS; func++) cfg_link(1'b0, func, 'h000, 0);
    cfg_link(1'b0, 0, 'h008, 0);
    drain();
    check_arrivals("smoke");
  endtask

  // ROUTING: every TLP type and routing mode, with the unsupported cases
  function automatic void routing_root_plan(inout plan_t list[$]);
    /*verilator no_inline_task*/
    int tag;
    tag = 0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      int id;
      id = endpoint_id(port);

      // Address routing into each window
      plan_add(list, 0, -1, make_mem(1'b1, mem_base(port), 1, 0, 0, ROOT_ID, tag++));
      plan_add(list, 0, -1, make_mem(1'b1, mem_limit(port) - 'h3f, 16, 0, 0, ROOT_ID, tag++));
      plan_add(list, 0, -1, make_mem(1'b0, mem_base(port) + 'h1000, 128, 0, 0, ROOT_ID, tag++));
      plan_add(list, 0, -1, make_mem(1'b1, pref_base(port) + 'h10, 20, 4, 0, ROOT_ID, tag++));
      plan_add(list, 0, -1, make_mem(1'b0, pref_limit(port) - 'h7, 2, 0, 0, ROOT_ID, tag++));
      plan_add(list, 0, -1, make_io(1'b1, io_base(port), ROOT_ID, tag++, 'h0000_00a5));
      plan_add(list, 0, -1, make_io(1'b0, io_limit(port) - 3, ROOT_ID, tag++, 0));
      plan_add(list, 0, -1, make_atomic(TYPE_CAS, mem_base(port) + 'h40, 8, 0, ROOT_ID, tag++));
      plan_add(list, 0, -1, make_msg(ROUTE_ADDRESS, MSG_VENDOR1, 1, ROOT_ID, tag++, 0, int'(mem_base(port) + 'h80), 0));

      // Configuration
      plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sec_bus(0), port - 1, 0, 'h018, ROOT_ID, tag++, 'hf, 0));
      plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sec_bus(port), 0, 0, 'h000, ROOT_ID, tag++, 'hf, 0));
      plan_add(list, 0, -1, make_cfg(1'b1, 1'b1, sec_bus(port), 0, 0, 'h104, ROOT_ID, tag++, 'h3, 'h55aa));
      plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sec_bus(port), 1, 0, 'h000, ROOT_ID, tag++, 'hf, 0));
      plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sub_bus(port), 3, 1, 'h040, ROOT_ID, tag++, 'hf, 0));
      plan_add(list, 0, -1, make_cfg(1'b1, 1'b1, sec_bus(port) + 1, 0, 0, 'h010, ROOT_ID, tag++, 'hf, 'hffff_ffff));

      // ID routing
      plan_add(list, 0, -1, make_cpl(1, ROOT_ID, CPL_SC, id, tag++, 0, 0));
      plan_add(list, 0, -1, make_cpl(16, ROOT_ID, CPL_SC, sub_bus(port) << 8 | 'h17, tag++, 1, 0));
      plan_add(list, 0, -1, make_vendor_msg(ROUTE_ID, id | 'h08, 0, ROOT_ID, tag++, 0));
      plan_add(list, 0, -1, make_vendor_msg(ROUTE_ID, sub_bus(port) << 8, 3, ROOT_ID, tag++, 6));
    end

    // Unsupported addresses: slot 0 of each window, outside every window
    plan_add(list, 0, -1, make_mem(1'b0, mem_base(0) + 'h100, 1, 0, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_mem(1'b1, mem_base(0) + 'h100, 4, 0, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_mem(1'b0, UP_MEM, 4, 0, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_mem(1'b1, UP_MEM, 4, 0, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_mem(1'b0, pref_base(0) + 'h40, 4, 0, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_mem(1'b0, UP_PREF, 4, 2, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_io(1'b0, io_base(0) + 'h10, ROOT_ID, tag++, 0));
    plan_add(list, 0, -1, make_io(1'b1, UP_IO, ROOT_ID, tag++, 1));
    plan_add(list, 0, -1, make_atomic(TYPE_FETCH_ADD, UP_MEM, 1, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_mem_lock(mem_base(1), 1, ROOT_ID, tag++));

    // Configuration that decodes to no function or bus
    plan_add(list, 0, -1, make_cfg(1'b0, 1'b0, 0, 0, 0, 'h000, ROOT_ID, tag++, 'hf, 0));
    plan_add(list, 0, -1, make_cfg(1'b0, 1'b0, 0, 0, 2, 'h000, ROOT_ID, tag++, 'hf, 0));
    plan_add(list, 0, -1, make_cfg(1'b0, 1'b0, 0, 6, 0, 'h008, ROOT_ID, tag++, 'hf, 0));
    plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sec_bus(0), NUM_PORTS - 1, 0, 'h000, ROOT_ID, tag++, 'hf, 0));
    plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sec_bus(0), 0, 1, 'h000, ROOT_ID, tag++, 'hf, 0));
    plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, 'hf0, 0, 0, 'h000, ROOT_ID, tag++, 'hf, 0));
    plan_add(list, 0, -1, make_cfg(1'b1, 1'b1, 0, 0, 0, 'h000, ROOT_ID, tag++, 'hf, 0));

    // Completions and messages nobody claims
    plan_add(list, 0, -1, make_cpl(1, ROOT_ID, CPL_SC, 'h0100, tag++, 0, 0));
    plan_add(list, 0, -1, make_cpl(2, ROOT_ID, CPL_SC, 'hf000, tag++, 0, 0));
    plan_add(list, 0, -1, make_vendor_msg(ROUTE_ID, 'h0100, 0, ROOT_ID, tag++, 0));
    plan_add(list, 0, -1, make_vendor_msg(ROUTE_ID, 'hf000, 1, ROOT_ID, tag++, 0));

    // Implicit routing
    plan_add(list, 0, -1, make_vendor_msg(ROUTE_BROADCAST, 0, 2, ROOT_ID, tag++, 0));
    plan_add(list, 0, -1, make_msg(ROUTE_LOCAL, MSG_SLOT_POWER, 1, ROOT_ID, 0, 0, 0, 0));
    plan_add(list, 0, -1, make_vendor_msg(ROUTE_LOCAL, 0, 0, ROOT_ID, tag++, 0));
    plan_add(list, 0, -1, make_msg(ROUTE_TO_ROOT, MSG_ERR_COR, 0, ROOT_ID, 0, 0, 0, 0));
    plan_add(list, 0, -1, make_msg(ROUTE_GATHERED, MSG_PME_TO_ACK, 0, ROOT_ID, 0, 0, 0, 0));

    // Poisoned and malformed
    begin
      tlp_t tlp;
      logic [31:0] word;
      tlp = make_mem(1'b1, mem_base(1) + 'h500, 8, 0, 0, ROOT_ID, tag++);
      set_poisoned(tlp);
      plan_add(list, 0, -1, tlp);
      plan_add(list, 0, -1, make_mem(1'b1, mem_base(1) + 'h1000, MAX_PAYLOAD_DW + 1, 0, 0, ROOT_ID, tag++));
      plan_add(list, 0, -1, make_mem(1'b0, mem_base(1) + 'h1ff0, 8, 0, 0, ROOT_ID, tag++));
      tlp = make_mem(1'b1, mem_base(1) + 'h600, 1, 0, 0, ROOT_ID, tag++);
      word = tlp.dw[1];
      word[7:4] = 4'h3;
      tlp.dw[1] = word;
      plan_add(list, 0, -1, tlp);
      tlp = make_mem(1'b0, mem_base(1) + 'h600, 4, 0, 0, ROOT_ID, tag++);
      word = tlp.dw[1];
      word[3:0] = 4'h0;
      tlp.dw[1] = word;
      plan_add(list, 0, -1, tlp);
      tlp = make_cfg(1'b0, 1'b0, 0, 0, 0, 'h000, ROOT_ID, tag++, 'hf, 0);
      word = tlp.dw[0];
      word[22:20] = 3'd3;
      tlp.dw[0] = word;
      plan_add(list, 0, -1, tlp);
      tlp = make_io(1'b0, io_base(1), ROOT_ID, tag++, 0);
      word = tlp.dw[0];
      word[22:20] = 3'd1;
      tlp.dw[0] = word;
      plan_add(list, 0, -1, tlp);
      plan_add(list, 0, -1, make_msg(ROUTE_LOCAL, MSG_SLOT_POWER, 1, ROOT_ID, 0, 0, 0, 2));

      // Reserved types, with and without data
      tlp = make_mem(1'b0, mem_base(1) + 'h700, 1, 0, 0, ROOT_ID, tag++);
      word = tlp.dw[0];
      word[28:24] = 5'b00011;
      tlp.dw[0] = word;
      plan_add(list, 0, -1, tlp);
      tlp = make_mem(1'b1, mem_base(1) + 'h700, 2, 0, 0, ROOT_ID, tag++);
      word = tlp.dw[0];
      word[28:24] = 5'b00011;
      tlp.dw[0] = word;
      plan_add(list, 0, -1, tlp);
    end
  endfunction

  function automatic void routing_port_plan(inout plan_t list[$], input int port);
    /*verilator no_inline_task*/
    int tag;
    int id;
    int peer;
    tag  = 0;
    id   = endpoint_id(port);
    peer = (port == NUM_PORTS - 1) ? 1 : port + 1;

    // Peer windows, own window, upstream-only windows and the root's space
    plan_add(list, port, -1, make_mem(1'b1, mem_base(peer) + 'h40, 4, 0, 0, id, tag++));
    plan_add(list, port, -1, make_mem(1'b0, pref_base(peer) + 'h40, 4, 0, 0, id, tag++));
    plan_add(list, port, -1, make_io(1'b1, io_base(peer) + 'h40, id, tag++, 7));
    plan_add(list, port, -1, make_mem(1'b0, mem_base(port) + 'h40, 4, 0, 0, id, tag++));
    plan_add(list, port, -1, make_mem(1'b1, pref_base(port) + 'h40, 4, 0, 0, id, tag++));
    plan_add(list, port, -1, make_io(1'b0, io_base(port) + 'h40, id, tag++, 0));
    plan_add(list, port, -1, make_mem(1'b0, mem_base(0) + 'h40, 4, 0, 0, id, tag++));
    plan_add(list, port, -1, make_mem(1'b1, pref_base(0) + 'h40, 4, 0, 0, id, tag++));
    plan_add(list, port, -1, make_io(1'b0, io_base(0) + 'h40, id, tag++, 0));
    plan_add(list, port, -1, make_mem(1'b0, UP_MEM + 'h40, 4, 0, 0, id, tag++));
    plan_add(list, port, -1, make_mem(1'b1, UP_PREF + 'h40, 4, 0, 0, id, tag++));
    plan_add(list, port, -1, make_io(1'b0, UP_IO, id, tag++, 0));
    plan_add(list, port, -1, make_mem_lock(UP_MEM, 1, id, tag++));

    // Configuration from below
    plan_add(list, port, -1, make_cfg(1'b0, 1'b0, 0, 0, 0, 'h000, id, tag++, 'hf, 0));
    plan_add(list, port, -1, make_cfg(1'b1, 1'b1, sec_bus(peer), 0, 0, 'h000, id, tag++, 'hf, 0));

    // Completions and messages by ID
    plan_add(list, port, -1, make_cpl(4, id, CPL_SC, endpoint_id(peer), tag++, 0, 0));
    plan_add(list, port, -1, make_cpl(4, id, CPL_SC, 'h0100, tag++, 0, 0));
    plan_add(list, port, -1, make_cpl(4, id, CPL_SC, id | 'h10, tag++, 0, 0));
    plan_add(list, port, -1, make_cpl(4, id, CPL_SC, ROOT_ID, tag++, 0, 0));
    plan_add(list, port, -1, make_cpl(0, id, CPL_UR, 'hf000, tag++, 0, 0));
    plan_add(list, port, -1, make_vendor_msg(ROUTE_ID, endpoint_id(peer), 1, id, tag++, 0));
    plan_add(list, port, -1, make_vendor_msg(ROUTE_ID, 'h0100, 0, id, tag++, 0));
    plan_add(list, port, -1, make_vendor_msg(ROUTE_ID, id, 0, id, tag++, 0));
    plan_add(list, port, -1, make_vendor_msg(ROUTE_ID, ROOT_ID, 0, id, tag++, 0));

    // Implicit routing
    plan_add(list, port, -1, make_msg(ROUTE_TO_ROOT, MSG_ERR_COR, 0, id, 0, 0, 0, 0));
    plan_add(list, port, -1, make_msg(ROUTE_TO_ROOT, MSG_PM_PME, 0, id, 0, 0, 0, 0));
    plan_add(list, port, -1, make_vendor_msg(ROUTE_LOCAL, 0, 1, id, tag++, 0));
    plan_add(list, port, -1, make_msg(ROUTE_LOCAL, MSG_INTA, 0, id, 0, 0, 0, 0));
    plan_add(list, port, -1, make_msg(ROUTE_GATHERED, MSG_PME_TO_ACK, 0, id, 0, 0, 0, 0));
    plan_add(list, port, -1, make_vendor_msg(ROUTE_BROADCAST, 0, 0, id, tag++, 0));
  endfunction

  // Requests to every port while a register holds it back
  function automatic void routing_blocked_plan(inout plan_t list[$], input int port, input bit port_up);
    /*verilator no_inline_task*/
    int tag;
    int peer;
    tag  = 'h80;
    peer = (port == NUM_PORTS - 1) ? 1 : port + 1;
    plan_add(list, 0, -1, make_mem(1'b0, mem_base(port) + 'h80, 2, 0, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_mem(1'b1, mem_base(port) + 'h80, 2, 0, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_mem(1'b0, pref_base(port) + 'h80, 2, 0, 0, ROOT_ID, tag++));
    plan_add(list, 0, -1, make_io(1'b0, io_base(port) + 'h80, ROOT_ID, tag++, 0));
    plan_add(list, 0, -1, make_cpl(2, ROOT_ID, CPL_SC, endpoint_id(port), tag++, 0, 0));
    plan_add(list, 0, -1, make_vendor_msg(ROUTE_ID, endpoint_id(port), 0, ROOT_ID, tag++, 0));
    plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sec_bus(port), 0, 0, 'h000, ROOT_ID, tag++, 'hf, 0));
    plan_add(list, 0, -1, make_cfg(1'b0, 1'b1, sec_bus(0), port - 1, 0, 'h000, ROOT_ID, tag++, 'hf, 0));
    plan_add(list, peer, -1, make_mem(1'b1, mem_base(port) + 'h80, 2, 0, 0, endpoint_id(peer), tag++));
    plan_add(list, peer, -1, make_mem(1'b0, mem_base(port) + 'h80, 2, 0, 0, endpoint_id(peer), tag++));
    if (port_up) begin
      plan_add(list, port, -1, make_mem(1'b0, UP_MEM, 2, 0, 0, endpoint_id(port), tag++));
      plan_add(list, port, -1, make_mem(1'b1, UP_MEM, 2, 0, 0, endpoint_id(port), tag++));
      plan_add(list, port, -1, make_cpl(2, endpoint_id(port), CPL_SC, ROOT_ID, tag++, 0, 0));
    end
  endfunction

  // Register changes of the routing test, then TLPs that they affect
  function automatic void routing_vc_plan(inout plan_t list[$], input int phase);
    /*verilator no_inline_task*/
    case (phase)
      0: begin
        plan_add(list, 0, -1, make_mem(1'b1, mem_base(1) + 'h900, 4, 5, 0, ROOT_ID, 1));
        plan_add(list, 0, -1, make_mem(1'b1, mem_base(1) + 'h900, 4, 4, 0, ROOT_ID, 2));
        plan_add(list, 1, -1, make_mem(1'b0, UP_MEM + 'h900, 4, 5, 0, endpoint_id(1), 3));
      end
      1: begin
        for (int tc = 0; tc < NUM_TC; tc++) begin
          plan_add(list, 0, 1, make_mem(1'b1, mem_base(1) + 64 * tc, 8, tc, 0, ROOT_ID, tc));
          plan_add(list, 1, 0, make_mem(1'b1, UP_MEM + 64 * tc, 8, tc, 0, endpoint_id(1), tc));
          plan_add(list, NUM_PORTS - 1, 0, make_cpl(8, endpoint_id(NUM_PORTS - 1), CPL_SC, ROOT_ID, tc, tc, 0));
        end
      end
      default: begin
        plan_add(list, 0, -1, make_cfg(1'b1, 1'b0, 'h00, 3, 0, 'h00c, ROOT_ID, CFG_TAG_FIRST - 1, 'h1, 'h10));
        plan_add(list, 0, -1, make_cfg(1'b0, 1'b0, 'h00, 0, 0, 'h000, ROOT_ID, CFG_TAG_FIRST - 2, 'hf, 0));
        plan_add(list, 0, -1, make_mem(1'b0, UP_MEM, 1, 0, 0, ROOT_ID, 9));
        plan_add(list, 1, -1, make_mem(1'b0, mem_base(1), 1, 0, 0, endpoint_id(1), 9));
      end
    endcase
  endfunction

  task automatic test_routing();
    plan_t list[$];
    int last;
    int before_address[7];
    int before_value[7];
    int after_address[7];
    int after_value[7];
    int blocked[7];
    last = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    routing_root_plan(list);
    routing_port_plan(list, 1);
    routing_port_plan(list, last);
    run_plan(list);
    wait_quiet();

    // Upstream memory and I/O enables, a downstream bridge's enables and bus
    // mastering, a link down, and a function in D3hot and back in D0
    before_address = '{
        reg_address(0, CFG_COMMAND),
        reg_address(0, CFG_COMMAND),
        reg_address(1, CFG_COMMAND),
        reg_address(1, CFG_COMMAND),
        -1,
        reg_address(last, REG_PMCSR),
        -1
    };
    before_value = '{
        COMMAND_IO | COMMAND_MASTER,
        COMMAND_MEM | COMMAND_MASTER,
        COMMAND_MASTER,
        COMMAND_IO | COMMAND_MEM,
        0,
        3,
        0
    };
    after_address = '{
        -1,
        reg_address(0, CFG_COMMAND),
        -1,
        reg_address(1, CFG_COMMAND),
        -1,
        reg_address(last, REG_PMCSR),
        -1
    };
    after_value = '{
        0,
        COMMAND_IO | COMMAND_MEM | COMMAND_MASTER,
        0,
        COMMAND_IO | COMMAND_MEM | COMMAND_MASTER,
        0,
        0,
        0
    };
    blocked = '{2, 2, 1, 1, last, last, last};
    for (int step = 0; step < 7; step++) begin
      if (before_address[step] >= 0) apb_write(before_address[step], before_value[step], 'h3);
      if (step == 4) begin
        link_hold_down[last] = 1'b1;
        wait_link(last, LINK_DOWN);
        repeat (20) @(negedge clk);
      end
      list.delete();
      routing_blocked_plan(list, blocked[step], link_up[blocked[step]]);
      run_plan(list);
      wait_quiet();
      if (step == 4) begin
        link_hold_down[last] = 1'b0;
        wait_link(last, LINK_L0);
      end
      if (after_address[step] >= 0) apb_write(after_address[step], after_value[step], 'h3);
    end

    // A TC that is not enabled; the map and enables change only while the switch is empty
    for (int phase = 0; phase < 3; phase++) begin
      case (phase)
        0: apb_write(reg_address(0, REG_VC_MAP), {16'h0, 8'hdf, 8'(tc_vc1)}, 'h3);
        1: begin
          apb_write(reg_address(0, REG_VC_MAP), {16'h0, 8'hff, 8'(tc_vc1)}, 'h3);
          vc1_enable = '0;
          apb_write(reg_address(0, REG_VC1_ENABLE), 0);
        end
        default: ;
      endcase
      list.delete();
      routing_vc_plan(list, phase);
      run_plan(list);
      wait_quiet();
      if (phase == 1) begin
        list.delete();
        vc1_enable = '1;
        tc_vc1 = 8'h0e;
        apb_write(reg_address(0, REG_VC1_ENABLE), 32'(vc1_enable));
        apb_write(reg_address(0, REG_VC_MAP), {16'h0, 8'hff, 8'(tc_vc1)}, 'h3);
        routing_vc_plan(list, phase);
        run_plan(list);
        wait_quiet();
      end
    end
    check_arrivals("routing");
  endtask

  // RANDOM: every port, random mix, back-pressure and nullify
  // An int index of a per-port array leaves its upper bits unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void random_partner(input int port);
    rx_gap_pct[port] = rnd_range(TEST_STREAM, 0, 30);
    rx_nullify_pct[port] = 2;
    tx_ready_pct[port] = rnd_range(TEST_STREAM, 40, 100);
    credit_loop[port] = rnd_range(TEST_STREAM, 50, 900);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      partner_credit[port][vc][FC_PH]   = rnd_range(TEST_STREAM, 2, 64);
      partner_credit[port][vc][FC_PD]   = rnd_range(TEST_STREAM, 32, 1024);
      partner_credit[port][vc][FC_NPH]  = rnd_range(TEST_STREAM, 1, 32);
      partner_credit[port][vc][FC_NPD]  = rnd_range(TEST_STREAM, 4, 64);
      partner_credit[port][vc][FC_CPLH] = rnd_range(TEST_STREAM, 1, 64);
      partner_credit[port][vc][FC_CPLD] = rnd_range(TEST_STREAM, 32, 1024);
      for (int kind = 0; kind < NUM_FC_TYPES; kind++) partner_infinite[port][vc][kind] = rnd_pct(TEST_STREAM, 15);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic apb_reader();
    while (!traffic_stop) begin
      repeat (rnd_range(TEST_STREAM, 100, 600)) @(negedge clk);
      apb_read(reg_address(rnd_range(TEST_STREAM, 0, NUM_PORTS - 1), CFG_BUS));
    end
  endtask

  task automatic test_random();
    int count;
    count = (tlps_per_port > 0) ? tlps_per_port : 400;
    traffic_stop = 1'b0;
    fork
      apb_reader();
    join_none
    traffic(MIX_RANDOM, count, 6);
    traffic_stop = 1'b1;
  endtask

  // POSTED PASS: posted writes pass requests and completions starved of credit
  task automatic test_posted_pass();
    int port;
    int writes;
    int previous;
    longint base;
    tlp_t read_blocked;
    tlp_t cpl_free;
    tlp_t cpl_blocked;
    tlp_t write_list[$];
    port = 1;
    writes = 300;
    tx_log_enable = 1'b1;
    base = tx_good[port];

    // The first read takes the only NPH credit and the second starves; a
    // completion behind it takes the only CplH credit and the next starves.
    send_expect(0, port, make_mem(1'b0, mem_base(port), 4, 0, 0, ROOT_ID, 1));
    read_blocked = make_mem(1'b0, mem_base(port) + 'h40, 4, 0, 0, ROOT_ID, 2);
    send(0, read_blocked);
    cpl_free = make_cpl(4, ROOT_ID, CPL_SC, endpoint_id(port), 3, 0, 0);
    send_expect(0, port, cpl_free);
    cpl_blocked = make_cpl(4, ROOT_ID, CPL_SC, endpoint_id(port), 4, 0, 0);
    send(0, cpl_blocked);
    for (int index = 0; index < writes; index++) begin
      tlp_t write;
      write = make_mem(1'b1, mem_base(port) + 64 * index + 'h10000, 16, 0, 0, ROOT_ID, 0);
      send_expect(0, port, write);
      write_list.push_back(write);
    end
    wait_good(port, base + 2 + longint'(writes), 40000, "posted writes passing a starved read and completion");
    repeat (200) @(negedge clk);
    if (arrival(port, read_blocked) >= 0) tb_error("a read left without an NPH credit");
    if (arrival(port, cpl_blocked) >= 0) tb_error("a completion left without a CplH credit");
    previous = -1;
    foreach (write_list[index]) begin
      int position;
      position = arrival(port, write_list[index]);
      if (position < 0) tb_error($sformatf("posted write %0d did not leave", index));
      else if (position <= previous) tb_error($sformatf("posted write %0d left out of order", index));
      previous = position;
    end
    check_arrivals("posted pass");

    // The credits come back and both must leave
    partner_grant[port][0][FC_NPH] += 1;
    wait_good(port, base + 3 + longint'(writes), 2000, "starved read after its credit returned");
    partner_grant[port][0][FC_CPLH] += 1;
    wait_good(port, base + 4 + longint'(writes), 2000, "starved completion after its credit returned");
    expect_arrival(port, read_blocked, "starved read");
    expect_arrival(port, cpl_blocked, "starved completion");
  endtask

  // WINDOW REWRITE: windows and bus ranges change with TLPs to them in flight
  localparam longint unsigned MOVING = 64'h8180_0000;

  task automatic rewrite_traffic(input int source);
    int tag;
    int id;
    tag = 0;
    id  = endpoint_id(source);
    while (!traffic_stop) begin
      @(negedge clk);
      while (rx_queue[source].size() < 3) begin
        longint unsigned address;
        int length;
        int unsigned draw;
        length = rnd_range(source, 1, 16);
        draw = rnd(source) % 32'h7f_0000;
        address = (rnd_pct(source, 70) ? MOVING : mem_base(1)) + (longint'(draw) & ~64'h3f);
        case (rnd_range(
            source, 0, 3
        ))
          0: send(source, make_mem(1'b1, address, length, 0, 0, id, tag));
          1: send(source, make_mem(1'b0, address, length, 0, 0, id, tag));
          2: send(source, make_cpl(length, id, CPL_SC, (rnd_range(source, sec_bus(1), sub_bus(1)) << 8), tag, 0, 0));
          default: send(source, make_mem(1'b1, mem_base(2) + (address & 64'hff_ffc0), length, 0, 0, id, tag));
        endcase
        tag = (tag + 1) % CFG_TAG_FIRST;
      end
    end
  endtask

  task automatic test_window_rewrite();
    int peer;
    peer = NUM_PORTS - 1;
    traffic_stop = 1'b0;
    fork
      rewrite_traffic(0);
      rewrite_traffic(peer);
    join_none
    repeat (800) @(negedge clk);

    // From the link: port 1 gives up the top half of its window, then port 2 takes it
    cfg_link(1'b1, 1, CFG_MEM, {12'h817, 4'h0, 12'h810, 4'h0});
    repeat (600) @(negedge clk);
    cfg_link(1'b1, 2, CFG_MEM, {12'h82f, 4'h0, 12'h818, 4'h0});
    repeat (600) @(negedge clk);

    // From APB: back again
    apb_write(reg_address(2, CFG_MEM), mem_value(2));
    repeat (600) @(negedge clk);
    apb_write(reg_address(1, CFG_MEM), mem_value(1));
    repeat (600) @(negedge clk);

    // Bus range of port 1 shrinks and grows under completions to it
    cfg_link(1'b1, 1, CFG_BUS, {8'h0, 8'(sec_bus(1) + 7), 8'(sec_bus(1)), 8'(sec_bus(0))}, 'h7);
    repeat (600) @(negedge clk);
    apb_write(reg_address(1, CFG_BUS), bus_value(1), 'h7);
    repeat (600) @(negedge clk);
    traffic_stop = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // NULLIFY: before and after cut-through, and a replay on the same credits
  task automatic replay_case(input int source, input int dest, input int blocked, input int vc_tc);
    int pd;
    int fill;
    int size;
    int tc_vc;
    longint base;
    tc_vc = link_vc(source, vc_tc);
    pd = advertised(tc_vc, int'(FC_PD));
    fill = (pd - 1) / 32;
    size = 4 * (pd - 32 * fill);
    for (int index = 0; index < fill; index++) begin
      send(source, make_mem(1'b1, mem_base(blocked) + 'h1000 * index, 128, vc_tc, 0, endpoint_id(source), index));
    end
    base = tx_good[dest];
    rx_gap_pct[source] = 70;
    for (int round = 0; round < 8; round++) begin
      tlp_t first;
      tlp_t replay;
      first = make_mem(1'b1, mem_base(dest) + 'h2000 + 'h200 * round, size, vc_tc, 0, endpoint_id(source), round);
      first.nullify = 1'b1;
      send(source, first);
      replay = make_mem(1'b1, mem_base(dest) + 'h2000 + 'h200 * round, size, vc_tc, 0, endpoint_id(source), round);
      send_expect(source, dest, replay);
    end
    wait_good(dest, base + 8, 20000, "TLPs replayed on the credits of nullified ones");
    check_arrivals("replayed TLP");
    rx_gap_pct[source] = 0;
    partner_grant[blocked][tc_vc][FC_PH] += fill;
    partner_grant[blocked][tc_vc][FC_PD] += 32 * fill;
    wait_quiet();
  endtask

  task automatic test_nullify();
    int   source;
    int   dest;
    int   blocked;
    tlp_t nullified[$];
    source = 1;
    dest = 2;
    blocked = NUM_PORTS - 1;
    tx_log_enable = 1'b1;

    // Short TLPs, whose eop arrives before anything can leave
    for (int index = 0; index < 40; index++) begin
      tlp_t tlp;
      case (index % 4)
        0: tlp = make_mem(1'b1, mem_base(dest) + 16 * index, 2, 0, 0, endpoint_id(source), index);
        1: tlp = make_mem(1'b0, UP_MEM + 16 * index, 2, 0, 0, endpoint_id(source), index);
        2: tlp = make_cpl(1, endpoint_id(source), CPL_SC, ROOT_ID, index, 0, 0);
        default: tlp = make_vendor_msg(ROUTE_ID, endpoint_id(dest), 0, endpoint_id(source), index, 7);
      endcase
      if (index % 3 != 0) begin
        tlp.nullify = 1'b1;
        nullified.push_back(tlp);
        send(source, tlp);
      end else send_expect(source, (index % 4 == 1 || index % 4 == 2) ? 0 : dest, tlp);
    end
    wait_quiet();

    // Long TLPs to an egress without credit, so none has started
    for (int index = 0; index < 6; index++) begin
      tlp_t tlp;
      tlp = make_mem(1'b1, mem_base(blocked) + 'h1000 * index, 128, 0, 0, endpoint_id(source), index);
      if (index % 2 == 0) begin
        tlp.nullify = 1'b1;
        nullified.push_back(tlp);
        send(source, tlp);
      end else send_expect(source, blocked, tlp);
    end
    repeat (400) @(negedge clk);
    partner_grant[blocked][0][FC_PH] += 3;
    partner_grant[blocked][0][FC_PD] += 3 * 32;
    wait_quiet();

    // Long TLPs from a slow ingress to an idle egress, nullified after cut-through
    rx_gap_pct[source] = 70;
    for (int index = 0; index < 10; index++) begin
      tlp_t tlp;
      if (index < 8)
        tlp = make_mem(1'b1, mem_base(dest) + 'h10000 + 'h1000 * index, 128, 0, 0, endpoint_id(source), index);
      else tlp = make_cpl(128, endpoint_id(source), CPL_SC, ROOT_ID, index, 0, 0);
      if (index % 2 == 1) begin
        tlp.nullify = 1'b1;
        nullified.push_back(tlp);
        send(source, tlp);
      end else send_expect(source, (index < 8) ? dest : 0, tlp);
    end
    wait_quiet();
    rx_gap_pct[source] = 0;
    check_arrivals("good TLP between nullified ones");
    foreach (nullified[index]) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (arrival(port, nullified[index]) >= 0)
          tb_error($sformatf("nullified TLP left as good data at port %0d: %s", port, tlp_text(nullified[index])));
      end
    end

    // Replays on the credits of a nullified cut-through TLP, with the buffer
    // otherwise full of TLPs to an egress without credit, on each VC
    replay_case(source, dest, blocked, 0);
    replay_case(source, dest, blocked, 7);
  endtask

  // LENGTH ERROR: early and late eop, before and after cut-through
  function automatic tlp_t resize(input tlp_t tlp, input int delta);
    tlp_t result;
    result = tlp;
    result.ndw = expected_dw(tlp) + delta;
    for (int index = expected_dw(tlp); index < result.ndw; index++) result.dw[index] = 32'h1e57_0000 | index;
    return result;
  endfunction

  function automatic void length_plan(inout plan_t list[$], input int source, input int dest, input bit cut_through);
    /*verilator no_inline_task*/
    int id;
    int tag;
    id  = endpoint_id(source);
    tag = cut_through ? 64 : 0;
    if (!cut_through) begin
      plan_add(list, source, -1, resize(make_mem(1'b1, mem_base(dest) + 'h100, 8, 0, 0, id, tag++), -2));
      plan_add(list, source, dest, make_mem(1'b1, mem_base(dest) + 'h100, 8, 0, 0, id, tag++));
      plan_add(list, source, -1, resize(make_mem(1'b1, mem_base(dest) + 'h200, 4, 0, 0, id, tag++), -4));
      plan_add(list, source, -1, resize(make_mem(1'b1, mem_base(dest) + 'h300, 2, 0, 0, id, tag++), 1));
      plan_add(list, source, dest, make_mem(1'b1, mem_base(dest) + 'h300, 2, 0, 0, id, tag++));
      plan_add(list, source, -1, resize(make_mem(1'b1, mem_base(dest) + 'h400, 4, 3, 0, id, tag++), 2 * BEAT_DW));
      plan_add(list, source, -1, resize(make_mem(1'b0, mem_base(dest) + 'h500, 4, 0, 0, id, tag++), 1));
      plan_add(list, source, -1, resize(make_cpl(16, id, CPL_SC, endpoint_id(dest), tag++, 0, 0), 5));
      plan_add(list, source, -1, resize(make_cpl(32, id, CPL_SC, endpoint_id(dest), tag++, 0, 0), -1));
      plan_add(list, source, dest, make_cpl(32, id, CPL_SC, endpoint_id(dest), tag++, 0, 0));
      begin
        tlp_t tlp;
        tlp = make_mem(1'b1, mem_base(dest) + 'h600, 8, 0, 0, id, tag++);
        finish_tlp(tlp, 1'b1);
        plan_add(list, source, -1, resize(tlp, -1));
        plan_add(list, source, dest, tlp);
      end
      plan_add(list, source, -1, resize(make_mem(1'b1, mem_base(dest) + 'h700, 128, 0, 0, id, tag++), -64));
      plan_add(list, source, dest, make_mem(1'b0, mem_base(dest) + 'h700, 1, 0, 0, id, tag++));
    end else begin
      plan_add(list, source, -1, resize(make_mem(1'b1, mem_base(dest) + 'h1000, 128, 0, 0, id, tag++), -40));
      plan_add(list, source, dest, make_mem(1'b1, mem_base(dest) + 'h1000, 16, 0, 0, id, tag++));
      plan_add(list, source, -1, resize(make_mem(1'b1, mem_base(dest) + 'h2000, 32, 0, 0, id, tag++), 60));
      plan_add(list, source, dest, make_mem(1'b1, mem_base(dest) + 'h2000, 32, 0, 0, id, tag++));
      plan_add(list, source, -1, resize(make_cpl(128, id, CPL_SC, endpoint_id(dest), tag++, 0, 0), -1));
      plan_add(list, source, -1, resize(make_mem(1'b1, mem_base(dest) + 'h3000, 128, 6, 0, id, tag++), 3 * BEAT_DW));
      plan_add(list, source, dest, make_cpl(128, id, CPL_SC, endpoint_id(dest), tag++, 0, 0));
    end
  endfunction

  task automatic test_length_error();
    plan_t list[$];
    int last;
    last = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      bit slow;
      slow = pass == 1;
      rx_gap_pct[1] = slow ? 70 : 0;
      rx_gap_pct[last] = slow ? 70 : 0;
      list.delete();
      length_plan(list, 1, 2, slow);
      length_plan(list, last, 1, slow);
      run_plan(list);
      wait_quiet();
    end
    check_arrivals("good TLP after a length error");
  endtask

  // HEADER FLOOD: header-only TLPs one a cycle into a full buffer
  function automatic tlp_t header_only(input int source, input int dest, input int kind, input int tag, input int tc);
    case (kind % 3)
      0:
      return make_mem(
          1'b0, (dest == 0) ? UP_MEM + 4 * tag : mem_base(dest) + 4 * tag, 1, tc, 0, endpoint_id(source), tag
      );
      1: return make_vendor_msg(ROUTE_ID, endpoint_id(dest), 0, endpoint_id(source), tag, tc);
      default: return make_cpl(0, endpoint_id(source), CPL_SC, (dest == 0) ? ROOT_ID : endpoint_id(dest), tag, tc, 0);
    endcase
  endfunction

  task automatic test_header_flood();
    int pd;
    longint base;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_pace[port] = 1'b0;
      tx_pace[port] = 1'b0;
    end

    // Every header credit of port 0 towards a blocked egress
    tx_ready_pct[1] = 0;
    for (int index = 0; index < 90; index++) send(0, header_only(0, 1, index, index, 0));
    repeat (300) @(negedge clk);
    if (rx_queue[0].size() == 0) tb_error("header flood: the switch took more header-only TLPs than it advertised");
    tx_ready_pct[1] = 100;
    wait_quiet();

    // Data store of port 1 full of writes to an egress without credit, headers to a free one
    pd = advertised(0, int'(FC_PD));
    for (int index = 0; index < pd / 32; index++) begin
      send(1, make_mem(1'b1, mem_base(2) + 'h1000 * index, 128, 0, 0, endpoint_id(1), index));
    end
    if (pd % 32 != 0) send(1, make_mem(1'b1, mem_base(2) + 'h40000, 4 * (pd % 32), 0, 0, endpoint_id(1), 99));
    repeat (100) @(negedge clk);
    base = tx_good[0];
    for (int index = 0; index < 200; index++) send(1, header_only(1, 0, index, index, 0));
    wait_good(0, base + 200, 4000, "header-only TLPs past a full data store");
    partner_grant[2][0][FC_PH] += pd / 32 + 1;
    partner_grant[2][0][FC_PD] += pd;
    wait_quiet();

    // VC1, whose header credits are few
    tx_ready_pct[1] = 0;
    for (int index = 0; index < 30; index++) send(0, header_only(0, 1, index, index, 7));
    for (int index = 0; index < 30; index++) send(2, header_only(2, 1, index, index, 6));
    repeat (300) @(negedge clk);
    tx_ready_pct[1] = 100;
    wait_quiet();

    // Rate of each class into egress 1, whose partner gives unlimited header credit
    for (int kind = 0; kind < 3; kind++) flood_rate(1, kind, 3000);
  endtask

  // FLOOD RATE
  // Every other port sends header-only TLPs of one class to the egress. While the switch
  // holds at least FLOOD_LOADED of them, every cycle after the first FLOOD_SETTLE such
  // cycles must end one at the egress's pins. The threshold covers the receive pipeline
  // of every source, so the rest are queued.
  localparam int FLOOD_LOADED = 8 * NUM_PORTS;
  localparam int FLOOD_SETTLE = 16;

  task automatic flood_feed(input int source, input int egress, input int kind);
    int count;
    count = 0;
    traffic_streams++;
    while (!traffic_stop) begin
      @(negedge clk);
      while (rx_queue[source].size() < 4) begin
        tlp_t tlp;
        tlp = header_only(source, egress, kind, count % CFG_TAG_FIRST, 0);
        if (kind == 0) tlp.dw[2] = int'(mem_base(egress)) + 'h10_0000 + 4 * (count % 'h4_0000);
        send(source, tlp);
        count++;
      end
    end
    traffic_streams--;
  endtask

  // An int index of a per-port array leaves its upper bits unread
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic longint taken_by_others(input int egress);
    longint total;
    total = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != egress) total += rx_tlps[port];
    end
    return total;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic flood_rate(input int egress, input int kind, input int window);
    string name;
    longint taken_base;
    longint left_base;
    longint left_start;
    longint left_before;
    longint measured;
    longint missed;
    longint first_miss;
    int loaded_run;
    int longest_gap;
    int gap;
    longint backlog_max;
    longint backlog_sum;
    backlog_max = 0;
    backlog_sum = 0;
    name = (kind == 0) ? "NP" : (kind == 1) ? "P" : "Cpl";
    // The switch is empty here, so the counts from now give what it holds for the egress
    taken_base = taken_by_others(egress);
    left_base = tx_tlps[egress];
    traffic_stop = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == egress) continue;
      fork
        automatic int source = port;
        flood_feed(source, egress, kind);
      join_none
    end
    repeat (300) @(negedge clk);
    left_start = tx_tlps[egress];
    left_before = left_start;
    measured = 0;
    missed = 0;
    first_miss = -1;
    loaded_run = 0;
    longest_gap = 0;
    gap = 0;
    repeat (window) begin
      longint backlog;
      bit loaded;
      backlog = taken_by_others(egress) - taken_base - (tx_tlps[egress] - left_base);
      loaded = backlog >= longint'(FLOOD_LOADED);
      if (backlog > backlog_max) backlog_max = backlog;
      backlog_sum += backlog;
      @(negedge clk);
      loaded_run = loaded ? loaded_run + 1 : 0;
      if (tx_tlps[egress] != left_before) gap = 0;
      else gap++;
      if (gap > longest_gap) longest_gap = gap;
      if (loaded_run > FLOOD_SETTLE) begin
        measured++;
        if (tx_tlps[egress] == left_before) begin
          missed++;
          if (first_miss < 0) first_miss = cycle;
        end
      end
      left_before = tx_tlps[egress];
    end
    stop_traffic();
    $display("RESULT header_flood_rate=%0.3f TLPs a cycle class=%s egress=%0d over %0d cycles", real'(
             left_before - left_start) / real'(window), name, egress, window);
    $display("STAT header_flood %s: %0d cycles with a loaded queue, %0d without a TLP, longest gap %0d cycles", name,
             measured, missed, longest_gap);
    $display("STAT header_flood %s: TLPs held for the egress, at most %0d, %0.1f on average", name, backlog_max,
             real'(backlog_sum) / real'(window));
    if (2 * measured < longint'(window)) begin
      tb_error($sformatf("header flood %s: the queue for egress %0d was loaded in %0d of %0d cycles", name, egress,
                         measured, window));
    end
    if (missed != 0) begin
      tb_error($sformatf(
               "header flood %s: egress %0d took no TLP in %0d of %0d cycles with credit and a loaded queue, first %0d",
               name, egress, missed, measured, first_miss));
    end
    wait_quiet();
  endtask

  // CREDIT RACE: two ingresses, or two back-to-back grants, for the last credit of an egress
  task automatic expect_exactly(input int port, input longint target, input string what);
    repeat (400) @(negedge clk);
    if (tx_good[port] != target) begin
      tb_error($sformatf("%s: %0d TLPs left at port %0d, expected %0d", what, tx_good[port], port, target));
    end
  endtask

  task automatic test_credit_race();
    int egress;
    int first;
    int second;
    longint base;
    egress = NUM_PORTS - 1;
    first = 1;
    second = 2;
    tx_log_enable = 1'b1;
    base = tx_good[egress];

    // Two writes, one PH credit
    send(first, make_mem(1'b1, mem_base(egress), 1, 0, 0, endpoint_id(first), 1));
    send(second, make_mem(1'b1, mem_base(egress) + 'h40, 1, 0, 0, endpoint_id(second), 1));
    expect_exactly(egress, base + 1, "two writes racing for one PH credit");
    partner_grant[egress][0][FC_PH] += 1;
    partner_grant[egress][0][FC_PD] += 1;
    expect_exactly(egress, base + 2, "the losing write after one more PH credit");

    // Two reads back to back from one ingress, one NPH credit
    send(first, make_mem(1'b0, mem_base(egress) + 'h80, 4, 0, 0, endpoint_id(first), 2));
    send(first, make_mem(1'b0, mem_base(egress) + 'hc0, 4, 0, 0, endpoint_id(first), 3));
    expect_exactly(egress, base + 3, "two reads granted back to back for one NPH credit");
    partner_grant[egress][0][FC_NPH] += 1;
    expect_exactly(egress, base + 4, "the second read after one more NPH credit");

    // Two reads from two ingresses, no NPH credit, then one credit at a time
    send(first, make_mem(1'b0, mem_base(egress) + 'h100, 4, 0, 0, endpoint_id(first), 4));
    send(second, make_mem(1'b0, mem_base(egress) + 'h140, 4, 0, 0, endpoint_id(second), 4));
    expect_exactly(egress, base + 4, "reads without any NPH credit");
    partner_grant[egress][0][FC_NPH] += 1;
    expect_exactly(egress, base + 5, "two reads racing for one NPH credit");
    partner_grant[egress][0][FC_NPH] += 1;
    expect_exactly(egress, base + 6, "the losing read after one more NPH credit");

    // Two 512-byte writes, data credits for one
    partner_grant[egress][0][FC_PH] += 2;
    partner_grant[egress][0][FC_PD] += 32;
    send(first, make_mem(1'b1, mem_base(egress) + 'h1000, 128, 0, 0, endpoint_id(first), 5));
    send(second, make_mem(1'b1, mem_base(egress) + 'h2000, 128, 0, 0, endpoint_id(second), 5));
    expect_exactly(egress, base + 7, "two 512-byte writes racing for 32 PD credits");
    partner_grant[egress][0][FC_PD] += 32;
    expect_exactly(egress, base + 8, "the losing write after 32 more PD credits");

    // Two completions, one CplH credit
    send(first, make_cpl(1, endpoint_id(first), CPL_SC, endpoint_id(egress), 6, 0, 0));
    send(second, make_cpl(1, endpoint_id(second), CPL_SC, endpoint_id(egress), 6, 0, 0));
    expect_exactly(egress, base + 9, "two completions racing for one CplH credit");
    partner_grant[egress][0][FC_CPLH] += 1;
    partner_grant[egress][0][FC_CPLD] += 1;
    expect_exactly(egress, base + 10, "the losing completion after one more CplH credit");

    // VC1: two reads on TC7, one NPH credit
    send(first, make_mem(1'b0, mem_base(egress) + 'h180, 4, 7, 0, endpoint_id(first), 7));
    send(second, make_mem(1'b0, mem_base(egress) + 'h1c0, 4, 7, 0, endpoint_id(second), 7));
    expect_exactly(egress, base + 11, "two VC1 reads racing for one NPH credit");
    partner_grant[egress][1][FC_NPH] += 1;
    expect_exactly(egress, base + 12, "the losing VC1 read after one more NPH credit");
  endtask

  // BROADCAST: a broadcast message between posted writes to each downstream port
  task automatic broadcast_round(input int round, input int blocked, input int down);
    tlp_t first[NUM_PORTS];
    tlp_t last[NUM_PORTS];
    tlp_t message;
    for (int port = 1; port < NUM_PORTS; port++) begin
      first[port] = make_mem(1'b1, mem_base(port) + 'h100 * round, 16, 0, 0, ROOT_ID, round);
      send(0, first[port]);
    end
    message = make_vendor_msg(ROUTE_BROADCAST, 0, 2, ROOT_ID, round, 0);
    send(0, message);
    if (round == 2) send(0, make_msg(ROUTE_BROADCAST, MSG_PME_TURN_OFF, 0, ROOT_ID, 0, 0, 0, 0));
    for (int port = 1; port < NUM_PORTS; port++) begin
      last[port] = make_mem(1'b1, mem_base(port) + 'h100 * round + 'h40, 8, 0, 0, ROOT_ID, round);
      send(0, last[port]);
    end
    if (blocked != 0) begin
      repeat (600) @(negedge clk);
      tx_ready_pct[blocked] = 100;
    end
    wait_quiet();
    for (int port = 1; port < NUM_PORTS; port++) begin
      int index_first;
      int index_message;
      int index_last;
      if (port == down) continue;
      index_first = arrival(port, first[port]);
      index_message = arrival(port, message);
      index_last = arrival(port, last[port]);
      if (index_first < 0 || index_message < 0 || index_last < 0) begin
        tb_error($sformatf(
                 "broadcast round %0d, port %0d: missing (write %0d, message %0d, write %0d)",
                 round,
                 port,
                 index_first,
                 index_message,
                 index_last
                 ));
      end else if (!(index_first < index_message && index_message < index_last)) begin
        tb_error($sformatf(
                 "broadcast round %0d, port %0d: order write %0d, message %0d, write %0d",
                 round,
                 port,
                 index_first,
                 index_message,
                 index_last
                 ));
      end
    end
  endtask

  task automatic test_broadcast();
    int last;
    last = NUM_PORTS - 1;
    tx_log_enable = 1'b1;
    for (int round = 0; round < 5; round++) begin
      if (round == 1) tx_ready_pct[2] = 0;
      if (round == 3) begin
        link_hold_down[last] = 1'b1;
        wait_link(last, LINK_DOWN);
        repeat (20) @(negedge clk);
      end
      broadcast_round(round, (round == 1) ? 2 : 0, (round == 3) ? last : 0);
      if (round == 3) begin
        link_hold_down[last] = 1'b0;
        wait_link(last, LINK_L0);
      end
    end
  endtask

  // VC1 BROADCAST: a broadcast of TC4 between posted writes of TC5 and TC6, all on
  // VC1, to each downstream port, with one egress held back so that the copies wait
  task automatic bcast_vc1_round(input int round, input int blocked);
    tlp_t first[NUM_PORTS];
    tlp_t last[NUM_PORTS];
    tlp_t message;
    for (int port = 1; port < NUM_PORTS; port++) begin
      first[port] = make_mem(1'b1, mem_base(port) + 'h800 + 'h100 * round, 16, 5, 0, ROOT_ID, round);
      send(0, first[port]);
    end
    message = make_vendor_msg(ROUTE_BROADCAST, 0, 2, ROOT_ID, round, 4);
    send(0, message);
    for (int port = 1; port < NUM_PORTS; port++) begin
      last[port] = make_mem(1'b1, mem_base(port) + 'h840 + 'h100 * round, 8, 6, 0, ROOT_ID, round);
      send(0, last[port]);
    end
    if (blocked != 0) begin
      repeat (600) @(negedge clk);
      tx_ready_pct[blocked] = 100;
    end
    wait_quiet();
    for (int port = 1; port < NUM_PORTS; port++) begin
      int index_first;
      int index_message;
      int index_last;
      index_first = arrival(port, first[port]);
      index_message = arrival(port, message);
      index_last = arrival(port, last[port]);
      if (index_first < 0 || index_message < 0 || index_last < 0) begin
        tb_error($sformatf(
                 "VC1 broadcast round %0d, port %0d: missing (write %0d, message %0d, write %0d)",
                 round,
                 port,
                 index_first,
                 index_message,
                 index_last
                 ));
      end else if (!(index_first < index_message && index_message < index_last)) begin
        tb_error($sformatf(
                 "VC1 broadcast round %0d, port %0d: order write %0d, message %0d, write %0d",
                 round,
                 port,
                 index_first,
                 index_message,
                 index_last
                 ));
      end
    end
  endtask

  task automatic test_bcast_vc1();
    int blocked;
    tx_log_enable = 1'b1;
    for (int round = 0; round < 4; round++) begin
      blocked = (round == 1) ? 1 : (round == 3) ? NUM_PORTS - 1 : 0;
      if (blocked != 0) tx_ready_pct[blocked] = 0;
      bcast_vc1_round(round, blocked);
    end
  endtask

  // RESETS: core reset, each link down alone and a hot reset, in mid-traffic
  function automatic void preload_first_beat(input int port);
    if (port == 0) rx_queue[0].push_front(cfg_request(1'b0, 0, 'h000, 0, 'hf));
    else rx_queue[port].push_front(make_mem(1'b0, UP_MEM, 1, 0, 0, endpoint_id(port), 0));
  endfunction

  // The slice takes beats from the cycle after link_state leaves 0. The port is reported
  // up, and rx_fc_valid rises, 10 cycles after link_state leaves 0 when the switch holds
  // nothing for it (idle), and later otherwise. The partner's first beat, offered in the
  // first cycle of rx_fc_valid, is taken in it.
  localparam longint REPORT_CYCLES = 10;

  task automatic check_first_beat(input int port, input string what, input bit idle = 1'b1);
    longint back;
    repeat (4) @(negedge clk);
    back = link_return[port];
    if (pm_slice_up[port] != back + 1) begin
      tb_error($sformatf(
               "%s: port %0d link_state left 0 in cycle %0d, rx_ready rose in cycle %0d", what, port, back,
               pm_slice_up[port]));
    end
    if (idle ? first_up_cycle[port] != back + REPORT_CYCLES : first_up_cycle[port] < back + REPORT_CYCLES) begin
      tb_error($sformatf(
               "%s: port %0d link_state left 0 in cycle %0d, rx_fc_valid rose in cycle %0d, %s", what, port, back,
               first_up_cycle[port], idle ? "with nothing held for the port" : "in mid-traffic"));
    end
    if (rx_first_sop[port] != first_up_cycle[port]) begin
      tb_error($sformatf(
               "%s: port %0d reported up in cycle %0d, its first beat taken in cycle %0d",
               what,
               port,
               first_up_cycle[port],
               rx_first_sop[port]
               ));
    end
  endtask

  task automatic stop_traffic();
    traffic_stop = 1'b1;
    while (traffic_streams != 0) @(negedge clk);
    traffic_stop = 1'b0;
  endtask

  task automatic start_traffic();
    fork
      traffic(MIX_RANDOM, 0, 4);
    join_none
  endtask

  task automatic test_resets();
    bit [NUM_PORTS-1:0] requested;
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_gap_pct[port]   = 10;
      tx_ready_pct[port] = 80;
    end
    traffic_stop = 1'b0;
    start_traffic();
    repeat (2000) @(negedge clk);

    // Core reset, an APB read in its first cycle and a beat in each slice's first cycle
    note_phase("core reset");
    stop_traffic();
    core_reset(12, 1'b1);
    for (int port = 0; port < NUM_PORTS; port++) preload_first_beat(port);
    wait_links_up();
    for (int port = 0; port < NUM_PORTS; port++) check_first_beat(port, "core reset");
    configure();
    start_traffic();
    repeat (2000) @(negedge clk);

    // Each downstream link down alone
    for (int port = 1; port < NUM_PORTS; port++) begin
      note_phase($sformatf("link of port %0d down", port));
      link_hold_down[port] = 1'b1;
      wait_link(port, LINK_DOWN);
      repeat (rnd_range(TEST_STREAM, 50, 300)) @(negedge clk);
      preload_first_beat(port);
      link_hold_down[port] = 1'b0;
      wait_link(port, LINK_L0);
      check_first_beat(port, "link down", 1'b0);
      repeat (1000) @(negedge clk);
    end

    // Upstream link down, a hot reset of the switch
    note_phase("upstream link down");
    stop_traffic();
    link_hold_down[0] = 1'b1;
    wait_link(0, LINK_DOWN);
    requested = '0;
    repeat (16) begin
      @(negedge clk);
      requested |= link_rst_req;
    end
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (!requested[port]) tb_error($sformatf("hot reset: no link_rst_req on port %0d", port));
    end
    while (rx_fc_valid != '0) @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) rx_queue[port].delete();
    apb_read(reg_address(0, CFG_BUS));
    apb_read(reg_address(1, CFG_MEM));
    repeat (100) @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) preload_first_beat(port);
    link_hold_down[0] = 1'b0;
    wait_links_up();
    for (int port = 0; port < NUM_PORTS; port++) check_first_beat(port, "hot reset");
    configure();
    start_traffic();
    repeat (1500) @(negedge clk);

    // Secondary Bus Reset of port 1
    note_phase("secondary bus reset of port 1");
    apb_write(reg_address(1, CFG_BRIDGE_CONTROL), BRIDGE_SBR);
    repeat (16) @(negedge clk);
    for (int count = 0; count < 200; count++) begin
      if (link_rst_req[1] !== 1'b1) begin
        tb_error("Secondary Bus Reset set, but link_rst_req of port 1 is low");
        break;
      end
      @(negedge clk);
    end
    if (link_state[1] != LINK_DOWN) tb_error("port 1 link not down under Secondary Bus Reset");
    preload_first_beat(1);
    apb_write(reg_address(1, CFG_BRIDGE_CONTROL), 0);
    wait_link(1, LINK_L0);
    check_first_beat(1, "secondary bus reset", 1'b0);
    repeat (1000) @(negedge clk);
    stop_traffic();
  endtask

  // LATENCY: first header beat in to first beat out, idle queues
  task automatic test_latency();
    int worst;
    longint total;
    int count;
    worst = 0;
    total = 0;
    count = 0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (dest == source) continue;
        for (int kind = 0; kind < 4; kind++) begin
          tlp_t tlp;
          longint count_before;
          int latency;
          case (kind)
            0: tlp = make_mem(1'b1, pick_addr(rng_state[TEST_STREAM], dest, 0, 4), 1, 0, 0, endpoint_id(source), kind);
            1:
            tlp = make_mem(1'b1, pick_addr(rng_state[TEST_STREAM], dest, 1, 512) & ~64'h1ff, 128, 0, 0,
                           endpoint_id(source), kind);
            2:
            tlp = make_mem(1'b0, pick_addr(rng_state[TEST_STREAM], dest, 1, 64), 16, 7, 0, endpoint_id(source), kind);
            default: tlp = make_cpl(16, endpoint_id(source), CPL_SC, pick_id(rng_state[TEST_STREAM], dest), kind, 0, 0);
          endcase
          count_before = tx_tlps[dest];
          send(source, tlp);
          while (tx_tlps[dest] == count_before) begin
            @(negedge clk);
            if (cycle - rx_last_sop[source] > 5000) begin
              tb_error($sformatf("latency: TLP from port %0d never left at port %0d", source, dest));
              break;
            end
          end
          latency = int'(tx_first_sop[dest] - rx_last_sop[source]);
          if (latency > worst) worst = latency;
          total += longint'(latency);
          count++;
          if (latency > 14) begin
            tb_error($sformatf(
                     "latency %0d cycles from port %0d to port %0d (kind %0d), limit 14", latency, source, dest, kind));
          end
          wait_quiet(20);
        end
      end
    end
    $display("RESULT latency_max_cycles=%0d", worst);
    $display("RESULT latency_mean_cycles=%0.1f over %0d TLPs", real'(total) / count, count);
  endtask

`include "tb_tests_sched.svh"
`include "tb_tests_power.svh"
`include "tb_tests_flush.svh"
`include "tb_tests_return.svh"
`include "tb_tests_error.svh"
`include "tb_tests_match.svh"
`include "tb_tests_mut.svh"
`include "tb_tests_msg.svh"
`include "tb_tests_tput.svh"
`include "tb_tests_rx.svh"

  // Link partner credits are taken at link up, so they are set before the bring-up
  function automatic void setup_test();
    case (test_name)
      "random": for (int port = 0; port < NUM_PORTS; port++) random_partner(port);
      "posted_pass": begin
        partner_credit[1][0][FC_NPH] = 1;
        partner_credit[1][0][FC_CPLH] = 1;
        partner_infinite[1][0][FC_PH] = 1'b1;
        partner_infinite[1][0][FC_PD] = 1'b1;
        partner_infinite[1][0][FC_NPD] = 1'b1;
        partner_infinite[1][0][FC_CPLD] = 1'b1;
        credit_hold[1] = 1'b1;
      end
      // An egress whose partner gives no posted credit until the test grants it
      "nullify", "header_flood": begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          partner_credit[(test_name=="nullify")?NUM_PORTS-1 : 2][vc][FC_PH] = 0;
          partner_credit[(test_name=="nullify")?NUM_PORTS-1 : 2][vc][FC_PD] = 0;
        end
        credit_hold[(test_name=="nullify")?NUM_PORTS-1 : 2] = 1'b1;
        if (test_name == "header_flood") begin
          partner_infinite[1][0][FC_PH]   = 1'b1;
          partner_infinite[1][0][FC_NPH]  = 1'b1;
          partner_infinite[1][0][FC_CPLH] = 1'b1;
        end
      end
      "credit_race": begin
        for (int vc = 0; vc < NUM_VC; vc++) begin
          for (int kind = 0; kind < NUM_FC_TYPES; kind++) partner_credit[NUM_PORTS-1][vc][kind] = 1;
        end
        credit_hold[NUM_PORTS-1] = 1'b1;
      end
      "schedule", "sched_swap", "sched_commit", "sched_cross", "sched_slow_ingress", "sched_lead", "sched_backlog",
      "wrr", "sched_regs", "sched_tc_slots", "sched_tc_guard", "sched_guard_stored":
      setup_sched_test();
      default: ;
    endcase
    setup_flush_test();
    setup_return_test();
    setup_match_test();
    setup_error_test();
    setup_msg_test();
    setup_tput_test();
    setup_rx_test();
  endfunction

  task automatic run_test();
    case (test_name)
      "smoke": test_smoke();
      "routing": test_routing();
      "random": test_random();
      "posted_pass": test_posted_pass();
      "window_rewrite": test_window_rewrite();
      "nullify": test_nullify();
      "length_error": test_length_error();
      "header_flood": test_header_flood();
      "credit_race": test_credit_race();
      "broadcast": test_broadcast();
      "bcast_vc1": test_bcast_vc1();
      "resets": test_resets();
      "latency": test_latency();
      "throughput": test_throughput();
      "schedule": test_schedule();
      "sched_swap": test_sched_swap();
      "sched_commit": test_sched_commit();
      "sched_cross": test_sched_cross();
      "sched_slow_ingress": test_sched_slow_ingress();
      "sched_lead": test_sched_lead();
      "sched_backlog": test_sched_backlog();
      "wrr": test_wrr();
      "sched_regs": test_sched_regs();
      "power": test_power();
      "l1_slot": test_l1_slot();
      "l1_upstream": test_l1_upstream();
      "d3hot": test_d3hot();
      "pm_resets": test_pm_resets();
      "flush_return": test_flush_return();
      "flush_stall": test_flush_stall();
      "flush_cfg_wait": test_flush_cfg_wait();
      "flush_accepted": test_flush_accepted();
      "tx_stall": test_tx_stall();
      "reset_each": test_reset_each();
      "cpl_after_link_up": test_cpl_after_link_up();
      "ur_after_link_up": test_ur_after_link_up();
      "sched_swap_commit": test_sched_swap_commit();
      "link_flap_random": test_link_flap_random();
      "order_killed_reach": test_order_killed_reach();
      "order_killed_head": test_order_killed_head();
      "order_bcast_skip": test_order_bcast_skip();
      "order_bcast_lag": test_order_bcast_lag();
      "order_ido_summary": test_order_ido_summary();
      "egress_ram_header": test_egress_ram_header();
      "m1_slow_cut": test_m1_slow_cut();
      "m5_flush_ur": test_m5_flush_ur();
      "m7_idle_stream": test_m7_idle_stream();
      "m8_spread": test_m8_spread();
      "par_inject": test_par_inject();
      "par_cut_through": test_par_cut_through();
      "par_contain": test_par_contain();
      "par_ram": test_par_ram();
      "aer_internal": test_aer_internal();
      "cfg_strobes": test_cfg_strobes();
      "aer_log": test_aer_log();
      "err_msg": test_err_msg();
      "intx": test_intx();
      "pme_gather": test_pme_gather();
      "sched_tc_slots": test_sched_tc_slots();
      "sched_tc_guard": test_sched_tc_guard();
      "sched_guard_stored": test_sched_guard_stored();
      "flush_isolate": test_flush_isolate();
      "flush_backlog": test_flush_backlog();
      "par_local": test_par_local();
      "par_hot_reset": test_par_hot_reset();
      "par_count": test_par_count();
      "par_rearm": test_par_rearm();
      "par_refused": test_par_refused();
      "pme_sample": test_pme_sample();
      "pme_owed": test_pme_owed();
      "dr16_stream_busy": test_dr16_stream_busy();
      "bounded_wait": test_bounded_wait();
      "credit_one_nph": test_credit_one_nph();
      "overflow_b2b": test_overflow_b2b();
      "vc_link_map": test_vc_link_map();
      "bcast_link_vc": test_bcast_link_vc();
      "ur_link_vc": test_ur_link_vc();
      "flush_tag_reuse": test_flush_tag_reuse();
      "bcast_all_down": test_bcast_all_down();
      "bcast_flap_random": test_bcast_flap_random();
      "bcast_stalled_flap": test_bcast_stalled_flap();
      "pme_turn_off_edge": test_pme_turn_off_edge();
      "cfg_poisoned_write": test_cfg_poisoned_write();
      "prefix_credits": test_prefix_credits();
      "ur_zero_length": test_ur_zero_length();
      "bcast_link_return": test_bcast_link_return();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ptp_time_ns = '0;
    ptp_base = 0;
    fc_valid_seen = '0;
    errors = 0;
    started = 1'b0;
    apb_issued = 0;
    apb_completed = 0;
    cfg_tag = CFG_TAG_FIRST;
    traffic_stop = 1'b0;
    traffic_streams = 0;
    permuted = 1'b0;
    tc0_only = 1'b0;
    source_quiet = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = int'($urandom() % 100000);
    if (!$value$plusargs("TLPS=%d", tlps_per_port)) tlps_per_port = 0;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2000000;
    // Bring-up configures through APB, or through requests from the upstream link
    cfg_by_apb = !(test_name inside {"smoke", "routing", "window_rewrite"});
    if ($test$plusargs("CFG_LINK")) cfg_by_apb = 1'b0;
    if ($test$plusargs("CFG_APB")) cfg_by_apb = 1'b1;
    verbose = $test$plusargs("VERBOSE");
    rng_seed(seed);
    knobs_default();
    cm_init((NUM_PORTS == 4) ? 1 : 0, seed);
    for (int port = 0; port < NUM_PORTS; port++) cm_port_down(port, 0);
    $display("TEST %s starts: seed=%0d ports=%0d beat=%0d bits", test_name, seed, NUM_PORTS, BEAT_W);
    if (cfg_by_apb) $display("configuration through APB");
    else $display("configuration through requests from the upstream link");
    setup_test();
    bring_up();
    run_test();
    finish_test();
  end

endmodule
