rtl/common/cps_rr_arbiter_checker.sv
rtl/common/cps_rr_arbiter_bind.sv
rtl/common/cps_fifo_checker.sv
rtl/common/cps_fifo_bind.sv
rtl/top/cps_rst_checker.sv
rtl/top/cps_top_bind.sv
rtl/rx/cps_rx_checker.sv
rtl/rx/cps_rx_bind.sv
rtl/buf/cps_buf_checker.sv
rtl/buf/cps_buf_ur_checker.sv
rtl/buf/cps_buf_bind.sv
rtl/buf/cps_buf_free_checker.sv
rtl/buf/cps_buf_free_bind.sv
rtl/tx/cps_tx_checker.sv
rtl/tx/cps_tx_bind.sv
rtl/xbar/cps_xbar_wait_checker.sv
rtl/xbar/cps_xbar_checker.sv
rtl/xbar/cps_xbar_bind.sv
rtl/tas/cps_tas_checker.sv
rtl/tas/cps_tas_egress_checker.sv
rtl/tas/cps_tas_bind.sv
rtl/tas/cps_tas_egress_bind.sv
rtl/tas/cps_tas_sched_checker.sv
rtl/tas/cps_tas_sched_bind.sv
rtl/tas/cps_tas_common_checker.sv
rtl/tas/cps_tas_common_bind.sv
rtl/cfg/cps_cfg_checker.sv
rtl/cfg/cps_cfg_bind.sv
rtl/cfg/cps_cfg_vendor_checker.sv
rtl/cfg/cps_cfg_vendor_bind.sv
rtl/ord/cps_ord_checker.sv
rtl/ord/cps_ord_tc_checker.sv
rtl/ord/cps_ord_bind.sv
rtl/ord/cps_ord_pass_checker.sv
rtl/ord/cps_ord_pass_bind.sv
rtl/pm/cps_pm_checker.sv
rtl/pm/cps_pm_bind.sv
