rtl/common/cps_pkg.sv
rtl/tas/cps_tas_pkg.sv
rtl/rx/cps_rx_pkg.sv
rtl/cfg/cps_cfg_pkg.sv
rtl/pm/cps_pm_pkg.sv
rtl/if/cps_accept_if.sv
rtl/if/cps_admit_if.sv
rtl/if/cps_cand_if.sv
rtl/if/cps_credit_if.sv
rtl/if/cps_egress_if.sv
rtl/if/cps_event_if.sv
rtl/if/cps_grant_if.sv
rtl/if/cps_hdr_if.sv
rtl/if/cps_ingress_if.sv
rtl/if/cps_route_if.sv
rtl/if/cps_stream_if.sv
rtl/if/cps_voq_if.sv
rtl/ram/cps_ram_1r1w.sv
rtl/ram/cps_ram_1rw.sv
rtl/common/cps_clock_gate.sv
rtl/common/cps_inject_shot.sv
rtl/common/cps_rr_arbiter.sv
rtl/common/cps_fifo.sv
rtl/rx/cps_rx_decode.sv
rtl/rx/cps_rx_route.sv
rtl/rx/cps_rx_credit.sv
rtl/rx/cps_rx_write.sv
rtl/rx/cps_rx.sv
rtl/buf/cps_buf_free.sv
rtl/buf/cps_buf_store.sv
rtl/buf/cps_buf_voq.sv
rtl/buf/cps_buf_stream.sv
rtl/buf/cps_buf_vc.sv
rtl/buf/cps_buf_ur.sv
rtl/buf/cps_buf.sv
rtl/ord/cps_ord_vc.sv
rtl/ord/cps_ord_tc.sv
rtl/ord/cps_ord.sv
rtl/tx/cps_tx_credit.sv
rtl/tx/cps_tx_buffer.sv
rtl/tx/cps_tx.sv
rtl/xbar/cps_xbar_stream.sv
rtl/xbar/cps_xbar_egress.sv
rtl/xbar/cps_xbar_event.sv
rtl/xbar/cps_xbar.sv
rtl/tas/cps_tas.sv
rtl/tas/cps_tas_walk.sv
rtl/tas/cps_tas_table.sv
rtl/tas/cps_tas_lookahead.sv
rtl/tas/cps_tas_guard.sv
rtl/tas/cps_tas_cross.sv
rtl/tas/cps_tas_regs.sv
rtl/tas/cps_tas_sched.sv
rtl/tas/cps_tas_common.sv
rtl/tas/cps_tas_egress.sv
rtl/cfg/cps_cfg_apb.sv
rtl/cfg/cps_cfg_regport.sv
rtl/cfg/cps_cfg_aer.sv
rtl/cfg/cps_cfg_func.sv
rtl/cfg/cps_cfg_vendor.sv
rtl/cfg/cps_cfg_sink.sv
rtl/cfg/cps_cfg_source.sv
rtl/cfg/cps_cfg_msg.sv
rtl/cfg/cps_cfg.sv
rtl/pm/cps_pm_regs.sv
rtl/pm/cps_pm_slot.sv
rtl/pm/cps_pm_activity.sv
rtl/pm/cps_pm.sv
rtl/top/cps_rst.sv
rtl/top/cps_top.sv
