// Virtual output queues and the broadcast queue of one store VC, as linked lists of head entries.
module cps_buf_voq
  import cps_pkg::*;
#(
    parameter  int PORT    = 0,
    parameter  int ENTRIES = HEAD_ENTRIES_VC0,
    parameter  int LANES   = 1,                 // queues per egress and class, one per TC on VC1
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // EGRESSES WHOSE NON-POSTED REQUESTS ARE FLUSHED
    input logic [NUM_EGRESS-1:0] flush,

    // ENQUEUE
    input logic                       enq_valid,
    input logic      [   ENTRY_W-1:0] enq_entry,
    input cps_desc_t                  enq_desc,
    input logic                       enq_desc_par,
    input logic      [NUM_EGRESS-1:0] enq_targets,   // broadcast copies to make, from its route stage

    // DOWNSTREAM PORTS REPORTED UP NOW
    input logic [NUM_EGRESS-1:0] up_mask,

    // ENTRY STATE
    input  logic      [ENTRIES-1:0] entry_stored,
    input  logic      [ENTRIES-1:0] entry_killed,
    output logic      [ENTRY_W-1:0] desc_read_entry,
    input  cps_desc_t               desc_read,
    input  logic                    desc_read_par,

    // ACCEPT
    input logic              acc_valid,
    input logic [PORT_W-1:0] acc_egress,
    input cls_e              acc_cls,
    input logic [  TC_W-1:0] acc_tc,
    input logic              acc_bcast,

    // SELF POP OF A KILLED HEAD, A BROADCAST WITH NO TARGET, OR A FLUSHED REQUEST INTO THE UR SET
    output logic               kill_valid,
    output logic [ENTRY_W-1:0] kill_entry,
    output logic               kill_good,   // the entry ended good, so its credits go back
    input  logic               kill_ready,
    output logic               move_valid,
    output logic               pop_hold,

    // POP INTO THE STREAM
    output logic                    pop_valid,
    output logic      [ENTRY_W-1:0] pop_entry,
    output cps_desc_t               pop_desc,
    output logic                    pop_desc_par,
    output logic                    pop_release,   // the last reader of the entry

    // QUEUE HEADS, of the single lane
    output logic                       head_valid   [NUM_EGRESS][NUM_CLS],  // any lane holds a TLP
    output logic      [   ENTRY_W-1:0] head_entry   [NUM_EGRESS][NUM_CLS],
    output cps_desc_t                  head_desc    [NUM_EGRESS][NUM_CLS],
    output logic                       head_stored  [NUM_EGRESS][NUM_CLS],
    output logic                       head_killed  [NUM_EGRESS][NUM_CLS],
    output logic                       bcast_valid,
    output logic      [   ENTRY_W-1:0] bcast_entry,
    output cps_desc_t                  bcast_desc,
    output logic      [NUM_EGRESS-1:0] bcast_pending,
    output logic                       bcast_stored,

    // HEADS OF THE LANES BY ENTRY
    output logic      [ENTRIES-1:0] entry_head,
    output cps_desc_t               entry_desc [ENTRIES],
    output logic      [ENTRIES-1:0] entry_flush,           // a request to a flushed egress, on VC1 only

    // DEQUEUE REPORT
    output logic               deq_valid,
    output logic [ENTRY_W-1:0] deq_entry,
    output logic [ PORT_W-1:0] deq_egress,
    output cls_e               deq_cls,
    output logic [   TC_W-1:0] deq_tc,
    output logic               deq_bcast,
    output logic               deq_killed
);
  localparam int NUM_QUEUES = NUM_EGRESS * NUM_CLS * LANES;
  localparam int NUM_LISTS = NUM_QUEUES + 1;
  localparam int BCAST_LIST = NUM_QUEUES;
  localparam int LIST_W = $clog2(NUM_LISTS);
  localparam int LIST_SLOTS = 1 << LIST_W;  // every list index decodes to an entry
  localparam int COUNT_W = $clog2(ENTRIES + 1);

  // A killed head is popped only after it has shown killed for KILL_AGE
  // cycles before this one, so that no accept granted from an older view of
  // the head can still arrive for it.
  localparam logic [1:0] KILL_AGE = 2'd2;

  // A self pop that has waited this many cycles in a row behind accepts holds the accepts
  localparam int POP_WAIT = 8;
  localparam int WAIT_W = $clog2(POP_WAIT + 1);

  // Only the upstream port receives broadcasts, so only it keeps their target sets
  localparam bit TARGET_SETS = PORT == 0;

  // Downstream ports other than this one
  function automatic logic [NUM_EGRESS-1:0] bcast_targets();
    logic [NUM_EGRESS-1:0] targets;
    targets = '0;
    for (int egress = 1; egress < NUM_PORTS; egress++) begin
      if (egress != PORT) begin
        targets[egress] = 1'b1;
      end
    end
    return targets;
  endfunction

  localparam logic [NUM_EGRESS-1:0] BCAST_TARGETS = bcast_targets();

  function automatic logic [LIST_W-1:0] list_of(input logic [PORT_W-1:0] egress, input cls_e cls,
                                                input logic [TC_W-1:0] tc);
    logic [LIST_W-1:0] lane;
    lane = LANES > 1 ? LIST_W'(tc) : '0;
    return (LIST_W'(egress) * LIST_W'(NUM_CLS) + LIST_W'(cls)) * LIST_W'(LANES) + lane;
  endfunction

  // LIST STATE
  logic [   ENTRY_W-1:0] list_head      [LIST_SLOTS];
  logic [   ENTRY_W-1:0] list_second    [LIST_SLOTS];
  logic [   ENTRY_W-1:0] list_tail      [LIST_SLOTS];
  logic [   COUNT_W-1:0] list_count     [LIST_SLOTS];
  logic [   ENTRY_W-1:0] next_entry     [   ENTRIES];
  logic [           1:0] kill_age       [NUM_QUEUES];
  logic [NUM_EGRESS-1:0] pending;
  logic [LIST_SLOTS-1:0] head_from_enq;
  logic [LIST_SLOTS-1:0] head_from_second;

  // ENQUEUE AND POP SELECTION
  logic [    LIST_W-1:0] enq_list;
  logic [    LIST_W-1:0] acc_list;
  logic [    LIST_W-1:0] kill_list;
  logic [    LIST_W-1:0] pop_list;
  logic                  pop_list_valid;
  logic [NUM_EGRESS-1:0] pending_after;
  logic                  bcast_last;
  logic [   ENTRY_W-1:0] second_after;
  logic                  self_found;
  logic                  self_bcast;
  logic                  self_pop;

  assign enq_list = enq_desc.bcast ? LIST_W'(BCAST_LIST) : list_of(enq_desc.egress, enq_desc.cls, enq_desc.tc);
  assign pending_after = pending & ~(NUM_EGRESS'(1) << acc_egress);
  assign bcast_last = acc_bcast && pending_after == '0;
  assign pop_list_valid = (acc_valid && (!acc_bcast || bcast_last)) || self_pop;

  // The index of the popped list is kept for the checker only
  assign acc_list = acc_bcast ? LIST_W'(BCAST_LIST) : list_of(acc_egress, acc_cls, acc_tc);
  assign pop_list = acc_valid ? acc_list : kill_list;

  // POPPED LIST
  // The accept arrives late, so each list matches its egress, class and TC directly and the list
  // state is read through one-hot selects, with no list index computed on the way.
  logic [LIST_SLOTS-1:0] acc_sel;
  logic [LIST_SLOTS-1:0] pop_sel;
  logic [   ENTRY_W-1:0] acc_head;
  logic [   ENTRY_W-1:0] pop_head;
  logic                  pop_from_second;

  always_comb begin
    acc_sel = '0;
    acc_sel[BCAST_LIST] = acc_bcast;
    for (int egress = 0; egress < NUM_EGRESS; egress++) begin
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          acc_sel[(egress*NUM_CLS+cls)*LANES+lane] = !acc_bcast && acc_egress == PORT_W'(egress)
              && acc_cls == cls_e'(cls) && (LANES == 1 || acc_tc == TC_W'(lane));
        end
      end
    end

    for (int list = 0; list < LIST_SLOTS; list++) begin
      pop_sel[list] = acc_valid ? acc_sel[list] : kill_list == LIST_W'(list);
    end
  end

  // Each list keeps the entry behind its head in a register, so a pop reads
  // only the link after it on the way.
  always_comb begin
    acc_head = '0;
    pop_head = '0;
    desc_read_entry = '0;
    pop_from_second = 1'b0;
    for (int list = 0; list < LIST_SLOTS; list++) begin
      acc_head |= {ENTRY_W{acc_sel[list]}} & list_head[list];
      pop_head |= {ENTRY_W{pop_sel[list]}} & list_head[list];
      desc_read_entry |= {ENTRY_W{pop_sel[list]}} & list_second[list];
      pop_from_second |= pop_sel[list] && head_from_second[list] && list != BCAST_LIST;
    end
  end

  assign second_after = next_entry[desc_read_entry];

  // FLUSHED REQUESTS
  // A non-posted head whose egress is flushed shows as killed, so the ordering unit stops
  // offering it. Once stored it leaves its queue as a killed head does, but keeps its entry,
  // cells and credits in the UR set until its UR record has been handed over.
  logic [NUM_QUEUES-1:0] flush_head;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      flush_head[queue] = list_count[queue] != '0 && (queue / LANES) % NUM_CLS == int'(CLS_NP)
          && flush[queue/(NUM_CLS*LANES)];
    end
  end

  // KILLED HEAD SELECTION
  logic [NUM_QUEUES-1:0] kill_aged;
  logic [NUM_QUEUES-1:0] kill_waiting;  // aged and ready but for the walker
  logic [NUM_QUEUES-1:0] kill_candidate;
  logic                  kill_found;
  logic [    PORT_W-1:0] kill_egress;
  cls_e                  kill_cls;
  logic [      TC_W-1:0] kill_tc;

  // The pop of a broadcast with no copy pending is decided a cycle early, and only while no killed
  // head or flushed request waited in that cycle, so those keep their turn. In its cycle it masks
  // the search at the first gate and adds no level after it. With nothing found the search names
  // the broadcast list and egress 0, which is the upstream port's own egress, the only port with
  // such broadcasts.
  logic bcast_drop;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      kill_aged[queue] = list_count[queue] != '0 && kill_age[queue] == KILL_AGE;
      kill_waiting[queue] = kill_aged[queue]
          && (entry_killed[list_head[queue]] || flush_head[queue] && entry_stored[list_head[queue]]);
      kill_candidate[queue] = !bcast_drop && kill_aged[queue]
          && (entry_killed[list_head[queue]] ? kill_ready : flush_head[queue] && entry_stored[list_head[queue]]);
    end
  end

  always_comb begin
    kill_found = 1'b0;
    kill_list = LIST_W'(BCAST_LIST);
    kill_egress = '0;
    kill_cls = CLS_P;
    kill_tc = '0;
    for (int egress = NUM_EGRESS - 1; egress >= 0; egress--) begin
      for (int cls = NUM_CLS - 1; cls >= 0; cls--) begin
        for (int lane = LANES - 1; lane >= 0; lane--) begin
          if (kill_candidate[(egress*NUM_CLS+cls)*LANES+lane]) begin
            kill_found = 1'b1;
            kill_list = LIST_W'((egress * NUM_CLS + cls) * LANES + lane);
            kill_egress = PORT_W'(egress);
            kill_cls = cls_e'(cls);
            kill_tc = TC_W'(lane);
          end
        end
      end
    end
  end

  assign self_bcast = bcast_drop;
  assign self_found = kill_found || bcast_drop;
  assign kill_entry = list_head[kill_list];
  assign kill_good  = self_bcast;
  assign self_pop   = self_found && !acc_valid;
  assign kill_valid = self_pop && (self_bcast || entry_killed[kill_entry]);
  assign move_valid = self_pop && !self_bcast && !entry_killed[kill_entry];

  // SELF POP WAIT
  logic [WAIT_W-1:0] pop_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !self_found || self_pop) begin
      pop_wait <= '0;
    end else if (pop_wait != WAIT_W'(POP_WAIT)) begin
      pop_wait <= pop_wait + 1'b1;
    end
  end

  assign pop_hold = pop_wait == WAIT_W'(POP_WAIT);

  // LIST UPDATE
  logic [LIST_SLOTS-1:0] enq_here;
  logic [LIST_SLOTS-1:0] pop_here;
  logic                  link_tail;

  always_comb begin
    for (int list = 0; list < LIST_SLOTS; list++) begin
      enq_here[list] = enq_valid && enq_list == LIST_W'(list);
      pop_here[list] = pop_list_valid && pop_sel[list];
    end
  end

  // A list's head is loaded from the enqueue into an empty or emptying list, or from the entry behind it

  always_comb begin
    for (int list = 0; list < LIST_SLOTS; list++) begin
      head_from_enq[list] = enq_here[list]
          && (list_count[list] == '0 || (pop_here[list] && list_count[list] == COUNT_W'(1)));
      head_from_second[list] = pop_here[list] && list_count[list] > COUNT_W'(1);
    end
  end

  // A link written to a tail popped in the same cycle is never read
  assign link_tail = enq_valid && list_count[enq_list] != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int list = 0; list < LIST_SLOTS; list++) begin
        list_head[list]   <= '0;
        list_second[list] <= '0;
        list_tail[list]   <= '0;
        list_count[list]  <= '0;
      end
    end else begin
      for (int list = 0; list < LIST_SLOTS; list++) begin
        if (head_from_enq[list]) begin
          list_head[list] <= enq_entry;
        end else if (head_from_second[list]) begin
          list_head[list] <= desc_read_entry;
        end

        if (pop_here[list] && list_count[list] > COUNT_W'(2)) begin
          list_second[list] <= second_after;
        end else if (enq_here[list] && list_count[list] == (pop_here[list] ? COUNT_W'(2) : COUNT_W'(1))) begin
          list_second[list] <= enq_entry;
        end

        if (enq_here[list]) begin
          list_tail[list] <= enq_entry;
        end
        list_count[list] <= list_count[list] + COUNT_W'(enq_here[list]) - COUNT_W'(pop_here[list]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_tail) begin
      next_entry[list_tail[enq_list]] <= enq_entry;
    end
  end

  // KILL AGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        kill_age[queue] <= '0;
      end
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (pop_here[queue] || list_count[queue] == '0 || !(entry_killed[list_head[queue]] || flush_head[queue])) begin
          kill_age[queue] <= '0;
        end else if (kill_age[queue] != KILL_AGE) begin
          kill_age[queue] <= kill_age[queue] + 1'b1;
        end
      end
    end
  end

  // BROADCAST COPIES
  logic                  bcast_loaded;
  logic [NUM_EGRESS-1:0] head_targets;
  logic [NUM_EGRESS-1:0] entry_targets[ENTRIES];

  assign bcast_loaded = (pop_here[BCAST_LIST] && list_count[BCAST_LIST] != COUNT_W'(1))
      || (enq_here[BCAST_LIST] && (list_count[BCAST_LIST] == '0
      || (pop_here[BCAST_LIST] && list_count[BCAST_LIST] == COUNT_W'(1))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (bcast_loaded) begin
      pending <= head_targets;
    end else if (acc_valid && acc_bcast) begin
      pending <= pending_after;
    end
  end

  // TARGET SETS
  // Each linked broadcast keeps the downstream ports reported up in its route stage. A port that
  // is not reported up leaves every set at once, so a broadcast behind the head never holds its
  // report and never sends it a copy later. The head's pending bit stays, because a grant for it
  // may be in flight. A new head loads its set from the entry behind the old one, which the list
  // keeps in a register, so the load adds no cycle.
  if (TARGET_SETS) begin : g_targets
    always_ff @(posedge clk) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (enq_here[BCAST_LIST] && enq_entry == ENTRY_W'(entry)) begin
          entry_targets[entry] <= enq_targets & up_mask;
        end else begin
          entry_targets[entry] <= entry_targets[entry] & up_mask;
        end
      end
    end

    assign head_targets = (head_from_enq[BCAST_LIST] ? enq_targets : entry_targets[list_second[BCAST_LIST]]) & up_mask;

    // A head with no copy pending stays so until it is popped, so its drop can be decided a cycle
    // ahead. Nothing else pops it while no copy is pending.
    logic bcast_empty_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bcast_empty_q <= 1'b0;
      end else begin
        bcast_empty_q <= list_count[BCAST_LIST] != '0 && pending == '0 && entry_stored[list_head[BCAST_LIST]]
            && !(bcast_drop && !acc_valid) && kill_waiting == '0;
      end
    end

    assign bcast_drop = bcast_empty_q && kill_ready;
  end else begin : g_no_targets
    assign head_targets = BCAST_TARGETS;
    assign bcast_drop   = 1'b0;

    logic unused_waiting;
    assign unused_waiting = ^kill_waiting;

    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      assign entry_targets[entry] = '0;
    end

    logic unused_targets;
    always_comb begin
      unused_targets = ^{enq_targets, up_mask};
      for (int entry = 0; entry < ENTRIES; entry++) begin
        unused_targets ^= ^entry_targets[entry];
      end
    end
  end

  // POP INTO THE STREAM
  assign pop_valid   = acc_valid;
  assign pop_entry   = acc_head;
  assign pop_release = !acc_bcast || bcast_last;

  // DESCRIPTORS
  // A single lane keeps its head's descriptor in a register, loaded from the entry behind it on a
  // pop. Per-TC lanes would need that register in every lane, so they keep one copy per entry
  // instead and read it where a head is used.
  if (LANES == 1) begin : g_list_desc
    cps_desc_t list_desc    [LIST_SLOTS];
    logic      list_desc_par[LIST_SLOTS];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int list = 0; list < LIST_SLOTS; list++) begin
          list_desc[list] <= '0;
          list_desc_par[list] <= 1'b0;
        end
      end else begin
        for (int list = 0; list < LIST_SLOTS; list++) begin
          if (head_from_enq[list]) begin
            list_desc[list] <= enq_desc;
            list_desc_par[list] <= enq_desc_par;
          end else if (head_from_second[list]) begin
            list_desc[list] <= desc_read;
            list_desc_par[list] <= desc_read_par;
          end
        end
      end
    end

    always_comb begin
      pop_desc = '0;
      pop_desc_par = 1'b0;
      for (int list = 0; list < LIST_SLOTS; list++) begin
        pop_desc |= {$bits(cps_desc_t){acc_sel[list]}} & list_desc[list];
        pop_desc_par |= acc_sel[list] && list_desc_par[list];
      end
    end
    assign bcast_desc = list_desc[BCAST_LIST];

    for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_egress
      for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
        localparam int LIST = egress * NUM_CLS + cls;

        assign head_valid[egress][cls] = list_count[LIST] != '0;
        assign head_entry[egress][cls] = list_head[LIST];
        assign head_desc[egress][cls] = list_desc[LIST];
        assign head_stored[egress][cls] = head_valid[egress][cls] && entry_stored[list_head[LIST]];
        assign head_killed[egress][cls] = head_valid[egress][cls] && (entry_killed[list_head[LIST]] || flush_head[LIST]);
      end
    end

    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      assign entry_desc[entry]  = '0;
      assign entry_flush[entry] = 1'b0;
    end

    // The successor's descriptor is read from the store on every pop
    logic unused_lane_inputs;
    assign unused_lane_inputs = ^acc_tc;
  end else begin : g_entry_desc
    cps_desc_t entry_desc_q    [ENTRIES];
    logic      entry_desc_par_q[ENTRIES];

    always_ff @(posedge clk) begin
      if (enq_valid) begin
        entry_desc_q[enq_entry] <= enq_desc;
        entry_desc_par_q[enq_entry] <= enq_desc_par;
      end
    end

    assign pop_desc = entry_desc_q[pop_entry];
    assign pop_desc_par = entry_desc_par_q[pop_entry];
    assign bcast_desc = entry_desc_q[list_head[BCAST_LIST]];

    for (genvar egress = 0; egress < NUM_EGRESS; egress++) begin : g_egress
      for (genvar cls = 0; cls < NUM_CLS; cls++) begin : g_cls
        logic [LANES-1:0] lane_valid;

        for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
          assign lane_valid[lane] = list_count[(egress*NUM_CLS+cls)*LANES+lane] != '0;
        end

        assign head_valid[egress][cls]  = |lane_valid;
        assign head_entry[egress][cls]  = '0;
        assign head_desc[egress][cls]   = '0;
        assign head_stored[egress][cls] = 1'b0;
        assign head_killed[egress][cls] = 1'b0;
      end
    end

    // The ordering unit looks only at queue heads, so a stale descriptor of a free entry is harmless
    logic [(1<<PORT_W)-1:0] flush_slot;  // one slot for every egress number

    assign flush_slot = (1 << PORT_W)'(flush);

    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      assign entry_desc[entry] = entry_desc_q[entry];
      assign entry_flush[entry] = entry_desc_q[entry].cls == CLS_NP && !entry_desc_q[entry].bcast
          && flush_slot[entry_desc_q[entry].egress];
    end

    // Descriptors are never read back from the store
    logic unused_store_read;
    assign unused_store_read = ^{desc_read, desc_read_par};
  end

  // HEADS BY ENTRY
  // The broadcast list is left out, since its head is given on its own.
  logic [ENTRIES-1:0] entry_head_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_head_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (enq_valid && enq_entry == ENTRY_W'(entry)) begin
          entry_head_q[entry] <= head_from_enq[enq_list] && enq_list != LIST_W'(BCAST_LIST);
        end else if (pop_list_valid && pop_from_second && desc_read_entry == ENTRY_W'(entry)) begin
          entry_head_q[entry] <= 1'b1;
        end else if (pop_list_valid && pop_head == ENTRY_W'(entry)) begin
          entry_head_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign entry_head = entry_head_q;

  assign bcast_valid = list_count[BCAST_LIST] != '0;
  assign bcast_entry = list_head[BCAST_LIST];
  assign bcast_pending = bcast_valid ? pending : '0;
  assign bcast_stored = bcast_valid && entry_stored[list_head[BCAST_LIST]];

  // DEQUEUE REPORT
  assign deq_valid = acc_valid || self_pop;
  assign deq_entry = acc_valid ? acc_head : kill_entry;
  assign deq_egress = acc_valid ? acc_egress : kill_egress;
  assign deq_cls = acc_valid ? acc_cls : kill_cls;
  assign deq_tc = LANES == 1 ? '0 : acc_valid ? acc_tc : kill_tc;
  assign deq_bcast = acc_valid ? acc_bcast : self_bcast;
  assign deq_killed = self_pop;

endmodule
