// Assertions on the ordering unit of one store VC and on the queue interface it reads.
module cps_ord_checker
  import cps_pkg::*;
#(
    parameter int ENTRIES  = HEAD_ENTRIES_VC0,
    parameter bit BCAST_EN = 1'b1,
    parameter int CNT_W    = $clog2(ENTRIES) + 1
) (
    input logic clk,
    input logic rst_n,

    // QUEUE INTERFACE
    input logic                  enq_valid,
    input logic [HEAD_IDX_W-1:0] enq_entry,
    input logic                  enq_bcast,
    input logic [    PORT_W-1:0] enq_egress,
    input logic                  deq_valid,
    input logic [    PORT_W-1:0] deq_egress,
    input cls_e                  deq_cls,
    input logic                  deq_bcast,
    input logic                  deq_killed,
    input logic                  pop_hold,                            // registered
    input logic                  head_valid   [NUM_EGRESS][NUM_CLS],
    input logic [HEAD_IDX_W-1:0] head_entry   [NUM_EGRESS][NUM_CLS],
    input logic                  head_killed  [NUM_EGRESS][NUM_CLS],
    input logic                  bcast_valid,
    input logic [NUM_EGRESS-1:0] bcast_pending,

    // ORDERING STATE
    input logic               elig          [ NUM_EGRESS][NUM_CLS],
    input logic [ENTRIES-1:0] entry_preached,
    input logic [ENTRIES-1:0] entry_breached,
    input logic [  CNT_W-1:0] posted_enq    [2 ** PORT_W],
    input logic [  CNT_W-1:0] posted_disp   [2 ** PORT_W],

    // REGISTERED CANDIDATE
    input logic      [NUM_EGRESS-1:0] bcast_sel,
    input cps_desc_t                  head_desc   [NUM_EGRESS][NUM_CLS],
    input logic                       head_stored [NUM_EGRESS][NUM_CLS],
    input cps_desc_t                  bcast_desc,
    input logic                       bcast_stored,
    input cps_desc_t                  cand_desc   [NUM_EGRESS][NUM_CLS],
    input logic                       cand_stored [NUM_EGRESS][NUM_CLS]
);

  localparam int IDX_W = $clog2(ENTRIES);

  // START-UP
  // Checkers are not synthesized, so this flag alone may start from its
  // initializer. It holds every assertion off until reset has been sampled,
  // because the design's registers start from any value.
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic deq_sent;
  assign deq_sent = deq_valid && !deq_killed;

  // ENQUEUE
  a_enq_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) enq_valid |-> int'(enq_entry) < ENTRIES)
  else $error("enqueue of entry %0d outside the VC's %0d entries", enq_entry, ENTRIES);

  a_enq_egress_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) enq_valid && !enq_bcast |-> int'(enq_egress) < NUM_EGRESS)
  else $error("enqueue to egress %0d", enq_egress);

  if (!BCAST_EN) begin : g_no_bcast
    a_bcast_upstream_only :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(enq_valid && enq_bcast))
    else $error("broadcast enqueued at a downstream port");
  end

  // DEQUEUE
  a_deq_egress_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) deq_valid |-> int'(deq_egress) < NUM_EGRESS)
  else $error("dequeue from egress %0d", deq_egress);

  a_deq_bcast_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      deq_valid && deq_bcast |-> bcast_valid && (deq_killed || bcast_pending[deq_egress]))
  else $error("broadcast copy to egress %0d that is not pending", deq_egress);

  // POSTED COUNTERS: never more posted TLPs queued than entries
  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_count
    a_posted_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(CNT_W'(posted_enq[e] - posted_disp[e])) <= ENTRIES)
    else $error("posted counters of egress %0d apart by more than the entries", e);
  end

  // SELF POP HOLD
  // No head is eligible in the cycle after a held one, so the accepts stop behind the grants
  // already made.
  logic hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= pop_hold;
    end
  end

  // PER QUEUE
  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_egress
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      logic             popped;
      logic             bcast_copy;
      logic [IDX_W-1:0] head;
      logic             killed;
      logic             live;
      logic             killed_q;
      logic             live_q;
      logic             popped_q;

      assign popped = deq_valid && !deq_bcast && deq_egress == PORT_W'(e) && deq_cls == cls_e'(c);
      assign bcast_copy = c == int'(CLS_P) && deq_valid && deq_bcast && deq_egress == PORT_W'(e);
      assign head = head_entry[e][c][IDX_W-1:0];
      assign killed = head_killed[e][c];
      assign live = head_valid[e][c] && !head_killed[e][c] || (c == int'(CLS_P) && bcast_valid && bcast_pending[e]);

      // Last cycle's values, kept in flops rather than $past so that every
      // simulator samples them the same way
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          killed_q <= 1'b0;
          live_q   <= 1'b0;
          popped_q <= 1'b0;
        end else begin
          killed_q <= killed;
          live_q   <= live;
          popped_q <= popped || bcast_copy;
        end
      end

      a_pop_valid_head :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) popped |-> head_valid[e][c])
      else $error("pop of empty queue egress %0d class %0d", e, c);

      // A killed head popped unsent must have shown killed the cycle before, so
      // that no grant made from an older eligibility can still be in flight.
      a_killed_pop_waits :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) popped && deq_killed |-> killed && killed_q)
      else $error("killed head of egress %0d class %0d popped without waiting a cycle", e, c);

      // ORDERING AT DISPATCH
      if (c == int'(CLS_P)) begin : g_posted
        a_posted_after_bcast :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) popped && deq_sent |-> entry_breached[head])
        else $error("posted TLP to egress %0d passed a broadcast", e);

        a_bcast_after_posted :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            bcast_copy && deq_sent |-> !(head_valid[e][c] && entry_breached[head]))
        else $error("broadcast copy to egress %0d passed a posted TLP", e);
      end else begin : g_request
        a_request_after_posted :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            popped && deq_sent |-> entry_preached[head] && entry_breached[head])
        else $error("class %0d TLP to egress %0d passed a posted TLP", c, e);
      end

      // ELIGIBILITY
      a_elig_live_head :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) elig[e][c] |-> live_q)
      else $error("eligible without a live head, egress %0d class %0d", e, c);

      // REGISTERED CANDIDATE
      // The scheduler reads the descriptor registered with the eligibility, so
      // it must be the live head's whenever the candidate is eligible, and a
      // registered stored bit must still hold.
      cps_desc_t live_desc;
      logic      live_stored;

      assign live_desc   = (c == int'(CLS_P) && bcast_sel[e]) ? bcast_desc : head_desc[e][c];
      assign live_stored = (c == int'(CLS_P) && bcast_sel[e]) ? bcast_stored : head_stored[e][c];

      a_cand_desc_live :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) elig[e][c] |-> cand_desc[e][c] == live_desc)
      else $error("candidate of egress %0d class %0d is not its head", e, c);

      a_cand_stored_live :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          elig[e][c] && cand_stored[e][c] |-> live_stored)
      else $error("candidate of egress %0d class %0d stored early", e, c);

      a_elig_held :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hold_q |-> !elig[e][c])
      else $error("eligible while a self pop holds the VC, egress %0d class %0d", e, c);

      a_elig_masked_after_pop :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) popped_q |-> !elig[e][c])
      else $error("eligible in the cycle after a pop, egress %0d class %0d", e, c);
    end
  end

endmodule
