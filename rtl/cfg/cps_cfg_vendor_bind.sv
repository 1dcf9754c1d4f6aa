// Binds the safety register checker into the vendor capability.
bind cps_cfg_vendor cps_cfg_vendor_checker #(
    .COUNT_W(COUNT_W)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .contain_q      (contain_q),
    .contain_set    (contain_set),
    .contain_clear  (contain_clear),
    .inject_armed   (inject_q.armed),
    .inject_tag     (inject_q.tag),
    .inject_hop     (inject_q.hop),
    .inject_kind    (inject_q.kind),
    .inject_write   (inject_write),
    .inject_made    (inject_made),
    .inject_made_tag(made_tag),
    .count_clear    (count_clear),
    .hdr_count_q    (hdr_count_q),
    .pay_count_q    (pay_count_q)
);
