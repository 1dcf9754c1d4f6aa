// Assertions on the UR set and its handover, bound into cps_buf_ur.
module cps_buf_ur_checker
  import cps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [          NUM_VC-1:0]                 move_valid,
    input logic [          NUM_VC-1:0][HEAD_IDX_W-1:0] move_entry,
    input logic [HEAD_ENTRIES_VC0-1:0]                 set_vc0,
    input logic [HEAD_ENTRIES_VC1-1:0]                 set_vc1,
    input logic [          NUM_VC-1:0]                 read_valid,
    input logic [      HEAD_IDX_W-1:0]                 read_entry,
    input logic [          NUM_VC-1:0]                 release_valid,
    input logic [      HEAD_IDX_W-1:0]                 release_entry,
    input logic [          NUM_VC-1:0]                 release_ready,
    input logic                                        offering,
    input logic                                        ur_valid,
    input logic [               127:0]                 ur_hdr,
    input logic                                        ur_ready
);
  bit reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // An entry is in the set, in the handover or in its queue, never in two of them
  logic [HEAD_ENTRIES_VC0-1:0] set_slot[NUM_VC];

  assign set_slot[0] = set_vc0;
  assign set_slot[1] = HEAD_ENTRIES_VC0'(set_vc1);

  logic [NUM_VC-1:0] busy_vc_q;
  logic [HEAD_IDX_W-1:0] busy_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_vc_q <= '0;
    end else if (read_valid != '0) begin
      busy_vc_q <= read_valid;
    end else if (release_valid != '0 && (release_valid & release_ready) != '0) begin
      busy_vc_q <= '0;
    end
    if (read_valid != '0) begin
      busy_entry_q <= read_entry;
    end
  end

  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    a_move_new :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        move_valid[vc] |-> !set_slot[vc][move_entry[vc]] && !(busy_vc_q[vc] && busy_entry_q == move_entry[vc]))
    else $error("cps_buf_ur: entry %0d of VC%0d moved while already flushed", move_entry[vc], vc);

    a_read_taken_from_set :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_valid[vc] |-> !set_slot[vc][read_entry])
    else $error("cps_buf_ur: header of entry %0d read while it is still in the set", read_entry);
  end

  a_one_vc :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(read_valid) && $onehot0(release_valid))
  else $error("cps_buf_ur: both VCs read or released at once");

  a_release_handed_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_valid != '0 |-> release_valid == busy_vc_q && release_entry == busy_entry_q && !ur_valid)
  else $error("cps_buf_ur: release of an entry that is not the one handed over");

  // HANDOVER
  a_valid_in_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ur_valid |-> offering)
  else $error("cps_buf_ur: handover offered outside its offer state");

  a_handover_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ur_valid && !ur_ready |=> ur_valid && $stable(
      ur_hdr
  ))
  else $error("cps_buf_ur: handover withdrawn or changed before the sink took it");

  a_handover_one_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ur_valid && ur_ready |=> !ur_valid)
  else $error("cps_buf_ur: handover still offered after the sink took it");

endmodule
