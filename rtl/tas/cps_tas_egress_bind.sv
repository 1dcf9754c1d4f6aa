// Binds the checker of the egress bound.
bind cps_tas_egress cps_tas_egress_checker u_egress_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .backlog_dw  (backlog_dw),
    .pending_tlps(pending_tlps_q),
    .lag_sum     (lag_sum),
    .gnt_valid   (gnt.gnt_valid),
    .gnt_acc     (gnt.gnt_acc),
    .gnt_beats   (gnt.gnt_beats),
    .flight_bytes(flight_bytes),
    .ahead       (ahead_q),
    .free        (free_q)
);
