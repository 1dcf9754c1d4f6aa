// Binds the ordering checker into every store VC of every ordering unit.
bind cps_ord_vc cps_ord_checker #(
    .ENTRIES (ENTRIES),
    .BCAST_EN(BCAST_EN)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .enq_valid     (enq_valid),
    .enq_entry     (enq_entry),
    .enq_bcast     (enq_desc.bcast),
    .enq_egress    (enq_desc.egress),
    .deq_valid     (deq_valid),
    .deq_egress    (deq_egress),
    .deq_cls       (deq_cls),
    .deq_bcast     (deq_bcast),
    .deq_killed    (deq_killed),
    .pop_hold      (pop_hold_q),
    .head_valid    (head_valid),
    .head_entry    (head_entry),
    .head_killed   (head_killed),
    .bcast_valid   (bcast_valid),
    .bcast_pending (bcast_pending),
    .elig          (elig_q),
    .entry_preached(entry_preached),
    .entry_breached(entry_breached),
    .posted_enq    (posted_enq),
    .posted_disp   (posted_disp),
    .bcast_sel     (bcast_sel_q),
    .head_desc     (head_desc),
    .head_stored   (head_stored),
    .bcast_desc    (bcast_desc),
    .bcast_stored  (bcast_stored),
    .cand_desc     (desc_q),
    .cand_stored   (stored_q)
);

// Binds the TC ordering checker into the VC1 store of every ordering unit.
bind cps_ord_tc cps_ord_tc_checker #(
    .ENTRIES(ENTRIES)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .enq_valid     (enq_valid),
    .enq_entry     (enq_entry),
    .enq_desc      (enq_desc),
    .deq_valid     (deq_valid),
    .deq_entry     (deq_entry),
    .deq_egress    (deq_egress),
    .deq_cls       (deq_cls),
    .deq_bcast     (deq_bcast),
    .deq_killed    (deq_killed),
    .pop_hold      (pop_hold_q),
    .entry_head    (entry_head),
    .entry_desc    (entry_desc),
    .bcast_pending (bcast_pending),
    .entry_queued  (entry_queued),
    .entry_breached(entry_breached),
    .elig          (elig_q),
    .offer_bcast   (offer_bcast_q),
    .offer_entry   (offer_entry_q),
    .cand_desc     (desc_q),
    .popped        (popped)
);
