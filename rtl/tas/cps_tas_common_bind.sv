// Binds the checker of the crossbar queue mirrors.
bind cps_tas_common cps_tas_common_checker u_common_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .src_rst_n   (src_rst_n),
    .accept      (accept),
    .take        (take),
    .take_eop    (take_eop),
    .queued      (queued_flat),
    .front       (front_flat),
    .matched     (matched),
    .moved       (moved),
    .moved_eop   (moved_eop),
    .egress_count(egress_count_flat)
);
