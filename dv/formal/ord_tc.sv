// Proof harness of the VC1 ordering unit, with a model of its TC queues and its bound checker.
module formal_ord_tc
  import cps_pkg::*;
#(
    parameter  int ENTRIES = 4,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,

    // ENQUEUE REQUEST, to egress 0 or 1 and TC 0 or 1
    input logic             enq_req,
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
    input logic             kill_req,
    input logic [IDX_W-1:0] kill_slot,
    input logic [ENTRIES-1:0] stored_in,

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
    desc.egress       = PORT_W'(egress);
    desc.vc           = 1'b1;
    desc.cls          = cls;
    desc.tc           = TC_W'(tc);
    desc.ro           = ro;
    desc.ido          = ido;
    desc.id           = 16'(id);
    desc.data_credits = DCRD_W'(credits);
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
  logic      deq_valid;
  logic      deq_killed;

  assign enq_desc = make_desc(enq_egress, enq_cls, enq_tc, enq_ro, enq_ido, enq_id, enq_credits);
  assign enq_valid = rst_n && enq_req && !queued[enq_slot] && enq_cls != 2'd3;
  assign deq_killed = deq_kill;
  assign deq_valid = rst_n && deq_req && queued[deq_slot] && entry_head[deq_slot]
      && (deq_kill ? killed[deq_slot] : offered[deq_slot]);

  logic elig[NUM_EGRESS][NUM_CLS];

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
      if (deq_valid) begin
        queued[deq_slot] <= 1'b0;
      end
      if (enq_valid) begin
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
      .BCAST_EN(1'b0)
  ) u_tc (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (enq_valid),
      .enq_entry    (HEAD_IDX_W'(enq_slot)),
      .enq_desc     (enq_desc),
      .deq_valid    (deq_valid),
      .deq_entry    (HEAD_IDX_W'(deq_slot)),
      .deq_egress   (PORT_W'(slot_egress[deq_slot])),
      .deq_cls      (slot_cls[deq_slot]),
      .deq_bcast    (1'b0),
      .deq_killed   (deq_killed),
      .entry_head   (entry_head),
      .entry_desc   (entry_desc),
      .entry_stored (stored_in),
      .entry_killed (killed),
      .bcast_valid  (1'b0),
      .bcast_desc   ('0),
      .bcast_pending('0),
      .bcast_stored (1'b0),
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
      .deq_egress    (PORT_W'(slot_egress[deq_slot])),
      .deq_cls       (slot_cls[deq_slot]),
      .deq_bcast     (1'b0),
      .deq_killed    (deq_killed),
      .entry_head    (entry_head),
      .entry_desc    (entry_desc),
      .entry_queued  (u_tc.entry_queued),
      .entry_breached(u_tc.entry_breached),
      .elig          (u_tc.elig_q),
      .offer_bcast   (u_tc.offer_bcast_q),
      .offer_entry   (u_tc.offer_entry_q),
      .cand_desc     (u_tc.desc_q),
      .popped        (u_tc.popped)
  );

endmodule
