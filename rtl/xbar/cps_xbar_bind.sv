// Binds the crossbar checker.
bind cps_xbar cps_xbar_checker #(
    .EGQ_DEPTH  (EGQ_DEPTH),
    .DUE_AGE    (DUE_AGE),
    .HOLD_CYCLES(HOLD_CYCLES)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .src_rst_n     (src_rst_n),
    .gnt           (gnt),
    .acc           (acc),
    .strm          (strm),
    .egr           (egr),
    .err_event     (err_event),
    .acc_win       (acc_win),
    .gnt_acc       (gnt_acc),
    .stream_open   (stream_open),
    .stream_due    (stream_due),
    .stream_hold   (stream_hold),
    .beat_room     (beat_room),
    .tlp_room      (tlp_room),
    .inject_armed  (inject.armed),
    .inject_fresh  (inject.fresh),
    .inject_hop    (inject.hop),
    .inject_fire   (inject_fire),
    .inject_made   (inject_made),
    .out_made      (out_made),
    .in_made       (in_made),
    .tx_event_valid(tx_event_valid),
    .tx_event_ack  (tx_event_ack)
);
