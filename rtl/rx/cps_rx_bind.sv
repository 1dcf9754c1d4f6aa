// Checker binding of the ingress pipeline.
bind cps_rx cps_rx_checker #(
    .PORT(PORT)
) u_rx_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rx_valid   (rx_valid),
    .rx_ready   (rx_ready),
    .rx_sop     (rx_sop),
    .rx_eop     (rx_eop),
    .rx_dwen    (rx_dwen),
    .rx_nullify (rx_nullify),
    .fc_valid   (fc_valid),
    .fc_ph      (fc_ph),
    .fc_pd      (fc_pd),
    .fc_nph     (fc_nph),
    .fc_npd     (fc_npd),
    .fc_cplh    (fc_cplh),
    .fc_cpld    (fc_cpld),
    .free_hdr   (u_credit.free_hdr),
    .free_data  (u_credit.free_data),
    .wr_valid   (ing.wr_valid),
    .wr_beat    (ing.wr_beat),
    .wr_vc      (ing.wr_vc),
    .wr_desc    (ing.wr_desc),
    .wr_desc_par(ing.wr_desc_par),
    .end_valid  (ing.end_valid),
    .end_vc     (ing.end_vc),
    .end_status (ing.end_status),
    .event_valid(err_event.valid),
    .event_kind (err_event.kind),
    .contain_sop(u_write.sop && contained),
    .silent_beat(u_write.beat_valid && u_write.silent)
);
