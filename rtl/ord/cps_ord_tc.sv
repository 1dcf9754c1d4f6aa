// Ordering state and registered offers of the VC1 store, whose queues are kept per TC.
module cps_ord_tc
  import cps_pkg::*;
#(
    parameter int ENTRIES  = HEAD_ENTRIES_VC1,
    parameter bit BCAST_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ENQUEUE
    input logic                       enq_valid,
    input logic      [HEAD_IDX_W-1:0] enq_entry,
    input cps_desc_t                  enq_desc,

    // DEQUEUE
    input logic                  deq_valid,
    input logic [HEAD_IDX_W-1:0] deq_entry,
    input logic [    PORT_W-1:0] deq_egress,
    input cls_e                  deq_cls,
    input logic                  deq_bcast,
    input logic                  deq_killed,
    input logic                  pop_hold,    // a self pop waits behind accepts

    // TC QUEUE HEADS BY ENTRY
    input logic      [ENTRIES-1:0] entry_head,
    input cps_desc_t               entry_desc  [ENTRIES],
    input logic      [ENTRIES-1:0] entry_stored,
    input logic      [ENTRIES-1:0] entry_killed,

    // BROADCAST QUEUE HEAD
    input logic                       bcast_valid,
    input cps_desc_t                  bcast_desc,
    input logic      [NUM_EGRESS-1:0] bcast_pending,
    input logic                       bcast_stored,

    // EGRESS CREDITS OF THE LINK VC OF THIS STORE
    input logic [NUM_CLS-1:0]             hdr_ok    [NUM_EGRESS],
    input logic [NUM_CLS-1:0][DCRD_W-1:0] data_avail[NUM_EGRESS],

    // SCHEDULES OF THE EGRESSES, for this ingress
    input logic [ NUM_TC-1:0] admit [NUM_EGRESS],
    input logic [NUM_CLS-1:0] refuse[NUM_EGRESS],

    // CANDIDATES
    output logic      elig  [NUM_EGRESS][NUM_CLS],
    output cps_desc_t desc  [NUM_EGRESS][NUM_CLS],
    output logic      stored[NUM_EGRESS][NUM_CLS]
);

  localparam int IDX_W = $clog2(ENTRIES);
  localparam int CNT_W = IDX_W + 1;

  // ENTRY STATE
  logic [ENTRIES-1:0] entry_queued;  // in a TC queue, broadcasts left out
  logic [ENTRIES-1:0] older[ENTRIES];  // entries queued before entry i
  logic [ENTRIES-1:0] wait_for[ENTRIES];  // posted entries that entry i may not pass
  logic [ENTRIES-1:0] refused;  // the guard band held the entry's offer
  logic [CNT_W-1:0] entry_bstamp[ENTRIES];
  logic [ENTRIES-1:0] entry_breached;  // every broadcast queued before it has left for its egress

  // BROADCAST COUNTERS
  logic [CNT_W-1:0] bcast_enq;
  logic [CNT_W-1:0] bcast_free;
  logic [CNT_W-1:0] bcast_free_next;
  logic [NUM_EGRESS-1:0] bcast_done;
  logic bcast_retire;

  // CREDITS AND ADMISSION, registered
  logic [NUM_CLS-1:0] credit_hdr[NUM_EGRESS];
  logic [NUM_CLS-1:0][DCRD_W-1:0] credit_data[NUM_EGRESS];
  logic [NUM_TC-1:0] admit_q[NUM_EGRESS];

  // ENTRY DECODE
  logic [NUM_EGRESS-1:0] entry_to[ENTRIES];
  logic [NUM_CLS-1:0] entry_of[ENTRIES];
  logic [ENTRIES-1:0] entry_posted;
  logic [ENTRIES-1:0] deq_here;
  logic [ENTRIES-1:0] enq_here;
  logic enq_table;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        entry_to[i][e] = entry_desc[i].egress == PORT_W'(e);
      end
      for (int c = 0; c < NUM_CLS; c++) begin
        entry_of[i][c] = entry_desc[i].cls == cls_e'(c);
      end
      entry_posted[i] = entry_queued[i] && entry_desc[i].cls == CLS_P;
      deq_here[i] = deq_valid && !deq_bcast && deq_entry[IDX_W-1:0] == IDX_W'(i);
      enq_here[i] = enq_table && enq_entry[IDX_W-1:0] == IDX_W'(i);
    end
  end

  assign enq_table = enq_valid && !enq_desc.bcast;

  // LOAD ENABLE
  // Credit copies, admission, offers and refusal marks load only while this store VC holds or
  // receives a TLP. An entry is queued a cycle after its enqueue, so it is judged on the copies of
  // the cycle before, and the last entry leaves by a pop, which clears the eligibility that stays
  // loaded.
  logic load_enable;

  assign load_enable = enq_valid || bcast_valid || entry_queued != '0;

  // Entry bits above this store's range and the rest of the descriptor are not needed here
  logic unused_entry_bits;
  assign unused_entry_bits = ^{enq_entry, deq_entry, enq_desc};

  // POSTED TLPS AHEAD OF AN ENQUEUE
  // A request or completion waits for the posted TLPs of its egress and TC queued before it. It
  // waits for none where the ordering table lets it pass: a completion with RO, or a TLP with IDO
  // whose ID no posted TLP ahead of it carries. A posted TLP that leaves in the same cycle is not
  // waited for.
  logic [ENTRIES-1:0] enq_ahead;
  logic [ENTRIES-1:0] enq_same_id;
  logic enq_bypass;

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      enq_ahead[j] = entry_posted[j] && !deq_here[j] && entry_desc[j].egress == enq_desc.egress
          && entry_desc[j].tc == enq_desc.tc;
      enq_same_id[j] = entry_desc[j].id == enq_desc.id;
    end
  end

  assign enq_bypass = (enq_desc.cls == CLS_CPL && enq_desc.ro) || (enq_desc.ido && !(|(enq_ahead & enq_same_id)));

  // ENTRY TABLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_queued <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        older[i]    <= '0;
        wait_for[i] <= '0;
      end
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (enq_here[i]) begin
          entry_queued[i] <= 1'b1;
          older[i] <= ~(ENTRIES'(1) << i);
          wait_for[i] <= (enq_desc.cls == CLS_P || enq_bypass) ? '0 : enq_ahead;
        end else begin
          if (deq_here[i]) begin
            entry_queued[i] <= 1'b0;
          end
          if (enq_table) begin
            older[i][enq_entry[IDX_W-1:0]] <= 1'b0;
          end
          if (deq_valid) begin
            wait_for[i] <= wait_for[i] & ~deq_here;
          end
        end
      end
    end
  end

  // BROADCAST PROGRESS
  assign bcast_free_next = bcast_free + CNT_W'(1);

  always_comb begin
    logic [NUM_EGRESS-1:0] left;
    for (int e = 0; e < NUM_EGRESS; e++) begin
      left[e] = bcast_pending[e] && deq_egress != PORT_W'(e);
      bcast_done[e] = BCAST_EN && bcast_valid && !bcast_pending[e];
    end
    bcast_retire = BCAST_EN && deq_valid && deq_bcast && (deq_killed || left == '0);
  end

  function automatic logic bcast_clear(input logic [CNT_W-1:0] stamp, input logic [NUM_EGRESS-1:0] egress);
    return stamp == bcast_free || (stamp == bcast_free_next && |(bcast_done & egress));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bcast_enq  <= '0;
      bcast_free <= '0;
    end else begin
      if (BCAST_EN && enq_valid && enq_desc.bcast) begin
        bcast_enq <= bcast_enq + CNT_W'(1);
      end
      if (bcast_retire) begin
        bcast_free <= bcast_free_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        entry_bstamp[i] <= '0;
      end
      entry_breached <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (enq_here[i]) begin
          entry_bstamp[i]   <= bcast_enq;
          entry_breached[i] <= bcast_clear(bcast_enq, NUM_EGRESS'(1) << enq_desc.egress);
        end else if (!entry_breached[i] && bcast_clear(entry_bstamp[i], entry_to[i])) begin
          entry_breached[i] <= 1'b1;
        end
      end
    end
  end

  // CREDITS AND ADMISSION
  // Registered for timing. The scheduler checks credits and the guard band exactly at the grant,
  // so a stale view here only delays or wastes a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        credit_hdr[e]  <= '0;
        credit_data[e] <= '0;
        admit_q[e]     <= '0;
      end
    end else if (load_enable) begin
      credit_hdr  <= hdr_ok;
      credit_data <= data_avail;
      admit_q     <= admit;
    end
  end

  // ELIGIBLE TC HEADS
  logic [ENTRIES-1:0] entry_ok;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [NUM_CLS-1:0] hdr;
      logic [ DCRD_W-1:0] data;
      logic [ NUM_TC-1:0] admitted;
      hdr = '0;
      data = '0;
      admitted = '0;
      for (int e = 0; e < NUM_EGRESS; e++) begin
        if (entry_to[i][e]) begin
          hdr = credit_hdr[e];
          admitted = admit[e];
          for (int c = 0; c < NUM_CLS; c++) begin
            if (entry_of[i][c]) begin
              data = credit_data[e][c];
            end
          end
        end
      end
      entry_ok[i] = entry_head[i] && entry_queued[i] && !entry_killed[i]
          && entry_breached[i] && wait_for[i] == '0 && |(hdr & entry_of[i])
          && entry_desc[i].data_credits <= data && admitted[entry_desc[i].tc];
    end
  end

  // BROADCAST COPY
  // A copy may go only when no posted TC head of its egress is older than it. The reached bit of
  // such a head lags the broadcast counter by a cycle, so the counter is compared here as well.
  logic [NUM_EGRESS-1:0] posted_first;
  logic [NUM_EGRESS-1:0] bcast_next;

  always_comb begin
    for (int e = 0; e < NUM_EGRESS; e++) begin
      posted_first[e] = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (entry_head[i] && entry_posted[i] && entry_to[i][e] && (entry_breached[i] || bcast_clear(
                entry_bstamp[i], NUM_EGRESS'(1) << e
            ))) begin
          posted_first[e] = 1'b1;
        end
      end
      bcast_next[e] = BCAST_EN && bcast_valid && bcast_pending[e] && !posted_first[e];
    end
  end

  // OFFERS
  // Each egress and class offers its oldest eligible TC head, one the guard band has not held where
  // there is one. An offer moves to another head only after a cycle in which it was not eligible,
  // so a grant of the old head still sees that head's descriptor and stored bit when it is
  // answered a cycle later. A head popped in this cycle may still be picked, since the dequeue
  // report stays off the search for timing. Its queue is marked popped, so the pick loads as not
  // eligible and is replaced in the next cycle.
  logic                  offer_bcast_q[NUM_EGRESS][NUM_CLS];
  logic      [IDX_W-1:0] offer_entry_q[NUM_EGRESS][NUM_CLS];
  logic                  elig_q       [NUM_EGRESS][NUM_CLS];
  cps_desc_t             desc_q       [NUM_EGRESS][NUM_CLS];
  logic                  stored_q     [NUM_EGRESS][NUM_CLS];
  logic                  bcast_sel    [NUM_EGRESS][NUM_CLS];
  logic      [IDX_W-1:0] entry_sel    [NUM_EGRESS][NUM_CLS];
  logic                  elig_next    [NUM_EGRESS][NUM_CLS];
  logic                  popped       [NUM_EGRESS][NUM_CLS];
  logic                  pop_hold_q;

  // While the buffer holds a self pop, no offer of this VC is made eligible, so the accepts stop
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

  always_comb begin
    for (int e = 0; e < NUM_EGRESS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        logic [ENTRIES-1:0] ready;
        logic [ENTRIES-1:0] pool;
        logic found;
        logic [IDX_W-1:0] oldest;
        logic new_bcast;
        logic new_valid;
        logic changed;
        logic bcast_credit;

        for (int i = 0; i < ENTRIES; i++) begin
          ready[i] = entry_ok[i] && entry_to[i][e] && entry_of[i][c];
        end
        pool   = (|(ready & ~refused)) ? ready & ~refused : ready;

        found  = 1'b0;
        oldest = '0;
        for (int i = 0; i < ENTRIES; i++) begin
          if (pool[i] && !(|(pool & older[i]))) begin
            found  = 1'b1;
            oldest = IDX_W'(i);
          end
        end

        bcast_credit = credit_hdr[e][CLS_P] && bcast_desc.data_credits <= credit_data[e][CLS_P]
            && admit[e][bcast_desc.tc];
        new_bcast = c == int'(CLS_P) && bcast_next[e];
        new_valid = new_bcast ? bcast_credit : found;

        // dispatched heads wait until the successor shows, one cycle after the pop
        if (c == int'(CLS_P)) begin
          popped[e][c] = deq_valid && deq_egress == PORT_W'(e) && (deq_bcast || deq_cls == CLS_P);
          popped[e][c] = popped[e][c] || (bcast_retire && bcast_next[e]);
        end else begin
          popped[e][c] = deq_valid && !deq_bcast && deq_egress == PORT_W'(e) && deq_cls == cls_e'(c);
        end

        changed = new_bcast != offer_bcast_q[e][c] || (!new_bcast && oldest != offer_entry_q[e][c]);

        // A pop of another TC queue of this egress and class must not move an eligible offer,
        // since a grant of it may be answered in the next cycle. So an eligible offer always
        // stays one more cycle, eligible only while nothing changed.
        if (elig_q[e][c]) begin
          bcast_sel[e][c] = offer_bcast_q[e][c];
          entry_sel[e][c] = offer_entry_q[e][c];
          elig_next[e][c] = new_valid && !popped[e][c] && !changed;
        end else begin
          bcast_sel[e][c] = new_bcast;
          entry_sel[e][c] = oldest;
          elig_next[e][c] = new_valid && !popped[e][c];
        end
      end
    end
  end

  // A held offer keeps its head, which is still queued because it was not popped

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
          stored_q[e][c]      <= 1'b0;
          offer_bcast_q[e][c] <= 1'b0;
          offer_entry_q[e][c] <= '0;
        end
      end
    end else if (load_enable) begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          offer_bcast_q[e][c] <= bcast_sel[e][c];
          offer_entry_q[e][c] <= entry_sel[e][c];
          stored_q[e][c]      <= bcast_sel[e][c] ? bcast_stored : entry_stored[entry_sel[e][c]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_enable) begin
      for (int e = 0; e < NUM_EGRESS; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          desc_q[e][c] <= bcast_sel[e][c] ? bcast_desc : entry_desc[entry_sel[e][c]];
        end
      end
    end
  end

  // GUARD BAND REFUSALS
  // A held head gives way to the next eligible one. The marks are dropped when the egress's
  // admission changes, which is where a slot boundary can make the head fit again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused <= '0;
    end else if (load_enable) begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic held;
        logic boundary;
        held = 1'b0;
        boundary = 1'b0;
        for (int e = 0; e < NUM_EGRESS; e++) begin
          boundary = boundary || (entry_to[i][e] && admit[e] != admit_q[e]);
          for (int c = 0; c < NUM_CLS; c++) begin
            held = held || (elig_q[e][c] && !offer_bcast_q[e][c] && offer_entry_q[e][c] == IDX_W'(i) && refuse[e][c]);
          end
        end
        if (enq_here[i] || boundary) begin
          refused[i] <= 1'b0;
        end else if (held) begin
          refused[i] <= 1'b1;
        end
      end
    end
  end

  // CANDIDATES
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
