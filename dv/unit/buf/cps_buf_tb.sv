// Unit testbench of cps_buf: random TLPs checked against a reference model of its queues and streams.
module cps_buf_tb;
  import cps_pkg::*;

  localparam int PORT = 0;
  localparam int MAX_TLPS = 12000;
  localparam int NUM_QUEUES = NUM_EGRESS * NUM_CLS * NUM_TC;  // per TC on VC1, lane 0 on VC0
  localparam int NUM_LISTS = NUM_QUEUES + 1;
  localparam int BCAST_LIST = NUM_QUEUES;
  localparam int MAX_ENTRIES = HEAD_ENTRIES_VC0;
  localparam int KILL_GUARD = 3;  // cycles a killed head shows before the buffer pops it
  localparam int WALK_SLACK = 8;  // cycles allowed past a killed TLP's cell count for its return
  localparam int STALL_LIMIT = 20000;

  typedef enum int {
    TLP_NEW,
    TLP_WRITING,
    TLP_QUEUED,
    TLP_STREAM,
    TLP_DONE,
    TLP_DROPPED,
    TLP_KILLED
  } tlp_state_e;

  typedef struct {
    logic        vc;
    cps_desc_t   desc;
    logic        desc_par;
    end_status_e status;
    int          written;                    // beats that will be written
    int          late;                       // cycles from the last beat to a late end, 0 when the end comes with it
    int          end_cycle;                  // -1 until the end has arrived
    int          beat_cycle[MAX_TLP_BEATS];
    bit          cut;                        // linked at sop
    int          entry;
    int          head_since;                 // first cycle it shows at its queue head
    int          copies_done;
    int          cells;                      // data store cells taken so far
    int          released_at;                // first cycle its cells count as free, -1 while held
    logic [NUM_EGRESS-1:0] targets;          // broadcast: downstream ports still to get a copy
    tlp_state_e  state;
  } tlp_t;

  typedef struct {
    int due;
    int list;
    int egress;  // broadcast copy target
  } accept_t;

  typedef struct {
    int id;
    bit last_reader;  // frees the entry
  } stream_item_t;

  typedef struct {
    int id;
    int deadline;
    bit spare;  // the TLP holds a spare until its cells are back
  } killed_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DEVICE UNDER TEST
  cps_ingress_if ing ();
  cps_voq_if voq ();
  cps_accept_if acc ();
  cps_stream_if strm[NUM_VC] ();

  cps_hdr_if ur ();

  logic [NUM_EGRESS-1:0] queued;

  // The local sink takes no UR record, so a flushed request would stay in the UR set. Only
  // broadcast phases take ports down, and they send no request.
  assign ur.ready = 1'b0;

  logic [NUM_PORTS-1:0] port_up;

  cps_buf #(
      .PORT(PORT)
  ) u_buf (
      .clk    (clk),
      .rst_n  (rst_n),
      .port_up(port_up),
      .ing    (ing),
      .voq    (voq),
      .acc    (acc),
      .strm   (strm),
      .ur     (ur),
      .queued (queued)
  );

  // STREAM SIGNALS AS ARRAYS
  logic      [NUM_VC-1:0] strm_valid;
  logic      [NUM_VC-1:0] strm_ready;
  logic      [NUM_VC-1:0] strm_abort;
  logic      [NUM_VC-1:0] strm_desc_par;
  cps_beat_t              strm_beat     [NUM_VC];
  cps_desc_t              strm_desc     [NUM_VC];

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_strm
    assign strm_valid[vc] = strm[vc].valid;
    assign strm_abort[vc] = strm[vc].abort;
    assign strm_desc_par[vc] = strm[vc].desc_par;
    assign strm_beat[vc] = strm[vc].beat;
    assign strm_desc[vc] = strm[vc].desc;
    assign strm[vc].ready = strm_ready[vc];
  end

  // RANDOM NUMBERS
  // A generator of our own keeps the stimulus the same in every simulator.
  longint unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int urange(input int low, input int high);
    return low + int'(rand32() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  function automatic logic [31:0] mix32(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [BEAT_W-1:0] beat_data(input int id, input int index);
    logic [BEAT_W-1:0] data;
    for (int lane = 0; lane < BEAT_DW; lane++) begin
      data[32*lane+:32] = mix32(32'(id) * 32'd4099 + 32'(index) * 32'd67 + 32'(lane) + 32'h5bd1e995);
    end
    return data;
  endfunction

  function automatic logic [BEAT_DW-1:0] beat_dwen(input logic [BEATS_W-1:0] beats, input logic [LEN_W-1:0] len_dw,
                                                   input logic hdr4, input logic td, input int index);
    int used;
    used = (int'(len_dw) + int'(td) + (hdr4 ? 4 : 3)) % BEAT_DW;
    if (index != int'(beats) - 1 || used == 0) begin
      return '1;
    end
    return BEAT_DW'((1 << used) - 1);
  endfunction

  // ADVERTISED CREDITS
  function automatic int hdr_limit(input int vc, input int cls);
    case (cls)
      0: return vc == 0 ? CRD_PH_VC0 : CRD_PH_VC1;
      1: return vc == 0 ? CRD_NPH_VC0 : CRD_NPH_VC1;
      default: return vc == 0 ? CRD_CPLH_VC0 : CRD_CPLH_VC1;
    endcase
  endfunction

  function automatic int data_limit(input int vc, input int cls);
    case (cls)
      0: return vc == 0 ? CRD_PD_VC0 : CRD_PD_VC1;
      1: return vc == 0 ? CRD_NPD_VC0 : CRD_NPD_VC1;
      default: return vc == 0 ? CRD_CPLD_VC0 : CRD_CPLD_VC1;
    endcase
  endfunction

  function automatic int spares_of(input int vc);
    return vc == 0 ? SPARE_TLPS_VC0 : SPARE_TLPS_VC1;
  endfunction

  function automatic int queue_of(input int vc, input int egress, input int cls, input int tc);
    return (egress * NUM_CLS + cls) * NUM_TC + (vc == 0 ? 0 : tc);
  endfunction

  function automatic int list_of(input int vc, input cps_desc_t desc);
    return desc.bcast ? BCAST_LIST : queue_of(vc, int'(desc.egress), int'(desc.cls), int'(desc.tc));
  endfunction

  function automatic int list_egress(input int list);
    return list / (NUM_CLS * NUM_TC);
  endfunction

  function automatic int list_cls(input int list);
    return (list / NUM_TC) % NUM_CLS;
  endfunction

  function automatic int list_tc(input int list);
    return list % NUM_TC;
  endfunction

  function automatic logic [NUM_EGRESS-1:0] bcast_targets();
    logic [NUM_EGRESS-1:0] targets;
    targets = '0;
    for (int egress = 1; egress < NUM_PORTS; egress++) begin
      if (egress != PORT) targets[egress] = 1'b1;
    end
    return targets;
  endfunction

  // Ports reported up in a cycle, as a set of egresses
  function automatic logic [NUM_EGRESS-1:0] up_set(input logic [NUM_PORTS-1:0] up);
    return bcast_targets() & NUM_EGRESS'(up);
  endfunction

  // A port with a request queued or on its way to it stays up, since the bench has no UR set
  function automatic bit request_to(input int port);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (ref_list[vc][queue_of(vc, port, int'(CLS_NP), tc)].size() != 0) return 1'b1;
      end
    end
    foreach (tlps[id]) begin
      if (id >= tlp_count) break;
      if (tlps[id].state inside {TLP_NEW, TLP_WRITING} && tlps[id].desc.cls == CLS_NP
          && int'(tlps[id].desc.egress) == port) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // TEST STATE
  tlp_t                          tlps                                                    [];
  int                            tlp_count;
  int                            errors;
  int                            seed;

  // Knobs of the traffic generator
  int                            knob_vc1;
  int                            knob_bcast;
  int                            knob_gap;
  int                            knob_start;
  int                            knob_accept;
  int                            knob_ready;
  int                            knob_delay;
  int                            knob_bad;
  int                            knob_max_len;
  int                            knob_single_queue;
  int                            knob_cls;
  int                            knob_fixed_len;
  bit                            knob_spread;  // egresses in turn, accepted oldest first
  int                            knob_flap;  // downstream port report changes per thousand cycles
  bit                            gen_enable;
  int                            gen_target;
  bit                            accept_enable;

  // Ingress driver
  int                            drive_id;
  int                            drive_beat;
  int                            drive_late;
  int                            pending_id;
  int                            fixed_ids                                               [$     ];
  int                            credit_hdr                                              [NUM_VC] [    NUM_CLS];
  int                            credit_data                                             [NUM_VC] [    NUM_CLS];

  // Events driven in the current cycle
  bit                            event_write;
  int                            event_write_id;
  int                            event_write_beat;
  bit                            event_end;
  int                            event_end_id;
  bit                            event_accept                                            [NUM_VC];
  accept_t                       event_accept_item                                       [NUM_VC];

  // Reference model
  int                            ref_list                                                [NUM_VC] [  NUM_LISTS] [$];
  logic         [NUM_EGRESS-1:0] ref_pending                                             [NUM_VC];
  int                            ref_spares                                              [NUM_VC];
  int                            spare_back                                              [NUM_VC];
  killed_t                       killed_null                                             [NUM_VC] [          $];
  killed_t                       killed_err                                              [NUM_VC] [          $];
  stream_item_t                  stream_items                                            [NUM_VC] [          $];
  int                            stream_beat                                             [NUM_VC];
  int                            expect_start                                            [NUM_VC];
  int                            entry_owner                                             [NUM_VC] [MAX_ENTRIES];
  accept_t                       in_flight                                               [NUM_VC] [          $];
  int                            last_due                                                [NUM_VC];
  int                            exp_ret_hdr                                             [NUM_VC] [    NUM_CLS];
  int                            exp_ret_data                                            [NUM_VC] [    NUM_CLS];
  int                            open_id                                                 [NUM_VC];

  // Reported state of the ports in the cycle being checked and in the one before
  logic         [ NUM_PORTS-1:0] up_cur;
  logic         [ NUM_PORTS-1:0] up_last;
  logic         [ NUM_PORTS-1:0] up_next;
  killed_t                       killed_good                                             [NUM_VC] [          $];
  int                            hold_rise                                               [NUM_VC];
  int                            stat_hold_cycles;
  int                            stat_holds;
  int                            stat_bcast_drops;
  int                            stat_partial;

  // A cut-through TLP freed by its last beat gives its spare back in the next cycle
  int                            freed_spares                                            [NUM_VC];

  // Statistics
  int                            stat_beats;
  int                            stat_tlps_out;
  int                            stat_cut;
  int                            stat_stored;
  int                            stat_dropped;
  int                            stat_killed;
  int                            stat_aborted;
  int                            stat_bcast_copies;
  int                            stat_stall_cycles;
  int                            stat_cell_checks;
  int                            stat_fewest_free                                        [NUM_VC];
  int                            last_progress;
  int                            first_out_cycle;
  int                            last_out_cycle;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "cps_buf_tb: too many errors");
    end
  endtask

  // TLP GENERATION
  function automatic int make_tlp();
    int        id;
    cps_desc_t desc;
    int        len;
    int        shape;
    id = tlp_count;
    tlp_count++;
    desc = '0;
    desc.vc = chance(knob_vc1);
    desc.bcast = PORT == 0 && chance(knob_bcast);
    desc.cls = desc.bcast ? CLS_P : knob_cls >= 0 ? cls_e'(knob_cls) : cls_e'(urange(0, NUM_CLS - 1));
    desc.egress = knob_single_queue != 0 ? PORT_W'(1) : desc.bcast ? '0 : PORT_W'(urange(0, NUM_PORTS));
    if (knob_spread) desc.egress = PORT_W'(id % NUM_EGRESS);
    // A request to a port that is not reported up would leave for the UR set, which this bench
    // does not model, so requests go to ports that stay up while ports flap
    if (knob_flap != 0 && desc.cls == CLS_NP && int'(desc.egress) != LOCAL_PORT) desc.egress = PORT_W'(PORT);
    desc.hdr4 = chance(50);
    desc.td   = chance(15);
    if (desc.cls == CLS_NP) begin
      len = chance(70) ? 0 : 1;
    end else if (desc.bcast) begin
      len = chance(50) ? 0 : urange(1, 16);
    end else begin
      case (urange(
          0, 3
      ))
        0: len = 0;
        1: len = urange(1, 8);
        2: len = urange(9, MAX_PAYLOAD_DW - 1);
        default: len = MAX_PAYLOAD_DW;
      endcase
    end
    if (len > knob_max_len) len = knob_max_len;
    if (len > 4 * data_limit(int'(desc.vc), int'(desc.cls))) len = 4 * data_limit(int'(desc.vc), int'(desc.cls));
    if (knob_fixed_len >= 0 && !desc.bcast) len = knob_fixed_len;
    desc.len_dw = LEN_W'(len);
    desc.data_credits = data_credits_of(desc.len_dw);
    desc.beats = beats_of(desc.hdr4, desc.len_dw, desc.td);
    desc.tc = 3'(urange(0, 7));
    desc.ro = chance(20);
    desc.ido = chance(20);
    desc.ep = chance(5);
    desc.id = 16'(rand32());
    desc.loc_op = int'(desc.egress) == LOCAL_PORT && !desc.bcast ? LOC_CFG : LOC_NONE;
    init_tlp(id, desc);

    // End shapes: nullified or in error, early, on time or late
    if (chance(knob_bad)) begin
      shape = urange(0, 4);
      if (desc.beats == 1 && (shape == 1 || shape == 2)) shape = 0;
      case (shape)
        0: tlps[id].status = END_NULL;
        1: begin
          tlps[id].status  = END_NULL;
          tlps[id].written = urange(1, int'(desc.beats) - 1);
        end
        2: begin
          tlps[id].status  = END_ERR;
          tlps[id].written = urange(1, int'(desc.beats) - 1);
        end
        3: begin
          tlps[id].status = END_ERR;
          tlps[id].late   = urange(1, 4);
        end
        default: begin
          tlps[id].status = END_NULL;
          tlps[id].late   = urange(1, 4);
        end
      endcase
    end
    return id;
  endfunction

  function automatic void init_tlp(input int id, input cps_desc_t desc);
    tlps[id].vc = desc.vc;
    tlps[id].desc = desc;
    tlps[id].desc_par = desc_parity(desc);
    tlps[id].status = END_GOOD;
    tlps[id].written = int'(desc.beats);
    tlps[id].late = 0;
    tlps[id].end_cycle = -1;
    tlps[id].cut = 1'b0;
    tlps[id].entry = -1;
    tlps[id].head_since = -1;
    tlps[id].copies_done = 0;
    tlps[id].cells = 0;
    tlps[id].released_at = -1;
    tlps[id].state = TLP_NEW;
  endfunction

  // A TLP of a given shape on store VC 0, queued behind any earlier one
  function automatic int make_fixed(input cls_e cls, input logic [LEN_W-1:0] len, input bit hdr4, input bit td,
                                    input end_status_e status);
    int        id;
    cps_desc_t desc;
    id = tlp_count;
    tlp_count++;
    desc = '0;
    desc.cls = cls;
    desc.egress = PORT_W'(1);
    desc.hdr4 = hdr4;
    desc.td = td;
    desc.len_dw = len;
    desc.data_credits = data_credits_of(desc.len_dw);
    desc.beats = beats_of(desc.hdr4, desc.len_dw, desc.td);
    init_tlp(id, desc);
    tlps[id].status = status;
    fixed_ids.push_back(id);
    return id;
  endfunction

  function automatic bit credits_fit(input int id);
    int vc;
    int cls;
    vc  = int'(tlps[id].vc);
    cls = int'(tlps[id].desc.cls);
    return credit_hdr[vc][cls] + 1 <= hdr_limit(
        vc, cls
    ) && credit_data[vc][cls] + int'(tlps[id].desc.data_credits) <= data_limit(
        vc, cls
    );
  endfunction

  // INGRESS DRIVER
  // Chooses what the ingress interface carries in the next cycle.
  task automatic drive_ingress();
    bit        beat_now;
    bit        end_now;
    int        id;
    cps_desc_t desc;
    beat_now = 1'b0;
    end_now = 1'b0;
    event_write = 1'b0;
    event_end = 1'b0;

    if (drive_id < 0 && (gen_enable || fixed_ids.size() != 0)) begin
      if (pending_id < 0 && fixed_ids.size() != 0) begin
        pending_id = fixed_ids.pop_front();
      end else if (pending_id < 0 && tlp_count < gen_target) begin
        pending_id = make_tlp();
      end
      if (pending_id >= 0 && credits_fit(pending_id) && chance(knob_start)) begin
        drive_id   = pending_id;
        pending_id = -1;
        drive_beat = 0;
        drive_late = 0;
        credit_hdr[tlps[drive_id].vc][tlps[drive_id].desc.cls]++;
        credit_data[tlps[drive_id].vc][tlps[drive_id].desc.cls] += int'(tlps[drive_id].desc.data_credits);
      end
    end

    if (drive_id >= 0) begin
      id   = drive_id;
      desc = tlps[id].desc;
      if (drive_beat < tlps[id].written) begin
        if (drive_beat == 0 || !chance(knob_gap)) begin
          beat_now = 1'b1;
          event_write = 1'b1;
          event_write_id = id;
          event_write_beat = drive_beat;
          if (drive_beat == tlps[id].written - 1) begin
            if (tlps[id].late == 0) begin
              end_now = 1'b1;
            end else begin
              drive_late = tlps[id].late;
            end
          end
          drive_beat++;
        end
      end else begin
        drive_late--;
        if (drive_late == 0) begin
          end_now = 1'b1;
        end
      end
      if (end_now) begin
        event_end = 1'b1;
        event_end_id = id;
        drive_id = -1;
      end
    end

    ing.wr_valid  <= beat_now;
    ing.end_valid <= end_now;
    if (beat_now) begin
      ing.wr_vc <= tlps[id].vc;
      ing.wr_desc <= desc;
      ing.wr_desc_par <= tlps[id].desc_par;
      ing.wr_beat.data <= beat_data(id, event_write_beat);
      ing.wr_beat.par <= beat_parity(beat_data(id, event_write_beat));
      ing.wr_beat.dwen <= beat_dwen(desc.beats, desc.len_dw, desc.hdr4, desc.td, event_write_beat);
      ing.wr_beat.sop <= event_write_beat == 0;
      ing.wr_beat.eop <= end_now;
    end
    if (end_now) begin
      ing.end_vc <= tlps[id].vc;
      ing.end_status <= tlps[id].status;
    end
  endtask

  // CELL CONSERVATION
  // Beat 2k+1 of a TLP takes a cell, except the end beat of a store-and-forward
  // TLP that is dropped there. Cells come back one cycle after a drop, by the
  // second cycle after the last beat leaves, and one a cycle after a killed
  // TLP's pop. A cell of a TLP that no stream has taken yet cannot be free, and
  // every cell not held by the reference must be free, so the store's free
  // count plus the cells held always make up the whole store.
  int holding[NUM_VC][$];

  task automatic take_cell(input int id, input int beat);
    bit dropped_here;
    dropped_here = event_end && event_end_id == id && !tlps[id].cut && tlps[id].status != END_GOOD;
    if (beat % 2 == 1 && !dropped_here) begin
      if (tlps[id].cells == 0) holding[tlps[id].vc].push_back(id);
      tlps[id].cells++;
    end
  endtask

  function automatic int free_cells_of(input int vc);
    return vc == 0 ? int'(u_buf.g_vc[0].u_vc.u_store.cell_free_count) : int'(u_buf.g_vc[1].u_vc.u_store.cell_free_count);
  endfunction

  task automatic check_cells();
    int firm;
    int held;
    int free;
    int id;
    int cells;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      cells = vc == 0 ? DATA_CELLS_VC0 : DATA_CELLS_VC1;
      firm  = 0;
      held  = 0;
      for (int i = holding[vc].size() - 1; i >= 0; i--) begin
        id = holding[vc][i];
        if (tlps[id].released_at >= 0 && cycle >= tlps[id].released_at) begin
          holding[vc].delete(i);
          continue;
        end
        held += tlps[id].cells;
        if (tlps[id].state inside {TLP_WRITING, TLP_QUEUED}) firm += tlps[id].cells;
      end
      free = free_cells_of(vc);
      if (free < stat_fewest_free[vc]) stat_fewest_free[vc] = free;
      if (free + firm > cells) begin
        fail($sformatf("vc %0d: %0d cells free while TLPs not yet sent hold %0d of %0d", vc, free, firm, cells));
      end
      if (free + held < cells) begin
        fail($sformatf("vc %0d: %0d cells free and %0d held, %0d lost", vc, free, held, cells - free - held));
      end
    end
    stat_cell_checks++;
  endtask

  // VISIBLE QUEUE STATE
  // Heads are registered, so in cycle c they show every event before c.
  task automatic check_heads();
    int id;
    int list;
    logic [HEAD_ENTRIES_VC1-1:0] tc_head;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      tc_head = '0;
      for (int egress = 0; egress < NUM_EGRESS; egress++) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          int held;
          held = 0;
          for (int tc = 0; tc < NUM_TC; tc++) held += ref_list[vc][queue_of(vc, egress, cls, tc)].size();
          if (voq.head_valid[egress][vc][cls] !== (held != 0)) begin
            fail($sformatf(
                 "vc %0d queue %0d/%0d head_valid %0b, reference holds %0d",
                 vc,
                 egress,
                 cls,
                 voq.head_valid[egress][vc][cls],
                 held
                 ));
          end
          for (int tc = 0; tc < (vc == 0 ? 1 : NUM_TC); tc++) begin
            logic stored;
            logic killed;
            list = queue_of(vc, egress, cls, tc);
            if (ref_list[vc][list].size() == 0) continue;
            id = ref_list[vc][list][0];
            stored = tlps[id].end_cycle >= 0 && tlps[id].status == END_GOOD;
            killed = tlps[id].cut && tlps[id].end_cycle >= 0 && tlps[id].status != END_GOOD;
            if (vc == 0) begin
              if (int'(voq.head_entry[egress][cls]) != tlps[id].entry) begin
                fail($sformatf(
                     "vc %0d queue %0d/%0d head entry %0d, expected %0d",
                     vc,
                     egress,
                     cls,
                     voq.head_entry[egress][cls],
                     tlps[id].entry
                     ));
              end
              if (voq.head_desc[egress][cls] !== tlps[id].desc) begin
                fail($sformatf("vc %0d queue %0d/%0d head descriptor differs from TLP %0d", vc, egress, cls, id));
              end
              if (voq.head_stored[egress][cls] !== stored) begin
                fail($sformatf("vc %0d queue %0d/%0d head_stored wrong for TLP %0d", vc, egress, cls, id));
              end
              if (voq.head_killed[egress][cls] !== killed) begin
                fail($sformatf("vc %0d queue %0d/%0d head_killed wrong for TLP %0d", vc, egress, cls, id));
              end
            end else begin
              tc_head[tlps[id].entry] = 1'b1;
              if (voq.tc_desc[tlps[id].entry] !== tlps[id].desc) begin
                fail($sformatf("vc1 queue %0d/%0d/%0d head descriptor differs from TLP %0d", egress, cls, tc, id));
              end
              if (voq.tc_stored[tlps[id].entry] !== stored || voq.tc_killed[tlps[id].entry] !== killed) begin
                fail($sformatf("vc1 queue %0d/%0d/%0d head stored or killed wrong for TLP %0d", egress, cls, tc, id));
              end
            end
          end
        end
      end
      if (vc == 1 && voq.tc_head !== tc_head) begin
        fail($sformatf("vc1 TC queue heads %b, expected %b", voq.tc_head, tc_head));
      end
      if (voq.bcast_valid[vc] !== (ref_list[vc][BCAST_LIST].size() != 0)) begin
        fail($sformatf(
             "vc %0d bcast_valid %0b, reference holds %0d", vc, voq.bcast_valid[vc], ref_list[vc][BCAST_LIST].size()));
      end else if (ref_list[vc][BCAST_LIST].size() != 0) begin
        id = ref_list[vc][BCAST_LIST][0];
        if (int'(voq.bcast_entry[vc]) != tlps[id].entry || voq.bcast_desc[vc] !== tlps[id].desc
            || voq.bcast_stored[vc] !== 1'b1 || voq.bcast_pending[vc] !== ref_pending[vc]) begin
          fail($sformatf(
               "vc %0d broadcast head differs from TLP %0d (pending %b, expected %b)",
               vc,
               id,
               voq.bcast_pending[vc],
               ref_pending[vc]
               ));
        end
      end
    end
  endtask

  // Every egress that a queue, a pending broadcast copy or the TLP being received still owes a TLP
  task automatic check_queued();
    logic [NUM_EGRESS-1:0] expected;
    int id;
    expected = '0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      for (int egress = 0; egress < NUM_EGRESS; egress++) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          for (int tc = 0; tc < NUM_TC; tc++) begin
            if (ref_list[vc][queue_of(vc, egress, cls, tc)].size() != 0) expected[egress] = 1'b1;
          end
        end
      end
      if (ref_list[vc][BCAST_LIST].size() != 0) expected |= ref_pending[vc];
      id = open_id[vc];
      if (id >= 0) begin
        if (tlps[id].desc.bcast) expected |= tlps[id].targets;
        else expected[tlps[id].desc.egress] = 1'b1;
      end
    end
    if (queued !== expected) begin
      fail($sformatf("queued %b, expected %b", queued, expected));
    end
  endtask

  // SPARE RULE
  // A killed TLP gives its spare back when its cells are free, some cycles
  // after its pop. Until its window ends the reference accepts either
  // decision, and a cut through that needs the spare settles it.
  task automatic take_spare(input int vc, input bit cut, input int id);
    if (cut) begin
      if (ref_spares[vc] == 0 && killed_null[vc].size() != 0) begin
        void'(killed_null[vc].pop_front());
        ref_spares[vc]++;
      end
      if (ref_spares[vc] == 0) begin
        fail($sformatf("vc %0d TLP %0d cut through with no spare free", vc, id));
      end else begin
        ref_spares[vc]--;
      end
    end else if (ref_spares[vc] != 0) begin
      fail($sformatf("vc %0d TLP %0d stored and forwarded with %0d spares free", vc, id, ref_spares[vc]));
    end
  endtask

  // WRITES, ENDS AND ENQUEUES OF THIS CYCLE
  task automatic process_writes();
    int expect_enq[NUM_VC];
    int id;
    int vc;
    bit end_here;
    for (int v = 0; v < NUM_VC; v++) begin
      expect_enq[v] = -1;
    end

    if (event_write) begin
      id = event_write_id;
      vc = int'(tlps[id].vc);
      tlps[id].beat_cycle[event_write_beat] = cycle;
      take_cell(id, event_write_beat);
      if (event_write_beat == 0) begin
        end_here = event_end && event_end_id == id;
        tlps[id].state = TLP_WRITING;
        // the route stage was the cycle before the write
        if (tlps[id].desc.bcast) tlps[id].targets = up_set(up_last) & up_set(up_cur);
        open_id[vc] = id;
        if (end_here) begin
          tlps[id].end_cycle = cycle;
          open_id[vc] = -1;
          if (tlps[id].status == END_GOOD) begin
            expect_enq[vc] = id;
          end else begin
            tlps[id].state = TLP_DROPPED;
            tlps[id].released_at = cycle + 1;
            stat_dropped++;
            if (tlps[id].status == END_ERR) begin
              exp_ret_hdr[vc][tlps[id].desc.cls]++;
              exp_ret_data[vc][tlps[id].desc.cls] += int'(tlps[id].desc.data_credits);
            end
          end
        end else if (!tlps[id].desc.bcast) begin
          tlps[id].cut = voq.enq_valid[vc];
          take_spare(vc, tlps[id].cut, id);
          if (tlps[id].cut) begin
            expect_enq[vc] = id;
            stat_cut++;
          end
        end
      end
    end

    if (event_end && !(event_write && event_write_beat == 0 && event_write_id == event_end_id)) begin
      id = event_end_id;
      vc = int'(tlps[id].vc);
      tlps[id].end_cycle = cycle;
      open_id[vc] = -1;
      if (tlps[id].cut) begin
        if (tlps[id].status == END_GOOD) begin
          spare_back[vc]++;
        end
      end else if (tlps[id].status == END_GOOD) begin
        expect_enq[vc] = id;
      end else begin
        tlps[id].state = TLP_DROPPED;
        tlps[id].released_at = cycle + 1;
        stat_dropped++;
        if (tlps[id].status == END_ERR) begin
          exp_ret_hdr[vc][tlps[id].desc.cls]++;
          exp_ret_data[vc][tlps[id].desc.cls] += int'(tlps[id].desc.data_credits);
        end
      end
    end

    for (int v = 0; v < NUM_VC; v++) begin
      if (voq.enq_valid[v] !== (expect_enq[v] >= 0)) begin
        fail($sformatf("vc %0d enq_valid %0b, expected TLP %0d", v, voq.enq_valid[v], expect_enq[v]));
      end else if (expect_enq[v] >= 0) begin
        id = expect_enq[v];
        if (voq.enq_desc[v] !== tlps[id].desc) begin
          fail($sformatf("vc %0d enqueue descriptor differs from TLP %0d", v, id));
        end
        if (entry_owner[v][voq.enq_entry[v]] >= 0) begin
          fail($sformatf(
               "vc %0d entry %0d given to TLP %0d while TLP %0d holds it",
               v,
               voq.enq_entry[v],
               id,
               entry_owner[v][voq.enq_entry[v]]
               ));
        end
        entry_owner[v][voq.enq_entry[v]] = id;
        tlps[id].entry = int'(voq.enq_entry[v]);
        tlps[id].state = TLP_QUEUED;
        if (!tlps[id].cut) stat_stored++;
        if (tlps[id].desc.bcast) begin
          tlps[id].targets &= up_set(up_cur);
          if (tlps[id].targets != bcast_targets() && tlps[id].targets != '0) stat_partial++;
        end
        if (ref_list[v][list_of(v, tlps[id].desc)].size() == 0) begin
          tlps[id].head_since = cycle + 1;
          if (tlps[id].desc.bcast) ref_pending[v] = tlps[id].targets;
        end
        ref_list[v][list_of(v, tlps[id].desc)].push_back(id);
      end
    end
  endtask

  // POPS OF THIS CYCLE
  task automatic advance_head(input logic vc, input int list);
    int id;
    void'(ref_list[vc][list].pop_front());
    if (ref_list[vc][list].size() != 0) begin
      id = ref_list[vc][list][0];
      tlps[id].head_since = cycle + 1;
      if (list == BCAST_LIST) ref_pending[vc] = tlps[id].targets & up_set(up_cur);
    end
  endtask

  // A port that is not reported up leaves the target set of every linked broadcast and of the
  // one being received, but not the pending set of a head
  task automatic clear_targets();
    int id;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      foreach (ref_list[vc][BCAST_LIST][i]) begin
        id = ref_list[vc][BCAST_LIST][i];
        tlps[id].targets &= up_set(up_cur);
      end
      if (open_id[vc] >= 0) tlps[open_id[vc]].targets &= up_set(up_cur);
    end
  endtask

  task automatic process_pops();
    int      id;
    int      list;
    accept_t item;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (event_accept[vc]) begin
        item = event_accept_item[vc];
        list = item.list;
        if (voq.deq_valid[vc] !== 1'b1 || voq.deq_killed[vc] !== 1'b0
            || voq.deq_bcast[vc] !== (list == BCAST_LIST)) begin
          fail($sformatf("vc %0d accept not reported as a dequeue", vc));
        end
        if (ref_list[vc][list].size() == 0) begin
          fail($sformatf("vc %0d accept for empty reference queue %0d", vc, list));
          continue;
        end
        id = ref_list[vc][list][0];
        if (int'(voq.deq_entry[vc]) != tlps[id].entry) begin
          fail($sformatf("vc %0d dequeue names entry %0d, accepted TLP %0d holds %0d", vc, voq.deq_entry[vc], id,
                         tlps[id].entry));
        end
        if (expect_start[vc] < 0 && stream_items[vc].size() == 0
            && (tlps[id].desc.beats != 1 || (tlps[id].end_cycle >= 0 && tlps[id].end_cycle < cycle))) begin
          expect_start[vc] = cycle + 1;
        end
        if (list == BCAST_LIST) begin
          if (int'(voq.deq_egress[vc]) != item.egress || !ref_pending[vc][item.egress]) begin
            fail($sformatf("vc %0d broadcast copy to egress %0d not pending", vc, item.egress));
          end
          ref_pending[vc][item.egress] = 1'b0;
          tlps[id].copies_done++;
          stat_bcast_copies++;
          stream_items[vc].push_back('{id: id, last_reader: ref_pending[vc] == '0});
          if (ref_pending[vc] == '0) begin
            tlps[id].state = TLP_STREAM;
            advance_head(1'(vc), list);
          end
        end else begin
          if (int'(voq.deq_egress[vc]) != list_egress(list) || int'(voq.deq_cls[vc]) != list_cls(list)
              || int'(voq.deq_tc[vc]) != (vc == 0 ? 0 : list_tc(list))) begin
            fail($sformatf(
                 "vc %0d dequeue names queue %0d/%0d, accepted %0d", vc, voq.deq_egress[vc], voq.deq_cls[vc], list));
          end
          tlps[id].state = TLP_STREAM;
          stream_items[vc].push_back('{id: id, last_reader: 1'b1});
          advance_head(1'(vc), list);
        end
      end else if (voq.deq_valid[vc] === 1'b1 && voq.deq_bcast[vc] === 1'b1) begin
        list = BCAST_LIST;
        if (voq.deq_killed[vc] !== 1'b1 || int'(voq.deq_egress[vc]) != PORT || voq.deq_cls[vc] != CLS_P) begin
          fail($sformatf("vc %0d broadcast dequeue without an accept is not a self pop on egress %0d", vc, PORT));
        end else if (ref_list[vc][list].size() == 0) begin
          fail($sformatf("vc %0d broadcast self pop with no broadcast queued", vc));
        end else begin
          id = ref_list[vc][list][0];
          if (int'(voq.deq_entry[vc]) != tlps[id].entry) begin
            fail($sformatf("vc %0d broadcast self pop names entry %0d, TLP %0d holds %0d", vc, voq.deq_entry[vc], id,
                           tlps[id].entry));
          end
          if (ref_pending[vc] != '0) begin
            fail($sformatf("vc %0d broadcast %0d popped unsent with copies pending %b", vc, id, ref_pending[vc]));
          end
          tlps[id].state = TLP_KILLED;
          tlps[id].released_at = cycle + 1 + tlps[id].cells;
          stat_bcast_drops++;
          entry_owner[vc][tlps[id].entry] = -1;
          killed_good[vc].push_back('{id: id, deadline: cycle + int'(tlps[id].written) / 2 + WALK_SLACK, spare: 1'b0});
          advance_head(1'(vc), list);
        end
      end else if (voq.deq_valid[vc] === 1'b1) begin
        list = queue_of(vc, int'(voq.deq_egress[vc]), int'(voq.deq_cls[vc]), int'(voq.deq_tc[vc]));
        if (voq.deq_killed[vc] !== 1'b1 || voq.deq_bcast[vc] !== 1'b0) begin
          fail($sformatf("vc %0d dequeue without an accept that is not a self pop", vc));
        end else if (ref_list[vc][list].size() == 0) begin
          fail($sformatf("vc %0d self pop of empty queue %0d", vc, list));
        end else begin
          id = ref_list[vc][list][0];
          if (int'(voq.deq_entry[vc]) != tlps[id].entry) begin
            fail($sformatf("vc %0d self pop names entry %0d, TLP %0d holds %0d", vc, voq.deq_entry[vc], id,
                           tlps[id].entry));
          end
          if (!(tlps[id].cut && tlps[id].end_cycle >= 0 && tlps[id].status != END_GOOD)) begin
            fail($sformatf("vc %0d self pop of TLP %0d that is not killed", vc, id));
          end else if (tlps[id].end_cycle + 1 > cycle - (KILL_GUARD - 1)
                       || tlps[id].head_since > cycle - (KILL_GUARD - 1)) begin
            fail($sformatf("vc %0d self pop of TLP %0d before it showed killed for %0d cycles", vc, id, KILL_GUARD));
          end
          tlps[id].state = TLP_KILLED;
          tlps[id].released_at = cycle + 1 + tlps[id].cells;
          stat_killed++;
          entry_owner[vc][tlps[id].entry] = -1;
          if (tlps[id].status == END_ERR) begin
            killed_err[vc].push_back('{id: id, deadline: cycle + int'(tlps[id].written) / 2 + WALK_SLACK, spare: 1'b1});
          end else begin
            killed_null[vc].push_back('{id: id, deadline: cycle + int'(tlps[id].written) / 2 + WALK_SLACK, spare: 1'b1});
          end
          advance_head(1'(vc), list);
        end
      end
    end
  endtask

  // STREAM BEATS OF THIS CYCLE
  task automatic process_streams();
    int           id;
    int           index;
    stream_item_t item;
    bit           final_beat;
    bit           abort_beat;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (expect_start[vc] == cycle) begin
        if (strm_valid[vc] !== 1'b1) begin
          fail($sformatf("vc %0d stream idle the cycle after an accept into an empty stream", vc));
        end
        expect_start[vc] = -1;
      end
      if (strm_valid[vc] !== 1'b1) begin
        continue;
      end
      if (stream_items[vc].size() == 0) begin
        fail($sformatf("vc %0d stream offers a beat with no TLP accepted", vc));
        continue;
      end
      item = stream_items[vc][0];
      id = item.id;
      index = stream_beat[vc];
      abort_beat = index == tlps[id].written;
      final_beat = abort_beat || (index == tlps[id].written - 1 && tlps[id].status == END_GOOD);
      if (strm_desc[vc] !== tlps[id].desc || strm_desc_par[vc] !== tlps[id].desc_par) begin
        fail($sformatf("vc %0d stream descriptor differs from TLP %0d", vc, id));
      end
      if (abort_beat) begin
        if (tlps[id].status == END_GOOD || strm_abort[vc] !== 1'b1 || strm_beat[vc].eop !== 1'b1
            || strm_beat[vc].dwen !== '0) begin
          fail($sformatf("vc %0d TLP %0d abort beat wrong", vc, id));
        end
      end else begin
        if (strm_abort[vc] !== 1'b0 || strm_beat[vc].data !== beat_data(
                id, index
            ) || strm_beat[vc].par !== beat_parity(
                beat_data(id, index)
            ) || strm_beat[vc].dwen !== (tlps[id].status == END_GOOD ? beat_dwen(
                tlps[id].desc.beats, tlps[id].desc.len_dw, tlps[id].desc.hdr4, tlps[id].desc.td, index
            ) : '1) || strm_beat[vc].sop !== (index == 0) || strm_beat[vc].eop !== final_beat) begin
          fail($sformatf(
               "vc %0d TLP %0d beat %0d differs (sop %0b eop %0b abort %0b)",
               vc,
               id,
               index,
               strm_beat[vc].sop,
               strm_beat[vc].eop,
               strm_abort[vc]
               ));
        end
        if (tlps[id].beat_cycle[index] >= cycle) begin
          fail($sformatf("vc %0d TLP %0d beat %0d offered before it was written", vc, id, index));
        end
      end
      if ((final_beat || index == int'(tlps[id].desc.beats) - 1)
          && (tlps[id].end_cycle < 0 || tlps[id].end_cycle >= cycle)) begin
        fail($sformatf("vc %0d TLP %0d last beat offered before its end arrived", vc, id));
      end
      if (strm_ready[vc]) begin
        stat_beats++;
        if (first_out_cycle < 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
        stream_beat[vc]++;
        if (final_beat) begin
          void'(stream_items[vc].pop_front());
          stream_beat[vc] = 0;
          stat_tlps_out++;
          if (abort_beat) stat_aborted++;
          if (item.last_reader) begin
            tlps[id].state = TLP_DONE;
            tlps[id].released_at = cycle + 2;
            entry_owner[vc][tlps[id].entry] = -1;
            if (tlps[id].status != END_NULL) begin
              exp_ret_hdr[vc][tlps[id].desc.cls]++;
              exp_ret_data[vc][tlps[id].desc.cls] += int'(tlps[id].desc.data_credits);
            end
            if (tlps[id].cut && tlps[id].status != END_GOOD) begin
              freed_spares[vc]++;
            end
          end
        end
      end
    end
  endtask

  // CREDIT RETURNS OF THIS CYCLE
  task automatic process_returns();
    int hdr;
    int data;
    int id;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        hdr  = int'(ing.ret_hdr[vc][cls]) - exp_ret_hdr[vc][cls];
        data = int'(ing.ret_data[vc][cls]) - exp_ret_data[vc][cls];
        if (hdr == 1 && killed_err[vc].size() != 0) begin
          id = killed_err[vc][0].id;
          if (int'(tlps[id].desc.cls) == cls && data == int'(tlps[id].desc.data_credits)) begin
            void'(killed_err[vc].pop_front());
            spare_back[vc]++;
            hdr  = 0;
            data = 0;
          end
        end
        if (hdr == 1 && killed_good[vc].size() != 0) begin
          id = killed_good[vc][0].id;
          if (int'(tlps[id].desc.cls) == cls && data == int'(tlps[id].desc.data_credits)) begin
            void'(killed_good[vc].pop_front());
            hdr  = 0;
            data = 0;
          end
        end
        if (hdr != 0 || data != 0) begin
          fail($sformatf(
               "vc %0d class %0d returned %0d/%0d credits, expected %0d/%0d",
               vc,
               cls,
               ing.ret_hdr[vc][cls],
               ing.ret_data[vc][cls],
               exp_ret_hdr[vc][cls],
               exp_ret_data[vc][cls]
               ));
        end
        credit_hdr[vc][cls] -= int'(ing.ret_hdr[vc][cls]);
        credit_data[vc][cls] -= int'(ing.ret_data[vc][cls]);
        if (credit_hdr[vc][cls] < 0 || credit_data[vc][cls] < 0) begin
          fail($sformatf("vc %0d class %0d more credits returned than consumed", vc, cls));
        end
        exp_ret_hdr[vc][cls]  = 0;
        exp_ret_data[vc][cls] = 0;
      end
      if (killed_good[vc].size() != 0 && killed_good[vc][0].deadline < cycle) begin
        fail($sformatf("vc %0d broadcast %0d popped unsent, credits not returned", vc, killed_good[vc][0].id));
        void'(killed_good[vc].pop_front());
      end
      if (killed_err[vc].size() != 0 && killed_err[vc][0].deadline < cycle) begin
        fail($sformatf("vc %0d killed TLP %0d credits not returned", vc, killed_err[vc][0].id));
        void'(killed_err[vc].pop_front());
      end
      while (killed_null[vc].size() != 0 && killed_null[vc][0].deadline < cycle) begin
        void'(killed_null[vc].pop_front());
        spare_back[vc]++;
      end
      ref_spares[vc] += spare_back[vc];
      spare_back[vc]   = freed_spares[vc];
      freed_spares[vc] = 0;
      if (ref_spares[vc] > spares_of(vc)) begin
        fail($sformatf("vc %0d reference holds %0d spares", vc, ref_spares[vc]));
      end
    end
  endtask

  // NULLIFIED TLPS
  // The partner reuses the credits of a nullified TLP at once.
  task automatic release_nullified();
    int id;
    if (event_end) begin
      id = event_end_id;
      if (tlps[id].status == END_NULL) begin
        credit_hdr[tlps[id].vc][tlps[id].desc.cls]--;
        credit_data[tlps[id].vc][tlps[id].desc.cls] -= int'(tlps[id].desc.data_credits);
      end
    end
  endtask

  // ACCEPTS
  // Decisions are taken on the heads shown now and reach the buffer after
  // knob_delay cycles, as through the ordering unit, scheduler and crossbar.
  function automatic bit blocked(input logic vc, input int list, input int egress);
    for (int i = 0; i < in_flight[vc].size(); i++) begin
      if (in_flight[vc][i].list == list && (list != BCAST_LIST || in_flight[vc][i].egress == egress)) return 1'b1;
    end
    if (event_accept[vc] && event_accept_item[vc].list == list
        && (list != BCAST_LIST || event_accept_item[vc].egress == egress)) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic decide_accepts();
    int      choices      [$];
    int      choice_egress[$];
    int      pick;
    int      list;
    accept_t item;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      choices.delete();
      choice_egress.delete();
      // A hold shown now reaches the grants through the ordering unit's register, so the last
      // accept decided before it arrives at most two cycles after its rise
      if (voq.pop_hold[vc] === 1'b1) begin
        stat_hold_cycles++;
        if (hold_rise[vc] < 0) begin
          hold_rise[vc] = cycle;
          stat_holds++;
        end
        if (in_flight[vc].size() != 0 && in_flight[vc][$].due > hold_rise[vc] + 2) begin
          fail($sformatf("vc %0d accept due in cycle %0d of a hold", vc, in_flight[vc][$].due - hold_rise[vc] + 1));
        end
        continue;
      end
      hold_rise[vc] = -1;
      if (!accept_enable || stream_items[vc].size() + in_flight[vc].size() >= 2 || !chance(knob_accept)) begin
        continue;
      end
      for (int egress = 0; egress < NUM_EGRESS; egress++) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          if (vc == 0) begin
            list = queue_of(vc, egress, cls, 0);
            if (voq.head_valid[egress][vc][cls] && !voq.head_killed[egress][cls] && !blocked(1'(vc), list, 0)) begin
              choices.push_back(list);
              choice_egress.push_back(egress);
            end
          end else begin
            // a TC queue head as shown by entry
            for (int tc = 0; tc < NUM_TC; tc++) begin
              int entry;
              list = queue_of(vc, egress, cls, tc);
              if (ref_list[vc][list].size() == 0) continue;
              entry = tlps[ref_list[vc][list][0]].entry;
              if (voq.tc_head[entry] && !voq.tc_killed[entry] && !blocked(1'(vc), list, 0)) begin
                choices.push_back(list);
                choice_egress.push_back(egress);
              end
            end
          end
        end
      end
      if (voq.bcast_valid[vc]) begin
        for (int egress = 0; egress < NUM_EGRESS; egress++) begin
          if (voq.bcast_pending[vc][egress] && !blocked(1'(vc), BCAST_LIST, egress)) begin
            choices.push_back(BCAST_LIST);
            choice_egress.push_back(egress);
          end
        end
      end
      if (choices.size() == 0) continue;
      pick = urange(0, choices.size() - 1);
      if (knob_spread) begin
        for (int i = 0; i < choices.size(); i++) begin
          if (ref_list[vc][choices[i]][0] < ref_list[vc][choices[pick]][0]) pick = i;
        end
      end
      item.due = cycle + knob_delay > last_due[vc] ? cycle + knob_delay : last_due[vc] + 1;
      item.list = choices[pick];
      item.egress = choice_egress[pick];
      last_due[vc] = item.due;
      in_flight[vc].push_back(item);
    end

    // Accepts for the next cycle
    for (int vc = 0; vc < NUM_VC; vc++) begin
      event_accept[vc] = 1'b0;
      if (in_flight[vc].size() != 0 && in_flight[vc][0].due == cycle + 1) begin
        event_accept[vc] = 1'b1;
        event_accept_item[vc] = in_flight[vc].pop_front();
      end
      acc.acc_valid[vc] <= event_accept[vc];
      if (event_accept[vc]) begin
        item = event_accept_item[vc];
        acc.acc_bcast[vc] <= item.list == BCAST_LIST;
        acc.acc_egress[vc] <= item.list == BCAST_LIST ? PORT_W'(item.egress) : PORT_W'(list_egress(item.list));
        acc.acc_cls[vc] <= item.list == BCAST_LIST ? CLS_P : cls_e'(list_cls(item.list));
        acc.acc_tc[vc] <= item.list == BCAST_LIST ? '0 : TC_W'(list_tc(item.list));
      end
    end
  endtask

  task automatic decide_ready();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      strm_ready[vc] <= chance(knob_ready);
    end
  endtask

  // ONE CYCLE OF THE MODEL
  bit trace;

  task automatic trace_cycle();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (event_write && int'(tlps[event_write_id].vc) == vc) begin
        $display("%0d vc%0d write TLP %0d beat %0d%s", cycle, vc, event_write_id, event_write_beat,
                 event_end && event_end_id == event_write_id ? " end" : "");
      end else if (event_end && int'(tlps[event_end_id].vc) == vc) begin
        $display("%0d vc%0d end TLP %0d", cycle, vc, event_end_id);
      end
      if (voq.enq_valid[vc]) $display("%0d vc%0d enq entry %0d", cycle, vc, voq.enq_entry[vc]);
      if (voq.deq_valid[vc]) begin
        $display("%0d vc%0d deq %0d/%0d bcast %0b killed %0b", cycle, vc, voq.deq_egress[vc], voq.deq_cls[vc],
                 voq.deq_bcast[vc], voq.deq_killed[vc]);
      end
      if (strm_valid[vc]) begin
        $display("%0d vc%0d beat sop %0b eop %0b abort %0b ready %0b", cycle, vc, strm_beat[vc].sop, strm_beat[vc].eop,
                 strm_abort[vc], strm_ready[vc]);
      end
    end
  endtask

  task automatic step();
    if (trace) trace_cycle();
    check_cells();
    watch_frees();
    check_heads();
    check_queued();
    process_writes();
    release_nullified();
    process_pops();
    clear_targets();
    process_streams();
    process_returns();
    drive_ingress();
    decide_accepts();
    decide_ready();
    if (knob_flap != 0) begin
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (int'(rand32() % 1000) < knob_flap && (!up_next[port] || !request_to(port))) up_next[port] = !up_next[port];
      end
    end
    port_up <= up_next;
    up_last = up_cur;
    up_cur  = up_next;
    if (event_write || stat_beats != last_progress) begin
      last_progress = stat_beats;
      stat_stall_cycles = 0;
    end else begin
      stat_stall_cycles++;
    end
  endtask

  // RESET OF THE REFERENCE
  task automatic clear_reference();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      for (int list = 0; list < NUM_LISTS; list++) ref_list[vc][list].delete();
      holding[vc].delete();
      ref_pending[vc]  = '0;
      ref_spares[vc]   = spares_of(vc);
      spare_back[vc]   = 0;
      freed_spares[vc] = 0;
      killed_null[vc].delete();
      killed_err[vc].delete();
      killed_good[vc].delete();
      hold_rise[vc] = -1;
      stream_items[vc].delete();
      stream_beat[vc]  = 0;
      expect_start[vc] = -1;
      in_flight[vc].delete();
      last_due[vc] = 0;
      event_accept[vc] = 1'b0;
      open_id[vc] = -1;
      for (int entry = 0; entry < MAX_ENTRIES; entry++) entry_owner[vc][entry] = -1;
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        credit_hdr[vc][cls]   = 0;
        credit_data[vc][cls]  = 0;
        exp_ret_hdr[vc][cls]  = 0;
        exp_ret_data[vc][cls] = 0;
      end
    end
    drive_id   = -1;
    pending_id = -1;
    fixed_ids.delete();
    event_write = 1'b0;
    event_end   = 1'b0;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    ing.wr_valid <= 1'b0;
    ing.end_valid <= 1'b0;
    acc.acc_valid <= '0;
    strm_ready <= '0;
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
    end
    clear_reference();
    rst_n <= 1'b1;
  endtask

  function automatic bit settled();
    if (event_write || event_end) return 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (event_accept[vc] || stream_items[vc].size() != 0 || in_flight[vc].size() != 0 || killed_err[vc].size() != 0
          || killed_null[vc].size() != 0 || killed_good[vc].size() != 0 || open_id[vc] >= 0)
        return 1'b0;
      for (int list = 0; list < NUM_LISTS; list++) begin
        if (ref_list[vc][list].size() != 0) return 1'b0;
      end
    end
    return drive_id < 0 && pending_id < 0 && fixed_ids.size() == 0 && tlp_count >= gen_target;
  endfunction

  task automatic run_until_settled(input string phase);
    while (!settled()) begin
      @(posedge clk);
      step();
      cycle++;
      if (stat_stall_cycles > STALL_LIMIT) begin
        fail($sformatf("%s: no progress for %0d cycles", phase, STALL_LIMIT));
        $fatal(1, "cps_buf_tb: deadlock");
      end
    end
  endtask

  // FINAL STATE
  task automatic check_drained(input string phase);
    int head_free[NUM_VC];
    int cell_free[NUM_VC];
    repeat (4) begin
      @(posedge clk);
      step();
      cycle++;
    end
    head_free[0] = int'(u_buf.g_vc[0].u_vc.u_store.head_free_count);
    cell_free[0] = int'(u_buf.g_vc[0].u_vc.u_store.cell_free_count);
    head_free[1] = int'(u_buf.g_vc[1].u_vc.u_store.head_free_count);
    cell_free[1] = int'(u_buf.g_vc[1].u_vc.u_store.cell_free_count);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        if (credit_hdr[vc][cls] != 0 || credit_data[vc][cls] != 0) begin
          fail($sformatf(
               "%s: vc %0d class %0d holds %0d/%0d credits not returned",
               phase,
               vc,
               cls,
               credit_hdr[vc][cls],
               credit_data[vc][cls]
               ));
        end
      end
      if (ref_spares[vc] != spares_of(vc)) begin
        fail($sformatf("%s: vc %0d has %0d of %0d spares back", phase, vc, ref_spares[vc], spares_of(vc)));
      end
      if (head_free[vc] != (vc == 0 ? HEAD_ENTRIES_VC0 : HEAD_ENTRIES_VC1)
          || cell_free[vc] != (vc == 0 ? DATA_CELLS_VC0 : DATA_CELLS_VC1)) begin
        fail($sformatf(
             "%s: vc %0d free lists hold %0d entries and %0d cells after draining",
             phase,
             vc,
             head_free[vc],
             cell_free[vc]
             ));
      end
    end
  endtask

  task automatic set_random_knobs();
    knob_vc1 = urange(10, 50);
    knob_bcast = chance(50) ? urange(1, 6) : 0;
    knob_gap = chance(50) ? 0 : urange(5, 40);
    knob_start = chance(30) ? 100 : urange(20, 95);
    knob_accept = chance(30) ? 100 : urange(10, 90);
    knob_ready = chance(30) ? 100 : urange(20, 95);
    knob_delay = urange(1, 3);
    knob_bad = urange(5, 35);
    knob_max_len = chance(20) ? urange(0, 16) : MAX_PAYLOAD_DW;
    knob_single_queue = int'(chance(15));
    knob_cls = -1;
    knob_fixed_len = -1;
    knob_spread = 1'b0;
    knob_flap = knob_bcast != 0 && chance(60) ? urange(5, 60) : 0;
    if (knob_flap == 0) up_next = '1;
  endtask

  // DIRECTED THROUGHPUT RUN
  // Stored TLPs drained with no back-pressure must leave one beat a cycle.
  task automatic throughput_run(input string name, input int count, input int max_len, input int fixed_len,
                                input bit one_queue);
    int first_id;
    int beats;
    knob_vc1 = 0;
    knob_bcast = 0;
    knob_gap = 0;
    knob_start = 100;
    knob_bad = 0;
    knob_max_len = max_len;
    knob_fixed_len = fixed_len;
    knob_single_queue = int'(one_queue);
    knob_spread = !one_queue;
    knob_flap = 0;
    knob_cls = int'(CLS_P);
    knob_ready = 100;
    knob_accept = 100;
    knob_delay = 1;
    accept_enable = 1'b0;
    gen_enable = 1'b1;
    first_id = tlp_count;
    gen_target = tlp_count + count;
    while (tlp_count < gen_target || drive_id >= 0 || pending_id >= 0) begin
      @(posedge clk);
      step();
      cycle++;
      if (stat_stall_cycles > STALL_LIMIT) begin
        $fatal(1, "cps_buf_tb: %s does not fit the advertised credits", name);
      end
    end
    repeat (4) begin
      @(posedge clk);
      step();
      cycle++;
    end
    beats = 0;
    for (int id = first_id; id < tlp_count; id++) beats += tlps[id].written;
    first_out_cycle = -1;
    accept_enable   = 1'b1;
    run_until_settled(name);
    $display("cps_buf_tb: %s: %0d TLPs, %0d beats out in %0d cycles", name, count, beats,
             last_out_cycle - first_out_cycle + 1);
    if (last_out_cycle - first_out_cycle + 1 != beats) begin
      fail($sformatf("%s: %0d beats took %0d cycles", name, beats, last_out_cycle - first_out_cycle + 1));
    end
  endtask

  // WORST PACKING RUN
  // Two cut-through TLPs of the largest size are accepted into a stalled
  // stream and nullified, so they hold their spares. The partner then reuses
  // their credits and fills every class of VC 0 with the TLP sizes that need
  // the most cells for their credits. No allocation may find a free list
  // empty.
  int pack_best  [0:64][0:1024];
  int pack_choice[0:64][0:1024];

  function automatic int cells_for(input int credits, output bit hdr4, output bit td);
    int best;
    int cells;
    best = -1;
    for (int h = 0; h < 2; h++) begin
      for (int t = 0; t < 2; t++) begin
        cells = int'(beats_of(1'(h), LEN_W'(4 * credits), 1'(t))) / 2;
        if (credits == 0) cells = 0;
        if (cells > best) begin
          best = cells;
          hdr4 = 1'(h);
          td   = 1'(t);
        end
      end
    end
    return best;
  endfunction

  task automatic queue_worst_packing(input int cls, output int cells);
    int headers;
    int credits;
    int value;
    int end_credits;
    bit hdr4;
    bit td;
    headers = hdr_limit(0, cls);
    credits = data_limit(0, cls);
    for (int h = 0; h <= headers; h++) begin
      for (int c = 0; c <= credits; c++) begin
        pack_best[h][c] = h == 0 && c == 0 ? 0 : -1;
      end
    end
    for (int h = 0; h < headers; h++) begin
      for (int c = 0; c <= credits; c++) begin
        if (pack_best[h][c] < 0) continue;
        for (int d = 0; d <= 32 && c + d <= credits; d++) begin
          value = pack_best[h][c] + cells_for(d, hdr4, td);
          if (value > pack_best[h+1][c+d]) begin
            pack_best[h+1][c+d]   = value;
            pack_choice[h+1][c+d] = d;
          end
        end
      end
    end
    cells = 0;
    end_credits = 0;
    for (int c = 0; c <= credits; c++) begin
      if (pack_best[headers][c] > cells) begin
        cells = pack_best[headers][c];
        end_credits = c;
      end
    end
    for (int h = headers; h > 0; h--) begin
      value = pack_choice[h][end_credits];
      void'(cells_for(value, hdr4, td));
      void'(make_fixed(cls_e'(cls), LEN_W'(4 * value), hdr4, td, END_GOOD));
      end_credits -= value;
    end
  endtask

  task automatic packing_run();
    int held  [2];
    int cells;
    int total;
    knob_vc1 = 0;
    knob_bcast = 0;
    knob_gap = 0;
    knob_start = 100;
    knob_accept = 100;
    knob_ready = 0;
    knob_delay = 1;
    knob_spread = 1'b0;
    gen_enable = 1'b0;
    accept_enable = 1'b1;
    for (int i = 0; i < 2; i++) begin
      held[i] = make_fixed(CLS_P, LEN_W'(MAX_PAYLOAD_DW), 1'b1, 1'b1, END_NULL);
    end
    gen_target = tlp_count;
    while (tlps[held[1]].end_cycle < 0 || tlps[held[0]].state != TLP_STREAM || tlps[held[1]].state != TLP_STREAM) begin
      @(posedge clk);
      step();
      cycle++;
      if (cycle > 100000) $fatal(1, "cps_buf_tb: nullified TLPs were not accepted");
    end
    total = 0;
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      queue_worst_packing(cls, cells);
      total += cells;
    end
    gen_target = tlp_count;
    $display("cps_buf_tb: worst packing of the advertised credits takes %0d cells", total);
    while (fixed_ids.size() != 0 || drive_id >= 0 || pending_id >= 0) begin
      @(posedge clk);
      step();
      cycle++;
      if (stat_stall_cycles > STALL_LIMIT) $fatal(1, "cps_buf_tb: worst packing does not fit the credits");
    end
    knob_ready = 100;
    run_until_settled("worst packing");
    check_drained("worst packing");
  endtask

  // DIRECTED FREES
  // Accepts and the stream's ready are set by hand here, and the store's own
  // signals only tell whether a sweep reached the case it aims at.
  int watch_fullest;  // free cells left when the store holds all it can, -1 outside that run
  int cover_meet_cells;
  int cover_meet_heads;
  int cover_fullest_tlp;
  int cover_fullest_return;

  function automatic int make_directed(input logic vc, input cls_e cls, input int egress, input int len, input bit hdr4,
                                       input end_status_e status);
    int id;
    id = make_fixed(cls, LEN_W'(len), hdr4, 1'b0, status);
    tlps[id].vc = vc;
    tlps[id].desc.vc = vc;
    tlps[id].desc.egress = PORT_W'(egress);
    tlps[id].desc_par = desc_parity(tlps[id].desc);
    return id;
  endfunction

  function automatic void move_to_egress(input int id, input int egress);
    tlps[id].desc.egress = PORT_W'(egress);
    tlps[id].desc_par = desc_parity(tlps[id].desc);
  endfunction

  // An accept of the head of a queue in the cycle after the coming one
  task automatic inject_accept(input int vc, input int id);
    accept_t item;
    item.due = cycle + 1;
    item.list = list_of(vc, tlps[id].desc);
    item.egress = int'(tlps[id].desc.egress);
    last_due[vc] = item.due;
    in_flight[vc].push_back(item);
  endtask

  task automatic run_cycles(input int count);
    repeat (count) begin
      @(posedge clk);
      step();
      cycle++;
    end
  endtask

  task automatic wait_state(input int id, input tlp_state_e state, input bit ended, input string what);
    int limit;
    limit = cycle + 2000;
    while (tlps[id].state != state || (ended && tlps[id].end_cycle < 0)) begin
      run_cycles(1);
      if (cycle > limit) $fatal(1, "cps_buf_tb: %s never happened", what);
    end
  endtask

  task automatic watch_frees();
    logic stream_free;
    logic cell_pop;
    int   free;
    stream_free = u_buf.g_vc[1].u_vc.u_store.cell_free_valid;
    if (stream_free && u_buf.g_vc[1].u_vc.u_store.walk_push && u_buf.g_vc[1].u_vc.u_store.drop_at_eop) begin
      cover_meet_cells++;
    end
    if (u_buf.g_vc[1].u_vc.u_store.tlp_free_valid && u_buf.g_vc[1].u_vc.u_store.kill_valid
        && u_buf.g_vc[1].u_vc.u_store.drop_at_eop) begin
      cover_meet_heads++;
    end
    cell_pop = u_buf.g_vc[0].u_vc.u_store.cell_alloc;
    free = int'(u_buf.g_vc[0].u_vc.u_store.cell_free_count);
    if (watch_fullest >= 0 && cell_pop && free == watch_fullest + 1) begin
      if (u_buf.g_vc[0].u_vc.u_store.tlp_free_valid) cover_fullest_tlp++;
      if (u_buf.g_vc[0].u_vc.u_store.cell_free_valid) cover_fullest_return++;
    end
  endtask

  // FREES MEETING IN ONE CYCLE
  // On VC1, with its single spare, a killed TLP holds the spare while its
  // cells are walked back, so the TLP after it is stored and forwarded and
  // its nullified end rewinds the cells it took. The stream ends a TLP it
  // held back at a swept cycle, so that its free meets the walker, the
  // killed TLP's pop and the rewind.
  task automatic meet_run(input int drop_beats, input int hold_cycles);
    int x;
    int k;
    int start;
    apply_reset(2);
    knob_vc1 = 100;
    knob_bcast = 0;
    knob_gap = 0;
    knob_start = 100;
    knob_ready = 0;
    knob_delay = 1;
    knob_bad = 0;
    knob_spread = 1'b0;
    gen_enable = 1'b0;
    accept_enable = 1'b0;
    x = make_directed(1'b1, CLS_P, 2, 10 * BEAT_DW - 4, 1'b1, END_GOOD);
    gen_target = tlp_count;
    wait_state(x, TLP_QUEUED, 1'b1, "the held TLP's enqueue");
    inject_accept(1, x);
    wait_state(x, TLP_STREAM, 1'b0, "the held TLP's accept");
    start = cycle;
    k = make_directed(1'b1, CLS_P, 3, 16 * BEAT_DW, 1'b1, END_NULL);
    void'(make_directed(1'b1, CLS_P, 3, BEAT_DW * drop_beats - 4, 1'b1, END_NULL));
    gen_target = tlp_count;
    while (cycle < start + hold_cycles) run_cycles(1);
    knob_ready = 100;
    run_until_settled("frees meeting");
    check_drained("frees meeting");
    if (!tlps[k].cut) fail("frees meeting: the nullified TLP was not cut through");
  endtask

  // LAST FREE CELL
  // VC 0 is filled with the worst packing of its credits while two nullified
  // cut-through TLPs of the largest size wait behind a stored one, so they
  // hold both spares and their cells. The largest TLP of the packing comes
  // last, and a one-cell TLP of the packing is accepted at a swept cycle so
  // that its free meets the allocation that leaves the store at its fullest.
  // That is the last free cell wherever the credits and spares add up to the
  // whole store.
  task automatic last_cell_run(input int offset, input int skew, output int fullest);
    int fill[$];
    int order[$];
    int held_ids[2];
    int blocker;
    int single;
    int last;
    int cells;
    int total;
    int last_odd;
    int accept_at;
    apply_reset(2);
    knob_vc1 = 0;
    knob_bcast = 0;
    knob_gap = 0;
    knob_start = 100;
    knob_ready = 100;
    knob_accept = 100;
    knob_delay = 1;
    knob_bad = 0;
    knob_spread = 1'b0;
    gen_enable = 1'b0;
    accept_enable = 1'b0;
    total = 0;
    for (int cls = 0; cls < NUM_CLS; cls++) begin
      queue_worst_packing(cls, cells);
      total += cells;
    end
    fill = fixed_ids;
    fixed_ids.delete();
    blocker = fill[0];
    single = -1;
    last = -1;
    foreach (fill[i]) begin
      cells = int'(tlps[fill[i]].desc.beats) / 2;
      if (i == 0 || cells == 0) continue;
      if (single < 0 || cells < int'(tlps[single].desc.beats) / 2) single = fill[i];
    end
    foreach (fill[i]) begin
      cells = int'(tlps[fill[i]].desc.beats) / 2;
      if (i == 0 || fill[i] == single) continue;
      if (last < 0 || cells > int'(tlps[last].desc.beats) / 2) last = fill[i];
    end
    move_to_egress(single, 2);
    for (int i = 0; i < 2; i++) begin
      held_ids[i] = make_fixed(CLS_P, LEN_W'(MAX_PAYLOAD_DW), 1'b1, 1'b1, END_NULL);
      total += int'(tlps[held_ids[i]].desc.beats) / 2;
    end
    fixed_ids.delete();
    order = {blocker, held_ids[0], held_ids[1], single};
    foreach (fill[i]) begin
      if (!(fill[i] inside {blocker, single, last})) order.push_back(fill[i]);
    end
    fixed_ids = order;
    gen_target = tlp_count;
    fullest = DATA_CELLS_VC0 - total;
    watch_fullest = fullest;

    // The skew moves the last TLP against the data store's read cycles
    while (fixed_ids.size() != 0 || pending_id >= 0 || drive_id >= 0) run_cycles(1);
    run_cycles(skew);
    fixed_ids.push_back(last);

    wait_state(last, TLP_WRITING, 1'b0, "the last TLP's sop");
    last_odd = int'(tlps[last].desc.beats) - 1;
    if (last_odd % 2 == 0) last_odd--;
    accept_at = tlps[last].beat_cycle[0] + last_odd + offset;
    while (cycle + 1 < accept_at) run_cycles(1);
    inject_accept(0, single);
    run_cycles(8);
    watch_fullest = -1;
    accept_enable = 1'b1;
    run_until_settled("last free cell");
    check_drained("last free cell");
    for (int i = 0; i < 2; i++) begin
      if (!tlps[held_ids[i]].cut) fail("last free cell: a nullified TLP was not cut through");
    end
  endtask

  // BROADCAST TARGET SETS
  // A broadcast written with a set of downstream ports reported up, on either store VC
  function automatic int make_bcast(input logic vc, input int len);
    int id;
    id = make_fixed(CLS_P, LEN_W'(len), 1'b1, 1'b0, END_GOOD);
    tlps[id].vc = vc;
    tlps[id].desc.vc = vc;
    tlps[id].desc.egress = '0;
    tlps[id].desc.bcast = 1'b1;
    tlps[id].desc_par = desc_parity(tlps[id].desc);
    return id;
  endfunction

  task automatic quiet_knobs();
    knob_vc1 = 0;
    knob_bcast = 0;
    knob_gap = 0;
    knob_start = 100;
    knob_ready = 100;
    knob_accept = 100;
    knob_delay = 1;
    knob_bad = 0;
    knob_spread = 1'b0;
    knob_flap = 0;
    gen_enable = 1'b0;
  endtask

  function automatic int count_of(input logic [NUM_EGRESS-1:0] set);
    return $countones(set);
  endfunction

  // Copies go to the ports up in the route stage, and none when no port was up. A broadcast with
  // no copy is popped by the buffer, and its entry, cells and credits come back.
  task automatic target_run(input logic [NUM_PORTS-1:0] up, input string name);
    int ids[NUM_VC];
    apply_reset(2);
    quiet_knobs();
    accept_enable = 1'b1;
    up_next = up;
    run_cycles(2);
    for (int vc = 0; vc < NUM_VC; vc++) ids[vc] = make_bcast(1'(vc), 4 * urange(1, 16));
    gen_target = tlp_count;
    run_until_settled(name);
    up_next = '1;
    check_drained(name);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (tlps[ids[vc]].copies_done != count_of(up_set(up))) begin
        fail($sformatf("%s: vc %0d broadcast sent %0d copies for %0d ports up", name, vc, tlps[ids[vc]].copies_done,
                       count_of(up_set(up))));
      end
      if ((up_set(up) == '0) != (tlps[ids[vc]].state == TLP_KILLED)) begin
        fail($sformatf("%s: vc %0d broadcast popped unsent %0b with %0d ports up", name, vc,
                       tlps[ids[vc]].state == TLP_KILLED, count_of(up_set(up))));
      end
    end
  endtask

  // Three broadcasts are linked while no copy is accepted, and the last downstream port goes
  // down for a while. The head keeps its copy for it, the two behind lose theirs, so only the
  // head holds the port's queued bit.
  task automatic stalled_run(input logic vc);
    int ids[3];
    int down;
    down = NUM_PORTS - 1;
    apply_reset(2);
    quiet_knobs();
    accept_enable = 1'b0;
    up_next = '1;
    run_cycles(2);
    for (int i = 0; i < 3; i++) ids[i] = make_bcast(vc, 4 * urange(0, 8));
    gen_target = tlp_count;
    wait_state(ids[2], TLP_QUEUED, 1'b1, "the third broadcast's link");
    run_cycles(4);
    up_next[down] = 1'b0;
    run_cycles(20);
    if (queued[down] !== 1'b1) fail("stalled broadcasts: the head's copy for the port that went down is not held");
    up_next[down] = 1'b1;
    run_cycles(20);
    accept_enable = 1'b1;
    run_until_settled("stalled broadcasts");
    check_drained("stalled broadcasts");
    if (tlps[ids[0]].copies_done != NUM_PORTS - 1) fail("stalled broadcasts: the head lost a copy");
    for (int i = 1; i < 3; i++) begin
      if (tlps[ids[i]].copies_done != NUM_PORTS - 2) begin
        fail($sformatf("stalled broadcasts: broadcast %0d behind the head sent %0d copies", i, tlps[ids[i]].copies_done));
      end
    end
  endtask

  // A broadcast with no target reaches the head while one-beat TLPs are accepted back to back,
  // so its self pop waits, raises the hold and then goes.
  task automatic hold_run(input logic vc);
    int id;
    int holds;
    int limit;
    apply_reset(2);
    quiet_knobs();
    accept_enable = 1'b0;
    up_next = '1;
    for (int i = 0; i < 80; i++) void'(make_directed(vc, CLS_P, 1 + i % NUM_PORTS, 0, 1'b0, END_GOOD));
    gen_target = tlp_count;
    run_cycles(40);
    holds = stat_holds;
    accept_enable = 1'b1;
    up_next = 1;
    id = make_bcast(vc, 0);
    fixed_ids.push_front(fixed_ids.pop_back());
    limit = cycle + 200;
    while (tlps[id].state == TLP_NEW && cycle < limit) run_cycles(1);
    run_cycles(1);
    up_next = '1;
    limit = cycle + 60;
    while (tlps[id].state != TLP_KILLED && cycle < limit) run_cycles(1);
    if (tlps[id].state != TLP_KILLED) fail($sformatf("hold: vc %0d empty broadcast not popped in 60 cycles", vc));
    if (stat_holds == holds) fail($sformatf("hold: vc %0d self pop never raised pop_hold", vc));
    run_until_settled("hold");
    check_drained("hold");
  endtask

  // TEST SEQUENCE
  int   random_tlps;
  int   segment;
  int   fullest;

  // REGISTER FILE DEEPER THAN ONE MACRO
  // The store's own register file fits one macro row, so the row select is
  // exercised here.
  logic ram_done;
  int   ram_errors;
  int   ram_checked;

  ram_deep_harness u_ram_deep (
      .clk    (clk),
      .done   (ram_done),
      .errors (ram_errors),
      .checked(ram_checked)
  );

  // FREE LISTS ALONE
  // The cell list of VC 0 and the head entry list of VC 0 against a set
  // model, with every return port and the rewind meeting a pop of the last
  // free index.
  logic cell_list_done;
  int   cell_list_errors;
  int   cell_list_checked;
  int   cell_list_last;
  logic entry_list_done;
  int   entry_list_errors;
  int   entry_list_checked;
  int   entry_list_last;

  free_list_harness #(
      .DEPTH  (DATA_CELLS_VC0),
      .RETURNS(2),
      .REWIND (1'b1)
  ) u_cell_list (
      .clk             (clk),
      .done            (cell_list_done),
      .errors          (cell_list_errors),
      .checked         (cell_list_checked),
      .last_with_return(cell_list_last)
  );

  free_list_harness #(
      .DEPTH  (HEAD_ENTRIES_VC0),
      .RETURNS(3),
      .REWIND (1'b0)
  ) u_entry_list (
      .clk             (clk),
      .done            (entry_list_done),
      .errors          (entry_list_errors),
      .checked         (entry_list_checked),
      .last_with_return(entry_list_last)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tlps=%d", random_tlps)) random_tlps = 3000;
    trace = $test$plusargs("trace");
    if (random_tlps > MAX_TLPS - 200) random_tlps = MAX_TLPS - 200;
    rng_state = 64'h9e3779b97f4a7c15 ^ longint'(seed);
    tlps = new[MAX_TLPS];
    errors = 0;
    tlp_count = 0;
    cycle = 0;
    stat_beats = 0;
    stat_tlps_out = 0;
    stat_cut = 0;
    stat_stored = 0;
    stat_dropped = 0;
    stat_killed = 0;
    stat_aborted = 0;
    stat_bcast_copies = 0;
    stat_stall_cycles = 0;
    stat_cell_checks = 0;
    stat_fewest_free = '{DATA_CELLS_VC0, DATA_CELLS_VC1};
    watch_fullest = -1;
    cover_meet_cells = 0;
    cover_meet_heads = 0;
    cover_fullest_tlp = 0;
    cover_fullest_return = 0;
    last_progress = 0;
    first_out_cycle = -1;
    last_out_cycle = -1;
    gen_enable = 1'b0;
    gen_target = 0;
    accept_enable = 1'b0;
    strm_ready = '0;
    up_next = '1;
    up_cur = '1;
    up_last = '1;
    port_up = '1;
    stat_hold_cycles = 0;
    stat_holds = 0;
    stat_bcast_drops = 0;
    stat_partial = 0;
    ing.wr_valid = 1'b0;
    ing.end_valid = 1'b0;
    ing.wr_beat = '0;
    ing.wr_desc = '0;
    ing.wr_desc_par = 1'b0;
    ing.wr_vc = 1'b0;
    ing.end_vc = 1'b0;
    ing.end_status = END_GOOD;
    acc.acc_valid = '0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      acc.acc_egress[vc] = '0;
      acc.acc_cls[vc] = CLS_P;
      acc.acc_tc[vc] = '0;
    end
    acc.acc_bcast = '0;
    rst_n = 1'b0;
    clear_reference();
    apply_reset(4);

    // Latency of one TLP into idle queues, checked by the reference and the
    // accept-to-beat check on the idle stream
    throughput_run("one TLP", 1, 16, 16, 1'b1);
    throughput_run("maximum TLPs", CRD_PD_VC0 / 32 < 10 ? CRD_PD_VC0 / 32 : 10, MAX_PAYLOAD_DW, MAX_PAYLOAD_DW, 1'b1);
    throughput_run("mixed TLPs", 16, 40, -1, 1'b0);
    throughput_run("header-only TLPs", 20, 0, 0, 1'b0);
    packing_run();

    // Frees of the stream, the walker and a rewind in one cycle
    for (int drop_beats = 2; drop_beats <= 6; drop_beats++) begin
      for (int hold_cycles = 8; hold_cycles <= 34; hold_cycles++) meet_run(drop_beats, hold_cycles);
    end
    $display("cps_buf_tb: frees meeting: %0d cycles with three cell returns, %0d with three entry returns",
             cover_meet_cells, cover_meet_heads);
    if (cover_meet_cells == 0 || cover_meet_heads == 0) begin
      fail("frees meeting: the sweep never made the three frees meet");
    end

    // The fullest allocation meets the free of a TLP
    for (int skew = 0; skew < 2; skew++) begin
      for (int offset = -12; offset <= 4; offset++) last_cell_run(offset, skew, fullest);
    end
    $display(
        "cps_buf_tb: last free cell: %0d cells left at the fullest, taken %0d times as a TLP is freed, %0d as a cell comes back",
        fullest, cover_fullest_tlp, cover_fullest_return);
    if (fullest == 0 && (cover_fullest_tlp == 0 || cover_fullest_return == 0)) begin
      fail("last free cell: the sweep never took the last free cell as a TLP was freed");
    end else if (fullest != 0) begin
      $display("cps_buf_tb: last free cell: out of reach of the advertised credits in this build, list harness only");
    end
    if (cover_fullest_tlp == 0 || cover_fullest_return == 0) begin
      fail("last free cell: the fullest allocation never met a free");
    end

    // Broadcast target sets, with ports down at the route stage and behind a stalled head
    target_run(~NUM_PORTS'(4), "partial targets");
    target_run(NUM_PORTS'(1), "no targets");
    for (int vc = 0; vc < NUM_VC; vc++) begin
      stalled_run(1'(vc));
      hold_run(1'(vc));
    end
    $display("cps_buf_tb: %0d cycles of pop_hold in %0d holds", stat_hold_cycles, stat_holds);

    // Random traffic in segments, each with its own knobs
    apply_reset(2);
    accept_enable = 1'b1;
    gen_enable = 1'b1;
    for (segment = 0; segment * 500 < random_tlps; segment++) begin
      set_random_knobs();
      gen_target = tlp_count + (random_tlps - segment * 500 < 500 ? random_tlps - segment * 500 : 500);
      while (tlp_count < gen_target) begin
        @(posedge clk);
        step();
        cycle++;
        if (stat_stall_cycles > STALL_LIMIT) begin
          $fatal(1, "cps_buf_tb: no progress in segment %0d", segment);
        end
      end
    end
    knob_accept = 100;
    knob_ready  = 100;
    run_until_settled("random");
    check_drained("random");

    // Reset in mid-traffic, then traffic again from the reset state
    set_random_knobs();
    knob_accept = 60;
    gen_target  = tlp_count + 150;
    repeat (400) begin
      @(posedge clk);
      step();
      cycle++;
    end
    apply_reset(2);
    set_random_knobs();
    gen_target = tlp_count + 300;
    run_until_settled("after reset");
    check_drained("after reset");

    $display("cps_buf_tb: seed %0d, %0d TLPs, %0d out (%0d beats, %0d aborted), %0d cut through, %0d stored,", seed,
             tlp_count, stat_tlps_out, stat_beats, stat_aborted, stat_cut, stat_stored);
    $display("cps_buf_tb: %0d dropped, %0d killed, %0d broadcast copies, %0d cycles", stat_dropped, stat_killed,
             stat_bcast_copies, cycle);
    $display("cps_buf_tb: %0d broadcasts with some targets, %0d popped with none, %0d holds", stat_partial,
             stat_bcast_drops, stat_holds);
    if (stat_partial == 0 || stat_bcast_drops == 0 || stat_holds == 0) fail("a broadcast target case was never reached");
    $display("cps_buf_tb: %0d cycles of cell conservation checked, fewest free cells %0d (VC0) and %0d (VC1)",
             stat_cell_checks, stat_fewest_free[0], stat_fewest_free[1]);
    wait (ram_done);
    $display("cps_buf_tb: %0d reads of the deep register file checked", ram_checked);
    wait (cell_list_done && entry_list_done);
    $display(
        "cps_buf_tb: free lists alone: %0d and %0d cycles checked, last index taken with a return %0d and %0d times",
        cell_list_checked, entry_list_checked, cell_list_last, entry_list_last);
    if (cell_list_last == 0 || entry_list_last == 0) begin
      fail("free lists alone: the last free index was never taken in a cycle with a return");
    end
    if (errors != 0 || ram_errors != 0 || ram_checked == 0 || cell_list_errors != 0 || entry_list_errors != 0
        || cell_list_checked == 0 || entry_list_checked == 0) begin
      $fatal(1, "cps_buf_tb: FAILED with %0d errors, %0d in the deep register file, %0d and %0d in the free lists",
             errors, ram_errors, cell_list_errors, entry_list_errors);
    end
    $display("cps_buf_tb: PASSED");
    $finish;
  end

endmodule
