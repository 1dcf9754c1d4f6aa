// Binds the arbiter checker into every round-robin arbiter.
bind cps_rr_arbiter cps_rr_arbiter_checker #(
    .WIDTH(WIDTH),
    .PICKS(PICKS)
) u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .grant  (grant),
    .take   (take),
    .winner (winner),
    .stay   (stay),
    .pointer(pointer)
);
