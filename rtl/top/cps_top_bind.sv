// Checker bindings of the top level.
bind cps_rst cps_rst_checker #(
    .SETTLE_CYCLES(SETTLE_CYCLES)
) u_rst_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_state  (link_state),
    .queued      (queued),
    .egress_idle (egress_idle),
    .pcie_rst_n  (pcie_rst_n),
    .slice_rst_n (slice_rst_n),
    .port_up     (port_up),
    .link_rst_req(link_rst_req)
);
