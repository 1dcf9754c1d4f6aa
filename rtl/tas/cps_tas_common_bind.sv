// Binds the stream occupancy checker.
bind cps_tas_common cps_tas_common_checker u_common_checker (
    .clk      (clk),
    .src_rst_n(src_rst_n),
    .accept   (accept),
    .take     (take),
    .take_eop (take_eop),
    .queued   (queued_flat),
    .front    (front_flat)
);
