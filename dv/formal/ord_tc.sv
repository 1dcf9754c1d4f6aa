// Proof harness of the VC1 ordering unit, with a model of its TC and broadcast queues and its bound checker.
module formal_ord_tc
  import cps_pkg::*;
#(
    parameter  int ENTRIES = 4,
    parameter  bit BCAST   = 1'b1,  // broadcasts enter, to every downstream port
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,

    // ENQUEUE REQUEST, to egress 1 or 2 and TC 0 or 1, or a broadcast
    input logic             enq_req,
    input logic             enq_bcast,
    input logic [IDX_W-1:0] enq_slot,
    input logic             enq_egress,
    input cls_e             enq_cls,
    input logic             enq_tc,
    input logic             enq_ro,
    input logic             enq_ido,
    input logic             enq_id,
    input logic             enq_credits,

    // DEQUEUE AND KILL REQUESTS
    input logic             deq_req,
    input logic [IDX_W-1:0] deq_slot,
    input logic             deq_kill,
    input logic             deq_copy,         // a copy of the head broadcast instead
    input logic [      1:0] deq_copy_egress,
    input logic             bcast_stored_in,
    input logic             kill_req,
    input logic [IDX_W-1:0] kill_slot,
    input logic [ENTRIES-1:0] stored_in,
    input logic             pop_hold,         // a self pop holds the VC, at any time
    input logic [NUM_EGRESS-1:0] targets_in,  // downstream ports that a new head broadcast goes to

    // EGRESS CREDITS AND SCHEDULES
    input logic [NUM_CLS-1:0]             hdr_ok    [NUM_EGRESS],
    input logic [NUM_CLS-1:0][DCRD_W-1:0] data_avail[NUM_EGRESS],
    input logic [ NUM_TC-1:0]             admit     [NUM_EGRESS],
    input logic [NUM_CLS-1:0]             refuse    [NUM_EGRESS]
);
  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // QUEUE MODEL
  // One queue per egress, class and TC, in enqueue order, as the buffer keeps
  // them. Heads, descriptors and kill marks show from the cycle after the
  // enqueue, pop or kill. A TLP is sent only after the unit has offered it,
  // and a killed head is popped unsent at any time after its mark shows.
  logic [ENTRIES-1:0] queued;
  logic [ENTRIES-1:0] older     [ENTRIES];  // older[i][j]: entry j came before entry i
  logic [ENTRIES-1:0] killed;
  logic [ENTRIES-1:0] offered;
  logic [ENTRIES-1:0] slot_egress;
  cls_e               slot_cls  [ENTRIES];
  logic [ENTRIES-1:0] slot_tc;
  logic [ENTRIES-1:0] slot_ro;
  logic [ENTRIES-1:0] slot_ido;
  logic [ENTRIES-1:0] slot_id;
  logic [ENTRIES-1:0] slot_credits;

  function automatic cps_desc_t make_desc(input logic egress, input cls_e cls, input logic tc, input logic ro,
                                          input logic ido, input logic id, input logic credits);
    cps_desc_t desc;
    desc              = '0;
    desc.egress       = PORT_W'(egress) + PORT_W'(1);
    desc.vc           = 1'b1;
    desc.cls          = cls;
    desc.tc           = TC_W'(tc);
    desc.ro           = ro;
    desc.ido          = ido;
    desc.id           = 16'(id);
    desc.data_credits = DCRD_W'(credits);
    return desc;
  endfunction

  function automatic cps_desc_t make_bcast(input logic tc, input logic credits);
    cps_desc_t desc;
    desc              = '0;
    desc.vc           = 1'b1;
    desc.cls          = CLS_P;
    desc.tc           = TC_W'(tc);
    desc.data_credits = DCRD_W'(credits);
    desc.bcast        = 1'b1;
    return desc;
  endfunction

  cps_desc_t          entry_desc[ENTRIES];
  logic [ENTRIES-1:0] entry_head;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_desc[i] = make_desc(slot_egress[i], slot_cls[i], slot_tc[i], slot_ro[i], slot_ido[i], slot_id[i],
                                slot_credits[i]);
      entry_head[i] = queued[i];
      for (int j = 0; j < ENTRIES; j++) begin
        if (queued[j] && older[i][j] && slot_egress[j] == slot_egress[i] && slot_cls[j] == slot_cls[i]
            && slot_tc[j] == slot_tc[i]) begin
          entry_head[i] = 1'b0;
        end
      end
    end
  end

  cps_desc_t enq_desc;
  logic      enq_valid;
  logic      enq_table;
  logic      enq_queue;
  logic      deq_valid;
  logic      deq_table;
  logic      deq_killed;
  logic      deq_bcast;

  // BROADCAST QUEUE MODEL
  // Two broadcasts at most, each copied to any set of downstream ports. A copy is sent only after
  // the unit has offered it, and the broadcast retires with its last copy. A broadcast with no
  // copy to send is popped unsent and reported on the egress of the upstream port.
  localparam logic [NUM_EGRESS-1:0] TARGETS = NUM_EGRESS'((1 << NUM_PORTS) - 2);

  logic [           1:0] bcast_count;
  logic [           1:0] bcast_tc;  // of the head and the second
  logic [           1:0] bcast_credits;
  logic [NUM_EGRESS-1:0] bcast_pending;
  logic [NUM_EGRESS-1:0] bcast_offered;
  logic                  bcast_valid;
  cps_desc_t             bcast_desc;
  logic [    PORT_W-1:0] copy_egress;
  logic                  bcast_copy;
  logic                  bcast_drop;
  logic [    PORT_W-1:0] deq_egress;
  logic                  bcast_retire;
  logic                  room;

  assign bcast_valid = bcast_count != '0;
  assign bcast_desc = make_bcast(bcast_tc[0], bcast_credits[0]);
  assign copy_egress = PORT_W'(deq_copy_egress);

  assign enq_desc = BCAST && enq_bcast ? make_bcast(enq_tc, enq_credits)
                              : make_desc(enq_egress, enq_cls, enq_tc, enq_ro, enq_ido, enq_id, enq_credits);

  // A broadcast takes a head entry of the store as any TLP does, so the unit's counters never
  // see more TLPs than entries
  assign room = $countones(queued) + int'(bcast_count) < ENTRIES;
  assign enq_table = rst_n && enq_req && !(BCAST && enq_bcast) && !queued[enq_slot] && enq_cls != 2'd3 && room;
  assign enq_queue = BCAST && rst_n && enq_req && enq_bcast && bcast_count != 2'd2 && room;
  assign enq_valid = enq_table || enq_queue;

  assign deq_table = rst_n && deq_req && !deq_copy && queued[deq_slot] && entry_head[deq_slot]
      && (deq_kill ? killed[deq_slot] : offered[deq_slot]);
  assign bcast_copy = rst_n && deq_req && deq_copy && bcast_valid && bcast_pending[copy_egress]
      && bcast_offered[copy_egress];
  assign bcast_drop = rst_n && deq_req && deq_copy && bcast_valid && bcast_pending == '0;
  assign deq_bcast = bcast_copy || bcast_drop;
  assign deq_valid = deq_table || deq_bcast;
  assign deq_killed = (deq_table && deq_kill) || bcast_drop;
  assign deq_egress = bcast_drop ? '0 : bcast_copy ? copy_egress : PORT_W'(slot_egress[deq_slot]) + PORT_W'(1);
  assign bcast_retire = bcast_drop || (bcast_copy && (bcast_pending & ~(NUM_EGRESS'(1) << copy_egress)) == '0);

  logic elig[NUM_EGRESS][NUM_CLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bcast_count   <= '0;
      bcast_tc      <= '0;
      bcast_credits <= '0;
      bcast_pending <= '0;
      bcast_offered <= '0;
    end else begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        if (elig[e][CLS_P] && u_tc.offer_bcast_q[e][CLS_P]) bcast_offered[e] <= 1'b1;
      end
      if (bcast_copy) begin
        bcast_pending[copy_egress] <= 1'b0;
      end
      if (bcast_retire) begin
        bcast_tc[0]      <= bcast_tc[1];
        bcast_credits[0] <= bcast_credits[1];
        bcast_pending    <= bcast_count == 2'd2 ? TARGETS & targets_in : '0;
        bcast_offered    <= '0;
      end
      if (enq_queue) begin
        if (bcast_count == '0 || (bcast_count == 2'd1 && bcast_retire)) begin
          bcast_tc[0]      <= enq_tc;
          bcast_credits[0] <= enq_credits;
          bcast_pending    <= TARGETS & targets_in;
          bcast_offered    <= '0;
        end else begin
          bcast_tc[1]      <= enq_tc;
          bcast_credits[1] <= enq_credits;
        end
      end
      bcast_count <= bcast_count + 2'(enq_queue) - 2'(bcast_retire);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued  <= '0;
      killed  <= '0;
      offered <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        older[i] <= '0;
        slot_cls[i] <= CLS_P;
      end
      slot_egress  <= '0;
      slot_tc      <= '0;
      slot_ro      <= '0;
      slot_ido     <= '0;
      slot_id      <= '0;
      slot_credits <= '0;
    end else begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (elig[e][c] && !u_tc.offer_bcast_q[e][c]) offered[u_tc.offer_entry_q[e][c]] <= 1'b1;
        end
      end
      if (kill_req && queued[kill_slot]) begin
        killed[kill_slot] <= 1'b1;
      end
      if (deq_table) begin
        queued[deq_slot] <= 1'b0;
      end
      if (enq_table) begin
        queued[enq_slot] <= 1'b1;
        killed[enq_slot] <= 1'b0;
        offered[enq_slot] <= 1'b0;
        slot_egress[enq_slot] <= enq_egress;
        slot_cls[enq_slot] <= enq_cls;
        slot_tc[enq_slot] <= enq_tc;
        slot_ro[enq_slot] <= enq_ro;
        slot_ido[enq_slot] <= enq_ido;
        slot_id[enq_slot] <= enq_id;
        slot_credits[enq_slot] <= enq_credits;
        for (int i = 0; i < ENTRIES; i++) begin
          older[enq_slot][i] <= queued[i];
          older[i][enq_slot] <= 1'b0;
        end
      end
    end
  end

  // DESIGN
  cps_desc_t desc  [NUM_EGRESS][NUM_CLS];
  logic      stored[NUM_EGRESS][NUM_CLS];

  cps_ord_tc #(
      .ENTRIES (ENTRIES),
      .BCAST_EN(BCAST)
  ) u_tc (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (enq_valid),
      .enq_entry    (HEAD_IDX_W'(enq_slot)),
      .enq_desc     (enq_desc),
      .deq_valid    (deq_valid),
      .deq_entry    (HEAD_IDX_W'(deq_slot)),
      .deq_egress   (deq_egress),
      .deq_cls      (deq_bcast ? CLS_P : slot_cls[deq_slot]),
      .deq_bcast    (deq_bcast),
      .deq_killed   (deq_killed),
      .pop_hold     (pop_hold),
      .entry_head   (entry_head),
      .entry_desc   (entry_desc),
      .entry_stored (stored_in),
      .entry_killed (killed),
      .bcast_valid  (bcast_valid),
      .bcast_desc   (bcast_desc),
      .bcast_pending(bcast_pending),
      .bcast_stored (bcast_valid && bcast_stored_in),
      .hdr_ok       (hdr_ok),
      .data_avail   (data_avail),
      .admit        (admit),
      .refuse       (refuse),
      .elig         (elig),
      .desc         (desc),
      .stored       (stored)
  );

  cps_ord_tc_checker #(
      .ENTRIES(ENTRIES)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .enq_valid     (enq_valid),
      .enq_entry     (HEAD_IDX_W'(enq_slot)),
      .enq_desc      (enq_desc),
      .deq_valid     (deq_valid),
      .deq_entry     (HEAD_IDX_W'(deq_slot)),
      .deq_egress    (deq_egress),
      .deq_cls       (deq_bcast ? CLS_P : slot_cls[deq_slot]),
      .deq_bcast     (deq_bcast),
      .deq_killed    (deq_killed),
      .pop_hold      (u_tc.pop_hold_q),
      .entry_head    (entry_head),
      .entry_desc    (entry_desc),
      .bcast_pending (bcast_pending),
      .entry_queued  (u_tc.entry_queued),
      .entry_breached(u_tc.entry_breached),
      .elig          (u_tc.elig_q),
      .offer_bcast   (u_tc.offer_bcast_q),
      .offer_entry   (u_tc.offer_entry_q),
      .cand_desc     (u_tc.desc_q),
      .popped        (u_tc.popped)
  );

endmodule
