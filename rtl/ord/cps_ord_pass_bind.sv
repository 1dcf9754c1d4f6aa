// Binds the posted ordering checker into every store VC of every ordering unit.
bind cps_ord_vc cps_ord_pass_checker #(
    .ENTRIES(ENTRIES)
) u_pass_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .enq_valid (enq_valid),
    .enq_entry (enq_entry),
    .enq_desc  (enq_desc),
    .deq_valid (deq_valid),
    .deq_egress(deq_egress),
    .deq_cls   (deq_cls),
    .deq_bcast (deq_bcast),
    .deq_killed(deq_killed),
    .head_entry(head_entry),
    .elig      (elig)
);
