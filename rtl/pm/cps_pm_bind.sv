// Checker binding of power management.
bind cps_pm cps_pm_checker u_pm_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_up    (port_up),
    .link_state (link_state),
    .d3hot      (d3hot),
    .busy       (busy),
    .rx_wake    (rx_wake),
    .refuse     (refuse),
    .l1_enable  (l1_enable),
    .l1_req     (l1_req),
    .l1_ack     (l1_ack),
    .rx_clock_en(rx_clock_en),
    .slot_start (u_slot.slot_start_q),
    .slot_before(u_slot.slot_before_q),
    .leave_bound(u_slot.leave_bound_q)
);
