// Virtual output queue state from a port's buffer to its ordering unit.
interface cps_voq_if;
  import cps_pkg::*;

  // ENQUEUE, at most one per store VC a cycle
  logic [NUM_VC-1:0] enq_valid;
  logic [HEAD_IDX_W-1:0] enq_entry[NUM_VC];
  cps_desc_t enq_desc[NUM_VC];

  // DEQUEUE, at most one per store VC a cycle
  logic [NUM_VC-1:0] deq_valid;
  logic [HEAD_IDX_W-1:0] deq_entry[NUM_VC];
  logic [PORT_W-1:0] deq_egress[NUM_VC];
  cls_e deq_cls[NUM_VC];
  logic [TC_W-1:0] deq_tc[NUM_VC];  // TC queue popped on VC1
  logic [NUM_VC-1:0] deq_bcast;  // one copy of the broadcast head sent to deq_egress
  logic [NUM_VC-1:0] deq_killed;  // popped without being sent
  logic [NUM_VC-1:0] pop_hold;  // a self pop has waited POP_WAIT cycles behind accepts

  // QUEUED TLPS, indexed by egress, store VC and class, on VC1 in any TC queue
  logic head_valid[NUM_EGRESS][NUM_VC][NUM_CLS];

  // VC0 QUEUE HEADS, indexed by egress and class
  logic [HEAD_IDX_W-1:0] head_entry[NUM_EGRESS][NUM_CLS];
  cps_desc_t head_desc[NUM_EGRESS][NUM_CLS];
  logic head_stored[NUM_EGRESS][NUM_CLS];  // eop arrived good
  logic head_killed[NUM_EGRESS][NUM_CLS];  // ended nullified or in error before it was sent

  // VC1 ENTRIES, indexed by head entry
  logic [HEAD_ENTRIES_VC1-1:0] tc_head;  // the entry heads its (egress, class, TC) queue
  logic [HEAD_ENTRIES_VC1-1:0] tc_stored;
  logic [HEAD_ENTRIES_VC1-1:0] tc_killed;
  cps_desc_t tc_desc[HEAD_ENTRIES_VC1];

  // BROADCAST QUEUE HEAD
  logic bcast_valid[NUM_VC];
  logic [HEAD_IDX_W-1:0] bcast_entry[NUM_VC];
  cps_desc_t bcast_desc[NUM_VC];
  logic [NUM_EGRESS-1:0] bcast_pending[NUM_VC];  // copies not yet accepted
  logic bcast_stored[NUM_VC];

  modport store(
      output enq_valid,
      output enq_entry,
      output enq_desc,
      output deq_valid,
      output deq_entry,
      output deq_egress,
      output deq_cls,
      output deq_tc,
      output deq_bcast,
      output deq_killed,
      output pop_hold,
      output head_valid,
      output head_entry,
      output head_desc,
      output head_stored,
      output head_killed,
      output tc_head,
      output tc_stored,
      output tc_killed,
      output tc_desc,
      output bcast_valid,
      output bcast_entry,
      output bcast_desc,
      output bcast_pending,
      output bcast_stored
  );

  modport order(
      input enq_valid,
      input enq_entry,
      input enq_desc,
      input deq_valid,
      input deq_entry,
      input deq_egress,
      input deq_cls,
      input deq_tc,
      input deq_bcast,
      input deq_killed,
      input pop_hold,
      input head_valid,
      input head_entry,
      input head_desc,
      input head_stored,
      input head_killed,
      input tc_head,
      input tc_stored,
      input tc_killed,
      input tc_desc,
      input bcast_valid,
      input bcast_entry,
      input bcast_desc,
      input bcast_pending,
      input bcast_stored
  );
endinterface
