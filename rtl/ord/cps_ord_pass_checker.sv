// Posted ordering within a TC of one store VC, bound into cps_ord_vc.
module cps_ord_pass_checker
  import cps_pkg::*;
#(
    parameter  int ENTRIES = HEAD_ENTRIES_VC0,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input logic                       enq_valid,
    input logic      [HEAD_IDX_W-1:0] enq_entry,
    input cps_desc_t                  enq_desc,
    input logic                       deq_valid,
    input logic      [    PORT_W-1:0] deq_egress,
    input cls_e                       deq_cls,
    input logic                       deq_bcast,
    input logic                       deq_killed,
    input logic      [HEAD_IDX_W-1:0] head_entry[NUM_EGRESS][NUM_CLS],
    input logic                       elig      [NUM_EGRESS][NUM_CLS]
);

  // Each queued TLP keeps the set of older posted TLPs to its egress and TC
  // that it may not pass: all of them, unless it is a completion with RO, or
  // it carries IDO and the posted TLP another ID. A posted TLP leaves the sets
  // when it is dequeued, sent or killed, and an entry that is enqueued again
  // holds a new TLP in any case. Broadcasts are not tracked here. The
  // assertions are single clocked expressions so that the formal harness
  // proves these very lines.
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic                             check_on;
  logic      [ENTRIES-1:0]          queued_posted;
  logic      [ PORT_W-1:0]          entry_egress   [ENTRIES];
  logic      [        2:0]          entry_tc       [ENTRIES];
  logic      [       15:0]          entry_id       [ENTRIES];
  logic      [ENTRIES-1:0][ENTRIES-1:0] ahead;
  logic      [ENTRIES-1:0]          deq_ahead;
  logic      [ENTRIES-1:0]          head_ahead     [NUM_EGRESS][NUM_CLS];
  logic      [  IDX_W-1:0]          deq_entry;
  logic      [  IDX_W-1:0]          enq_index;
  logic                             enq_table;
  logic      [ENTRIES-1:0]          posted_gone;
  logic      [ENTRIES-1:0]          posted_left;
  logic      [ENTRIES-1:0]          enq_ahead;

  // Only some descriptor fields and the entry bits of this VC's range are needed
  logic unused_inputs;
  assign unused_inputs = ^{enq_desc, enq_entry};

  assign check_on = reset_seen && rst_n;
  assign deq_entry = head_entry[deq_egress][deq_cls][IDX_W-1:0];
  assign enq_index = enq_entry[IDX_W-1:0];
  assign enq_table = enq_valid && !enq_desc.bcast;
  assign deq_ahead = ahead[deq_entry];

  always_comb begin
    for (int e = 0; e < NUM_EGRESS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        head_ahead[e][c] = ahead[head_entry[e][c][IDX_W-1:0]];
      end
    end
  end

  always_comb begin
    posted_gone = '0;
    if (deq_valid && !deq_bcast && deq_cls == CLS_P) posted_gone[deq_entry] = 1'b1;
    posted_left = queued_posted & ~posted_gone;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      enq_ahead[entry] = posted_left[entry] && entry_egress[entry] == enq_desc.egress && entry_tc[entry] == enq_desc.tc
          && !(enq_desc.cls == CLS_CPL && enq_desc.ro) && !(enq_desc.ido && entry_id[entry] != enq_desc.id);
    end
    enq_ahead[enq_index] = 1'b0;
    if (enq_desc.cls == CLS_P) enq_ahead = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_posted <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        ahead[entry] <= '0;
        entry_egress[entry] <= '0;
        entry_tc[entry] <= '0;
        entry_id[entry] <= '0;
      end
    end else begin
      queued_posted <= posted_left;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        ahead[entry] <= ahead[entry] & ~posted_gone;
        if (enq_table) ahead[entry][enq_index] <= 1'b0;
      end
      if (enq_table) begin
        queued_posted[enq_index] <= enq_desc.cls == CLS_P;
        entry_egress[enq_index] <= enq_desc.egress;
        entry_tc[enq_index] <= enq_desc.tc;
        entry_id[enq_index] <= enq_desc.id;
        ahead[enq_index] <= enq_ahead;
      end
    end
  end

  a_dispatch_after_posted :
  assert property (@(posedge clk) !check_on || !(deq_valid && !deq_killed && !deq_bcast && deq_cls != CLS_P)
      || deq_ahead == '0)
  else $error("class %0d TLP to egress %0d dispatched ahead of an older posted TLP of its TC", deq_cls, deq_egress);

  for (genvar e = 0; e < NUM_EGRESS; e++) begin : g_egress
    for (genvar c = 1; c < NUM_CLS; c++) begin : g_cls
      a_eligible_after_posted :
      assert property (@(posedge clk) !check_on || !elig[e][c] || head_ahead[e][c] == '0)
      else $error("class %0d head to egress %0d eligible ahead of an older posted TLP of its TC", c, e);
    end
  end

endmodule
