// Proof harness of one ordering store VC, with a queue model for its VOQ and the posted ordering checker.
module formal_ord_vc
  import cps_pkg::*;
#(
    parameter  int ENTRIES = 4,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input logic clk,

    // ENQUEUE REQUEST
    input logic                    enq_req,
    input logic [       IDX_W-1:0] enq_slot,
    input logic                    enq_egress,
    input cls_e                    enq_cls,
    input logic                    enq_tc,
    input logic                    enq_ro,
    input logic                    enq_ido,
    input logic                    enq_id,
    input logic [             1:0] enq_credits,

    // DEQUEUE REQUEST
    input logic deq_req,
    input logic deq_pick_egress,
    input cls_e deq_pick_cls,

    // SELF POP HOLD, at any time
    input logic pop_hold,

    // EGRESS CREDITS PER LINK VC
    input logic [    NUM_TC-1:0]                          tc_vc1,
    input logic [NUM_EGRESS-1:0]                          vc1_en,
    input logic [    NUM_VC-1:0][NUM_CLS-1:0]             hdr_ok    [NUM_EGRESS],
    input logic [    NUM_VC-1:0][NUM_CLS-1:0][DCRD_W-1:0] data_avail[NUM_EGRESS]
);
  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // QUEUE MODEL
  // Entries to egresses 0 and 1, each queue in enqueue order. A head is
  // dequeued only after it has been eligible, as the scheduler does.
  logic      [ENTRIES-1:0] queued;
  cps_desc_t               entry_desc [ENTRIES];
  logic      [ENTRIES-1:0] older      [ENTRIES];  // older[i][j]: entry i came before entry j
  logic      [ENTRIES-1:0] was_elig;

  logic                    head_valid [NUM_EGRESS][NUM_CLS];
  logic      [  IDX_W-1:0] head_index [NUM_EGRESS][NUM_CLS];
  logic [HEAD_IDX_W-1:0] head_entry[NUM_EGRESS][NUM_CLS];
  cps_desc_t               head_desc  [NUM_EGRESS][NUM_CLS];
  logic                    head_stored[NUM_EGRESS][NUM_CLS];
  logic                    head_killed[NUM_EGRESS][NUM_CLS];

  always_comb begin
    for (int e = 0; e < NUM_EGRESS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        head_valid[e][c] = 1'b0;
        head_index[e][c] = '0;
        for (int i = 0; i < ENTRIES; i++) begin
          logic first;
          first = queued[i] && entry_desc[i].egress == PORT_W'(e) && entry_desc[i].cls == cls_e'(c);
          for (int j = 0; j < ENTRIES; j++) begin
            if (queued[j] && older[j][i] && entry_desc[j].egress == PORT_W'(e) && entry_desc[j].cls == cls_e'(c)) begin
              first = 1'b0;
            end
          end
          if (first) begin
            head_valid[e][c] = 1'b1;
            head_index[e][c] = IDX_W'(i);
          end
        end
        head_entry[e][c]  = HEAD_IDX_W'(head_index[e][c]);
        head_desc[e][c]   = entry_desc[head_index[e][c]];
        head_stored[e][c] = 1'b1;
        head_killed[e][c] = 1'b0;
      end
    end
  end

  cps_desc_t              enq_desc;
  logic                   enq_valid;
  logic                   deq_valid;
  logic      [IDX_W-1:0] deq_index;

  always_comb begin
    enq_desc              = '0;
    enq_desc.egress       = PORT_W'(enq_egress);
    enq_desc.cls          = enq_cls;
    enq_desc.tc           = 3'(enq_tc);
    enq_desc.ro           = enq_ro;
    enq_desc.ido          = enq_ido;
    enq_desc.id           = 16'(enq_id);
    enq_desc.data_credits = DCRD_W'(enq_credits);
  end

  assign enq_valid = enq_req && !queued[enq_slot] && enq_cls != 2'd3;
  assign deq_index = head_index[deq_pick_egress][deq_pick_cls];
  assign deq_valid = deq_req && deq_pick_cls != 2'd3 && head_valid[deq_pick_egress][deq_pick_cls] && was_elig[deq_index];

  logic elig[NUM_EGRESS][NUM_CLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued   <= '0;
      was_elig <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        older[i] <= '0;
        entry_desc[i] <= '0;
      end
    end else begin
      for (int e = 0; e < 2; e++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (elig[e][c] && head_valid[e][c]) was_elig[head_index[e][c]] <= 1'b1;
        end
      end
      if (deq_valid) begin
        queued[deq_index] <= 1'b0;
      end
      if (enq_valid) begin
        queued[enq_slot] <= 1'b1;
        was_elig[enq_slot] <= 1'b0;
        entry_desc[enq_slot] <= enq_desc;
        for (int i = 0; i < ENTRIES; i++) begin
          older[i][enq_slot] <= queued[i];
          older[enq_slot][i] <= 1'b0;
        end
      end
    end
  end

  // DESIGN
  cps_desc_t desc  [NUM_EGRESS][NUM_CLS];
  logic      stored[NUM_EGRESS][NUM_CLS];

  cps_ord_vc #(
      .ENTRIES (ENTRIES),
      .BCAST_EN(1'b0)
  ) u_vc (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (enq_valid),
      .enq_entry    (HEAD_IDX_W'(enq_slot)),
      .enq_desc     (enq_desc),
      .deq_valid    (deq_valid),
      .deq_egress   (PORT_W'(deq_pick_egress)),
      .deq_cls      (deq_pick_cls),
      .deq_bcast    (1'b0),
      .deq_killed   (1'b0),
      .pop_hold     (pop_hold),
      .head_valid   (head_valid),
      .head_entry   (head_entry),
      .head_desc    (head_desc),
      .head_stored  (head_stored),
      .head_killed  (head_killed),
      .bcast_valid  (1'b0),
      .bcast_desc   ('0),
      .bcast_pending('0),
      .bcast_stored (1'b0),
      .tc_vc1       (tc_vc1),
      .vc1_en       (vc1_en),
      .hdr_ok       (hdr_ok),
      .data_avail   (data_avail),
      .elig         (elig),
      .desc         (desc),
      .stored       (stored)
  );

  cps_ord_pass_checker #(
      .ENTRIES(ENTRIES)
  ) u_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .enq_valid (enq_valid),
      .enq_entry (HEAD_IDX_W'(enq_slot)),
      .enq_desc  (enq_desc),
      .deq_valid (deq_valid),
      .deq_egress(PORT_W'(deq_pick_egress)),
      .deq_cls   (deq_pick_cls),
      .deq_bcast (1'b0),
      .deq_killed(1'b0),
      .head_entry(head_entry),
      .elig      (elig)
  );

endmodule
