// Assertions on the ordering unit of the VC1 store, whose queues are kept per TC.
module cps_ord_tc_checker
  import cps_pkg::*;
#(
    parameter int ENTRIES = HEAD_ENTRIES_VC1,
    parameter int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // QUEUE INTERFACE
    input logic                       enq_valid,
    input logic      [HEAD_IDX_W-1:0] enq_entry,
    input cps_desc_t                  enq_desc,            // only its broadcast flag is read
    input logic                       deq_valid,
    input logic      [HEAD_IDX_W-1:0] deq_entry,
    input logic      [    PORT_W-1:0] deq_egress,
    input cls_e                       deq_cls,
    input logic                       deq_bcast,
    input logic                       deq_killed,
    input logic      [   ENTRIES-1:0] entry_head,
    input cps_desc_t                  entry_desc[ENTRIES],

    // ORDERING STATE
    input logic [ENTRIES-1:0] entry_queued,
    input logic [ENTRIES-1:0] older         [ENTRIES],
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

  // ENQUEUE AND DEQUEUE
  logic unused_desc;
  assign unused_desc = ^enq_desc;

  a_enq_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enq_valid && !enq_desc.bcast |-> !entry_queued[enq_entry[IDX_W-1:0]])
  else $error("entry %0d queued again before it left", enq_entry);

  a_deq_queued_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      deq_valid && !deq_bcast |-> entry_queued[deq_entry[IDX_W-1:0]] && entry_head[deq_entry[IDX_W-1:0]])
  else $error("dequeue of entry %0d that does not head a TC queue", deq_entry);

  a_deq_names_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      deq_valid && !deq_bcast |-> entry_desc[deq_entry[IDX_W-1:0]].egress == deq_egress
      && entry_desc[deq_entry[IDX_W-1:0]].cls == deq_cls)
  else $error("dequeue of entry %0d names another queue", deq_entry);

  // ORDER WITHIN A TC AT DISPATCH
  // An entry that leaves has no older queued entry of its egress, class and TC, and a request or
  // completion none of its egress and TC that is posted, unless the ordering table lets it pass.
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic [ENTRIES-1:0] same_queue;
    logic [ENTRIES-1:0] posted_same_tc;
    logic               may_pass;

    always_comb begin
      for (int j = 0; j < ENTRIES; j++) begin
        same_queue[j] = entry_queued[j] && entry_desc[j].egress == entry_desc[i].egress
            && entry_desc[j].tc == entry_desc[i].tc && entry_desc[j].cls == entry_desc[i].cls;
        posted_same_tc[j] = entry_queued[j] && entry_desc[j].cls == CLS_P
            && entry_desc[j].egress == entry_desc[i].egress && entry_desc[j].tc == entry_desc[i].tc;
      end
    end

    assign may_pass = (entry_desc[i].cls == CLS_CPL && entry_desc[i].ro) || entry_desc[i].ido;

    a_tc_queue_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        deq_valid && !deq_bcast && deq_entry[IDX_W-1:0] == IDX_W'(i) |-> !(|(same_queue & older[i])))
    else $error("entry %0d left ahead of an older TLP of its TC queue", i);

    a_tc_posted_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        deq_valid && !deq_bcast && !deq_killed && deq_entry[IDX_W-1:0] == IDX_W'(i) && entry_desc[i].cls != CLS_P
        && !may_pass |-> !(|(posted_same_tc & older[i])))
    else $error("entry %0d passed a posted TLP of its TC", i);

    a_tc_after_bcast :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        deq_valid && !deq_bcast && !deq_killed && deq_entry[IDX_W-1:0] == IDX_W'(i) |-> entry_breached[i])
    else $error("entry %0d passed a broadcast", i);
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

      a_offer_is_head :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          elig[e][c] && !offer_bcast[e][c] |-> entry_queued[offer_entry[e][c]] && entry_head[offer_entry[e][c]]
          && entry_desc[offer_entry[e][c]].egress == PORT_W'(e) && entry_desc[offer_entry[e][c]].cls == cls_e'(c))
      else $error("egress %0d class %0d offers entry %0d, which heads no TC queue of it", e, c, offer_entry[e][c]);

      a_offer_desc :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          elig[e][c] && !offer_bcast[e][c] |-> cand_desc[e][c] == entry_desc[offer_entry[e][c]])
      else $error("egress %0d class %0d offers a descriptor other than its head's", e, c);

      // An eligible offer moves to another head only after a cycle in which it was not eligible
      a_offer_changes_masked :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          elig_q && !popped_q |-> offer_bcast[e][c] == bcast_q && (bcast_q || offer_entry[e][c] == entry_q))
      else $error("egress %0d class %0d changed an eligible offer without a pop", e, c);
    end
  end

endmodule
