// Ordering state and registered eligibility of the queue heads of one store VC.
module cps_ord_vc
  import cps_pkg::*;
#(
    parameter int ENTRIES  = HEAD_ENTRIES_VC0,
    parameter bit BCAST_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ENQUEUE
    input logic                       enq_valid,
    input logic      [HEAD_IDX_W-1:0] enq_entry,
    input cps_desc_t                  enq_desc,

    // DEQUEUE
    input logic              deq_valid,
    input logic [PORT_W-1:0] deq_egress,
    input cls_e              deq_cls,
    input logic              deq_bcast,
    input logic              deq_killed,
    input logic              pop_hold,    // a self pop waits behind accepts

    // QUEUE HEADS
    input logic                       head_valid [NUM_EGRESS][NUM_CLS],
    input logic      [HEAD_IDX_W-1:0] head_entry [NUM_EGRESS][NUM_CLS],
    input cps_desc_t                  head_desc  [NUM_EGRESS][NUM_CLS],
    input logic                       head_stored[NUM_EGRESS][NUM_CLS],
    input logic                       head_killed[NUM_EGRESS][NUM_CLS],

    // BROADCAST QUEUE HEAD
    input logic                       bcast_valid,
    input cps_desc_t                  bcast_desc,
    input logic      [NUM_EGRESS-1:0] bcast_pending,
    input logic                       bcast_stored,

    // EGRESS CREDITS PER LINK VC, and the map that picks the VC of a head
    input logic [    NUM_TC-1:0]                          tc_vc1,
    input logic [NUM_EGRESS-1:0]                          vc1_en,
    input logic [    NUM_VC-1:0][NUM_CLS-1:0]             hdr_ok    [NUM_EGRESS],
    input logic [    NUM_VC-1:0][NUM_CLS-1:0][DCRD_W-1:0] data_avail[NUM_EGRESS],

    // CANDIDATES
    output logic      elig  [NUM_EGRESS][NUM_CLS],
    output cps_desc_t desc  [NUM_EGRESS][NUM_CLS],
    output logic      stored[NUM_EGRESS][NUM_CLS]
);

  localparam int IDX_W = $clog2(ENTRIES);
  localparam int CNT_W = IDX_W + 1;  // wider than the largest number of posted TLPs queued
  localparam int ID_W = 16;

  // Per egress state spans every egress number, and numbers past the last
  // egress read as constant zero rather than past the end of an array.
  localparam int EGRESS_SLOTS = 2 ** PORT_W;

  // POSTED COUNTERS AND ID SUMMARY per egress
  logic [CNT_W-1:0] posted_enq[EGRESS_SLOTS];
  logic [CNT_W-1:0] posted_disp[EGRESS_SLOTS];
  logic [ID_W-1:0] posted_id[EGRESS_SLOTS];
  logic [EGRESS_SLOTS-1:0] posted_mixed;

  // BROADCAST COUNTERS
  logic [CNT_W-1:0] bcast_enq;
  logic [CNT_W-1:0] bcast_free;
  logic [CNT_W-1:0] bcast_free_next;
  logic [EGRESS_SLOTS-1:0] bcast_done;  // the head broadcast has left for the egress, or never goes there

  // ENTRY TABLE, indexed by head entry
  logic [CNT_W-1:0] entry_pstamp[ENTRIES];
  logic [CNT_W-1:0] entry_bstamp[ENTRIES];
  logic [PORT_W-1:0] entry_egress[ENTRIES];
  logic [ENTRIES-1:0] entry_preached;  // every posted TLP enqueued before it has left
  logic [ENTRIES-1:0] entry_breached;  // every broadcast enqueued before it has left for its egress

  // CREDITS PER LINK VC, registered
  logic [NUM_VC-1:0][NUM_CLS-1:0] credit_hdr[NUM_EGRESS];
  logic [NUM_VC-1:0][NUM_CLS-1:0][DCRD_W-1:0] credit_data[NUM_EGRESS];

  // ELIGIBILITY
  logic pop_hold_q;
  logic elig_next[NUM_EGRESS][NUM_CLS];
  logic elig_q[NUM_EGRESS][NUM_CLS];
  logic [NUM_EGRESS-1:0] posted_first;
  logic [NUM_EGRESS-1:0] bcast_next;
  logic [NUM_EGRESS-1:0] bcast_sel_q;
  cps_desc_t desc_q[NUM_EGRESS][NUM_CLS];  // loaded with elig_q
  logic stored_q[NUM_EGRESS][NUM_CLS];

  // ENQUEUE DECODE
  logic [IDX_W-1:0] enq_index;
  logic [PORT_W-1:0] enq_egress;
  logic enq_table;
  logic enq_posted;
  logic enq_bcast;
  logic [CNT_W-1:0] enq_penq;
  logic [CNT_W-1:0] enq_pdisp;
  logic [CNT_W-1:0] enq_queued;
  logic enq_ido_pass;
  logic enq_bypass;

  assign enq_index = enq_entry[IDX_W-1:0];
  assign enq_egress = enq_desc.egress;
  assign enq_bcast = BCAST_EN && enq_valid && enq_desc.bcast;
  assign enq_table = enq_valid && !enq_desc.bcast;
  assign enq_posted = enq_table && enq_desc.cls == CLS_P;
  assign enq_penq = posted_enq[enq_egress];
  assign enq_pdisp = posted_disp[enq_egress];
  assign enq_queued = enq_penq - enq_pdisp;

  // An IDO request may pass the posted TLPs ahead only while all of them carry one ID unlike its own
  assign enq_ido_pass = enq_desc.ido && enq_queued != '0 && !posted_mixed[enq_egress]
      && posted_id[enq_egress] != enq_desc.id;
  assign enq_bypass = (enq_desc.cls == CLS_CPL && enq_desc.ro) || enq_ido_pass;

  // The rest of the descriptor, and entry bits above a smaller VC's range, are not needed here
  logic unused_enq;
  assign unused_enq = ^{enq_desc, enq_entry};

  // LOAD ENABLE
  // Credit copies, eligibility and candidates load only while this store VC holds or receives a
  // TLP. A head shows a cycle after its enqueue, so it is judged on the copies of the cycle before,
  // and the last head leaves by a pop, which clears the eligibility that stays loaded.
  logic load_enable;

  always_comb begin
    load_enable = enq_valid || bcast_valid;
    for (int e = 0; e < NUM_EGRESS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        load_enable = load_enable || head_valid[e][c];
      end
    end
  end

  // DEQUEUE DECODE
  logic posted_pop;
  logic bcast_retire;

  assign posted_pop = deq_valid && !deq_bcast && deq_cls == CLS_P;

  // The broadcast entry is freed by its last copy, or at once when killed
  always_comb begin
    logic [NUM_EGRESS-1:0] left;
    for (int e = 0; e < NUM_EGRESS; e++) begin
      left[e] = bcast_pending[e] && deq_egress != PORT_W'(e);
    end
    bcast_retire = BCAST_EN && deq_valid && deq_bcast && (deq_killed || left == '0);
  end

  // BROADCAST PROGRESS
  assign bcast_free_next = bcast_free + CNT_W'(1);

  always_comb begin
    bcast_done = '0;
    for (int e = 0; e < NUM_EGRESS; e++) begin
      bcast_done[e] = BCAST_EN && bcast_valid && !bcast_pending[e];
    end
  end

  // Broadcasts enqueued before a TLP of this stamp have left for egress e
  function automatic logic bcast_clear(input logic [CNT_W-1:0] stamp, input logic [PORT_W-1:0] egress);
    return stamp == bcast_free || (stamp == bcast_free_next && bcast_done[egress]);
  endfunction

  // COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < EGRESS_SLOTS; e++) begin
        posted_enq[e]   <= '0;
        posted_disp[e]  <= '0;
        posted_id[e]    <= '0;
        posted_mixed[e] <= 1'b0;
      end
      bcast_enq  <= '0;
      bcast_free <= '0;
    end else begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        if (enq_posted && enq_egress == PORT_W'(e)) begin
          posted_enq[e] <= enq_penq + CNT_W'(1);
          if (enq_queued == '0) begin
            posted_id[e]    <= enq_desc.id;
            posted_mixed[e] <= 1'b0;
          end else if (posted_id[e] != enq_desc.id) begin
            posted_mixed[e] <= 1'b1;
          end
        end
        if (posted_pop && deq_egress == PORT_W'(e)) begin
          posted_disp[e] <= posted_disp[e] + CNT_W'(1);
        end
      end
      if (enq_bcast) begin
        bcast_enq <= bcast_enq + CNT_W'(1);
      end
      if (bcast_retire) begin
        bcast_free <= bcast_free_next;
      end
    end
  end

  // ENTRY TABLE
  // Reached bits compare with the counters every cycle rather than on a pop,
  // so a request enqueued in the cycle of the pop that reaches its stamp is
  // still caught. Counters move by at most one a cycle, so no value is skipped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        entry_pstamp[i] <= '0;
        entry_bstamp[i] <= '0;
        entry_egress[i] <= '0;
      end
      entry_preached <= '0;
      entry_breached <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (enq_table && enq_index == IDX_W'(i)) begin
          entry_pstamp[i]   <= enq_penq;
          entry_bstamp[i]   <= bcast_enq;
          entry_egress[i]   <= enq_egress;
          entry_preached[i] <= enq_penq == enq_pdisp || enq_bypass;
          entry_breached[i] <= bcast_clear(bcast_enq, enq_egress);
        end else begin
          if (!entry_preached[i] && posted_disp[entry_egress[i]] == entry_pstamp[i]) begin
            entry_preached[i] <= 1'b1;
          end
          if (!entry_breached[i] && bcast_clear(entry_bstamp[i], entry_egress[i])) begin
            entry_breached[i] <= 1'b1;
          end
        end
      end
    end
  end

  // CREDITS
  // Registered for timing. The scheduler checks credits exactly at the grant,
  // so a stale view here only delays or wastes one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        credit_hdr[e]  <= '0;
        credit_data[e] <= '0;
      end
    end else if (load_enable) begin
      credit_hdr  <= hdr_ok;
      credit_data <= data_avail;
    end
  end

  // ELIGIBILITY
  // A broadcast copy may go only when the posted head is not older than it. The
  // reached bit of that head lags the broadcast counter by a cycle, so the
  // counter is compared here as well, or a copy could pass it in that cycle.
  always_comb begin
    for (int e = 0; e < NUM_EGRESS; e++) begin
      logic [IDX_W-1:0] posted_head;
      posted_head = head_entry[e][CLS_P][IDX_W-1:0];
      posted_first[e] = head_valid[e][CLS_P] &&
          (entry_breached[posted_head] || bcast_clear(entry_bstamp[posted_head], PORT_W'(e)));
      bcast_next[e] = BCAST_EN && bcast_valid && bcast_pending[e] && !posted_first[e];
    end
  end

  // A head leaves on VC1 where its TC maps to VC1 and the egress has VC1 enabled, so the heads of
  // one queue and the copies of one broadcast may draw on either VC. Both VCs are compared and the
  // TC picks one, which keeps the TC lookup off the path of the compare.
  always_comb begin
    for (int e = 0; e < NUM_EGRESS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        logic [IDX_W-1:0] head;
        logic order_ok;
        logic [NUM_VC-1:0] head_fits;
        logic [NUM_VC-1:0] bcast_fits;
        logic credit_ok;
        logic popped;

        head = head_entry[e][c][IDX_W-1:0];
        order_ok = entry_breached[head] && (c == int'(CLS_P) || entry_preached[head]);
        for (int v = 0; v < NUM_VC; v++) begin
          head_fits[v]  = credit_hdr[e][v][c] && head_desc[e][c].data_credits <= credit_data[e][v][c];
          bcast_fits[v] = credit_hdr[e][v][c] && bcast_desc.data_credits <= credit_data[e][v][c];
        end
        credit_ok = (c == int'(CLS_P) && bcast_next[e]) ? bcast_fits[tc_vc1[bcast_desc.tc] && vc1_en[e]]
            : head_fits[tc_vc1[head_desc[e][c].tc] && vc1_en[e]];

        // dispatched heads wait until the successor shows, one cycle after the pop
        if (c == int'(CLS_P)) begin
          popped = deq_valid && deq_egress == PORT_W'(e) && (deq_bcast || deq_cls == CLS_P);
          popped = popped || (bcast_retire && bcast_next[e]);
        end else begin
          popped = deq_valid && !deq_bcast && deq_egress == PORT_W'(e) && deq_cls == cls_e'(c);
        end

        if (c == int'(CLS_P) && bcast_next[e]) begin
          elig_next[e][c] = credit_ok && !popped;
        end else begin
          elig_next[e][c] = head_valid[e][c] && !head_killed[e][c] && order_ok && credit_ok && !popped;
        end
      end
    end
  end

  // While the buffer holds a self pop, no head of this VC is made eligible, so the accepts stop
  // once the grants in flight are answered. The hold is registered here and clears the
  // eligibility as the reset does, which keeps it off every path to the outputs and adds no level
  // after elig_next. Nothing is eligible while load_enable is low, so the clear needs no enable.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_hold_q <= 1'b0;
    end else begin
      pop_hold_q <= pop_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pop_hold_q) begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          elig_q[e][c] <= 1'b0;
        end
      end
    end else if (load_enable) begin
      elig_q <= elig_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          stored_q[e][c] <= 1'b0;
        end
      end
      bcast_sel_q <= '0;
    end else if (load_enable) begin
      bcast_sel_q <= bcast_next;
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          stored_q[e][c] <= (c == int'(CLS_P) && bcast_next[e]) ? bcast_stored : head_stored[e][c];
        end
      end
    end
  end

  // CANDIDATES
  // The descriptor and stored bit are registered with the eligibility. A head
  // changes only by a pop, which clears elig_next, so an eligible candidate's
  // descriptor is always the live head's. The stored bit may show a cycle
  // late, which only holds the guard window a cycle longer.
  always_ff @(posedge clk) begin
    if (load_enable) begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          desc_q[e][c] <= (c == int'(CLS_P) && bcast_next[e]) ? bcast_desc : head_desc[e][c];
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_EGRESS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        elig[e][c]   = elig_q[e][c];
        desc[e][c]   = desc_q[e][c];
        stored[e][c] = stored_q[e][c];
      end
    end
  end

endmodule
