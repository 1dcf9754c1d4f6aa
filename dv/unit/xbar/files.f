rtl/common/cps_pkg.sv
rtl/if/cps_grant_if.sv
rtl/if/cps_admit_if.sv
rtl/if/cps_accept_if.sv
rtl/if/cps_stream_if.sv
rtl/if/cps_egress_if.sv
rtl/if/cps_event_if.sv
rtl/if/cps_cand_if.sv
rtl/if/cps_credit_if.sv
rtl/if/cps_route_if.sv
rtl/if/cps_hdr_if.sv
rtl/ram/fakeregfile_32x46.sv
rtl/ram/fakeregfile_64x64.sv
rtl/ram/cps_ram_1r1w.sv
rtl/common/cps_inject_shot.sv
rtl/common/cps_rr_arbiter.sv
rtl/common/cps_fifo.sv
rtl/xbar/cps_xbar_stream.sv
rtl/xbar/cps_xbar_egress.sv
rtl/xbar/cps_xbar_event.sv
rtl/xbar/cps_xbar.sv
rtl/xbar/cps_xbar_wait_checker.sv
rtl/xbar/cps_xbar_checker.sv
rtl/xbar/cps_xbar_bind.sv
rtl/tas/cps_tas.sv
rtl/tas/cps_tas_checker.sv
rtl/tas/cps_tas_bind.sv
rtl/tx/cps_tx_credit.sv
rtl/tx/cps_tx_buffer.sv
rtl/tx/cps_tx.sv
rtl/tx/cps_tx_checker.sv
rtl/tx/cps_tx_bind.sv
rtl/common/cps_rr_arbiter_checker.sv
rtl/common/cps_rr_arbiter_bind.sv
rtl/common/cps_fifo_checker.sv
rtl/common/cps_fifo_bind.sv
dv/unit/xbar/tb.sv
