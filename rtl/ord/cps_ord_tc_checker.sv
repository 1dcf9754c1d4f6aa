// Assertions on the ordering unit of the VC1 store, whose queues are kept per TC.
module cps_ord_tc_checker
  import cps_pkg::*;
#(
    parameter int                    ENTRIES = HEAD_ENTRIES_VC1,
    parameter int                    IDX_W   = $clog2(ENTRIES),
    parameter logic [NUM_EGRESS-1:0] TARGETS = NUM_EGRESS'((1 << NUM_PORTS) - 2)  // downstream ports
) (
    input logic clk,
    input logic rst_n,

    // QUEUE INTERFACE
    input logic                       enq_valid,
    input logic      [HEAD_IDX_W-1:0] enq_entry,
    input cps_desc_t                  enq_desc,
    input logic                       deq_valid,
    input logic      [HEAD_IDX_W-1:0] deq_entry,
    input logic      [    PORT_W-1:0] deq_egress,
    input cls_e                       deq_cls,
    input logic                       deq_bcast,
    input logic                       deq_killed,
    input logic                       pop_hold,     // registered
    input logic      [   ENTRIES-1:0] entry_head,
    input cps_desc_t                  entry_desc[ENTRIES],
    input logic      [NUM_EGRESS-1:0] bcast_pending,

    // ORDERING STATE
    input logic [ENTRIES-1:0] entry_queued,
    input logic [ENTRIES-1:0] entry_breached,

    // OFFERS
    input logic                  elig       [NUM_EGRESS][NUM_CLS],
    input logic                  offer_bcast[NUM_EGRESS][NUM_CLS],
    input logic      [IDX_W-1:0] offer_entry[NUM_EGRESS][NUM_CLS],
    input cps_desc_t             cand_desc  [NUM_EGRESS][NUM_CLS],
    input logic                  popped     [NUM_EGRESS][NUM_CLS]
);

  // START-UP
  // Checkers are not synthesized, so this flag alone may start from its
  // initializer. It holds every assertion off until reset has been sampled.
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic check_on;
  assign check_on = reset_seen && rst_n;

  // ENQUEUE AND DEQUEUE
  logic unused_desc;
  assign unused_desc = ^enq_desc;

  a_enq_free_entry :
  assert property (@(posedge clk) !check_on || !(enq_valid && !enq_desc.bcast)
      || !entry_queued[enq_entry[IDX_W-1:0]])
  else $error("entry %0d queued again before it left", enq_entry);

  a_deq_queued_entry :
  assert property (@(posedge clk) !check_on || !(deq_valid && !deq_bcast)
      || entry_queued[deq_entry[IDX_W-1:0]] && entry_head[deq_entry[IDX_W-1:0]])
  else $error("dequeue of entry %0d that does not head a TC queue", deq_entry);

  a_deq_names_queue :
  assert property (@(posedge clk) !check_on || !(deq_valid && !deq_bcast)
      || entry_desc[deq_entry[IDX_W-1:0]].egress == deq_egress
      && entry_desc[deq_entry[IDX_W-1:0]].cls == deq_cls)
  else $error("dequeue of entry %0d names another queue", deq_entry);

  // ORDER WITHIN A TC
  // A shadow of the queued TLPs keeps, for each entry, the older TLPs of its egress and TC that it
  // may not pass: those of its own class, and every posted one unless it is a completion with RO,
  // or it carries IDO and no posted TLP ahead of it has its ID. A TLP leaves the sets when it is
  // dequeued, sent or killed. The assertions are single clocked expressions so that the formal
  // harness proves these very lines.
  logic      [ENTRIES-1:0]              shadow_queued;
  logic      [ENTRIES-1:0]              shadow_posted;
  logic      [ PORT_W-1:0]              shadow_egress  [ENTRIES];
  logic      [   TC_W-1:0]              shadow_tc      [ENTRIES];
  cls_e                                 shadow_cls     [ENTRIES];
  logic      [       15:0]              shadow_id      [ENTRIES];
  logic      [ENTRIES-1:0][ENTRIES-1:0] must_wait;
  logic      [ENTRIES-1:0]              shadow_gone;
  logic      [ENTRIES-1:0]              shadow_left;
  logic      [ENTRIES-1:0]              posted_ahead;
  logic      [ENTRIES-1:0]              class_ahead;
  logic      [ENTRIES-1:0]              id_ahead;
  logic                                 may_pass;
  logic      [  IDX_W-1:0]              enq_index;
  logic      [  IDX_W-1:0]              deq_index;
  logic                                 enq_table;
  logic                                 deq_sent;

  assign enq_index = enq_entry[IDX_W-1:0];
  assign deq_index = deq_entry[IDX_W-1:0];
  assign enq_table = enq_valid && !enq_desc.bcast;
  assign deq_sent  = deq_valid && !deq_bcast && !deq_killed;

  always_comb begin
    shadow_gone = '0;
    if (deq_valid && !deq_bcast) shadow_gone[deq_index] = 1'b1;
    shadow_left = shadow_queued & ~shadow_gone;
    for (int j = 0; j < ENTRIES; j++) begin
      logic same_tc;
      same_tc = shadow_left[j] && shadow_egress[j] == enq_desc.egress && shadow_tc[j] == enq_desc.tc;
      posted_ahead[j] = same_tc && shadow_posted[j];
      class_ahead[j] = same_tc && shadow_cls[j] == enq_desc.cls;
      id_ahead[j] = posted_ahead[j] && shadow_id[j] == enq_desc.id;
    end
    may_pass = enq_desc.cls != CLS_P
        && ((enq_desc.cls == CLS_CPL && enq_desc.ro) || (enq_desc.ido && id_ahead == '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_queued <= '0;
      shadow_posted <= '0;
      must_wait     <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        shadow_egress[i] <= '0;
        shadow_tc[i]     <= '0;
        shadow_cls[i]    <= CLS_P;
        shadow_id[i]     <= '0;
      end
    end else begin
      shadow_queued <= shadow_left;
      for (int i = 0; i < ENTRIES; i++) begin
        must_wait[i] <= must_wait[i] & ~shadow_gone;
      end
      if (enq_table) begin
        shadow_queued[enq_index] <= 1'b1;
        shadow_posted[enq_index] <= enq_desc.cls == CLS_P;
        shadow_egress[enq_index] <= enq_desc.egress;
        shadow_tc[enq_index]     <= enq_desc.tc;
        shadow_cls[enq_index]    <= enq_desc.cls;
        shadow_id[enq_index]     <= enq_desc.id;
        must_wait[enq_index]     <= class_ahead | (may_pass ? '0 : posted_ahead);
      end
    end
  end

  a_tc_dispatch_order :
  assert property (@(posedge clk) !check_on || !deq_sent || must_wait[deq_index] == '0)
  else $error("entry %0d left ahead of an older TLP of its TC that it may not pass", deq_index);

  // ORDER AGAINST BROADCASTS
  // Broadcasts leave in their queue's order, so each entry counts the broadcasts queued before it
  // that have not yet retired. A copy of the head broadcast to a port must not pass a posted TLP
  // queued there before the broadcast, and a TLP to a downstream port must not pass a broadcast
  // queued before it whose copy to that port has not left. The second rule holds RO completions
  // and IDO TLPs too, which the ordering table would let pass, because the unit keeps every TLP
  // behind the broadcasts ahead of it.
  localparam int BCNT_W = IDX_W + 2;

  logic [BCNT_W-1:0]  bcast_enqueued;
  logic [BCNT_W-1:0]  bcast_retired;
  logic [BCNT_W-1:0]  bcast_queued;  // after this cycle's retire
  logic [BCNT_W-1:0]  shadow_bcasts [ENTRIES];  // broadcasts queued before the entry, not retired
  logic               bcast_retire;
  logic [ENTRIES-1:0] bcast_ahead;  // a broadcast queued before the entry still owes its port a copy
  logic [ENTRIES-1:0] posted_before;  // a posted entry queued before the head broadcast

  assign bcast_retire = deq_valid && deq_bcast
      && (deq_killed || (bcast_pending & ~(NUM_EGRESS'(1) << deq_egress)) == '0);
  assign bcast_queued = bcast_enqueued - bcast_retired - BCNT_W'(bcast_retire);

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      bcast_ahead[i] = TARGETS[shadow_egress[i]] && (shadow_bcasts[i] >= BCNT_W'(2)
          || (shadow_bcasts[i] == BCNT_W'(1) && bcast_pending[shadow_egress[i]]));
      posted_before[i] = shadow_queued[i] && shadow_posted[i] && shadow_bcasts[i] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bcast_enqueued <= '0;
      bcast_retired  <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        shadow_bcasts[i] <= '0;
      end
    end else begin
      if (enq_valid && enq_desc.bcast) bcast_enqueued <= bcast_enqueued + BCNT_W'(1);
      if (bcast_retire) bcast_retired <= bcast_retired + BCNT_W'(1);
      for (int i = 0; i < ENTRIES; i++) begin
        if (bcast_retire && shadow_bcasts[i] != '0) shadow_bcasts[i] <= shadow_bcasts[i] - BCNT_W'(1);
      end
      if (enq_table) shadow_bcasts[enq_index] <= bcast_queued;
    end
  end

  a_tc_dispatch_after_bcast :
  assert property (@(posedge clk) !check_on || !deq_sent || !bcast_ahead[deq_index])
  else $error("entry %0d left ahead of a broadcast queued before it", deq_index);

  logic [ENTRIES-1:0] copy_blocked;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      copy_blocked[i] = posted_before[i] && shadow_egress[i] == deq_egress;
    end
  end

  a_bcast_copy_order :
  assert property (@(posedge clk) !check_on || !(deq_valid && deq_bcast && !deq_killed) || copy_blocked == '0)
  else $error("broadcast copy to egress %0d left ahead of a posted TLP queued there before it", deq_egress);

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_tc_after_bcast :
    assert property (@(posedge clk) !check_on || !(deq_sent && deq_index == IDX_W'(i)) || entry_breached[i])
    else $error("entry %0d passed a broadcast", i);
  end

  // SELF POP HOLD
  // No offer is eligible in the cycle after a held one, so the accepts stop behind the grants
  // already made.
  logic hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= pop_hold;
    end
  end

  // OFFERS
  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_egress
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      logic             elig_q;
      logic             bcast_q;
      logic [IDX_W-1:0] entry_q;
      logic             popped_q;

      // Last cycle's values, kept in flops rather than $past so that every
      // simulator samples them the same way
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          elig_q   <= 1'b0;
          bcast_q  <= 1'b0;
          entry_q  <= '0;
          popped_q <= 1'b0;
        end else begin
          elig_q   <= elig[e][c];
          bcast_q  <= offer_bcast[e][c];
          entry_q  <= offer_entry[e][c];
          popped_q <= popped[e][c];
        end
      end

      a_offer_held :
      assert property (@(posedge clk) !check_on || !(hold_q && elig[e][c]))
      else $error("egress %0d class %0d offers while a self pop holds the VC", e, c);

      a_offer_is_head :
      assert property (@(posedge clk) !check_on || !(elig[e][c] && !offer_bcast[e][c])
          || entry_queued[offer_entry[e][c]] && entry_head[offer_entry[e][c]]
          && entry_desc[offer_entry[e][c]].egress == PORT_W'(e) && entry_desc[offer_entry[e][c]].cls == cls_e'(c))
      else $error("egress %0d class %0d offers entry %0d, which heads no TC queue of it", e, c, offer_entry[e][c]);

      a_tc_offer_order :
      assert property (@(posedge clk) !check_on || !elig[e][c] || offer_bcast[e][c]
          || must_wait[offer_entry[e][c]] == '0)
      else $error("egress %0d class %0d offers entry %0d ahead of a TLP of its TC that it may not pass", e, c,
                  offer_entry[e][c]);

      logic [ENTRIES-1:0] posted_here;

      always_comb begin
        for (int i = 0; i < ENTRIES; i++) begin
          posted_here[i] = posted_before[i] && shadow_egress[i] == PORT_W'(e);
        end
      end

      a_tc_offer_after_bcast :
      assert property (@(posedge clk) !check_on || !elig[e][c] || offer_bcast[e][c]
          || !bcast_ahead[offer_entry[e][c]])
      else $error("egress %0d class %0d offers entry %0d ahead of a broadcast queued before it", e, c,
                  offer_entry[e][c]);

      a_bcast_offer_order :
      assert property (@(posedge clk) !check_on || !elig[e][c] || !offer_bcast[e][c] || posted_here == '0)
      else $error("egress %0d offers a broadcast copy ahead of a posted TLP queued there before it", e);

      a_offer_desc :
      assert property (@(posedge clk) !check_on || !(elig[e][c] && !offer_bcast[e][c])
          || cand_desc[e][c] == entry_desc[offer_entry[e][c]])
      else $error("egress %0d class %0d offers a descriptor other than its head's", e, c);

      // An eligible offer stays for one more cycle, whatever was popped, and moves to another head
      // only after a cycle in which it was not eligible
      a_offer_changes_masked :
      assert property (@(posedge clk) !check_on || !elig_q
          || offer_bcast[e][c] == bcast_q && (bcast_q || offer_entry[e][c] == entry_q))
      else $error("egress %0d class %0d changed an eligible offer", e, c);

      a_popped_not_eligible :
      assert property (@(posedge clk) !check_on || !(popped_q && elig[e][c]))
      else $error("egress %0d class %0d eligible in the cycle after a pop of its queues", e, c);
    end
  end

endmodule
