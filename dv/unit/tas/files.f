rtl/common/cps_pkg.sv
rtl/tas/cps_tas_pkg.sv
rtl/if/cps_cand_if.sv
rtl/if/cps_credit_if.sv
rtl/if/cps_route_if.sv
rtl/if/cps_grant_if.sv
rtl/if/cps_admit_if.sv
rtl/ram/fakeram7_256x256.sv
rtl/ram/fakeram7_64x256.sv
rtl/ram/fakeram7_256x32.sv
rtl/ram/fakeram7_64x28.sv
rtl/ram/cps_ram_1rw.sv
rtl/common/cps_rr_arbiter.sv
rtl/tas/cps_tas_walk.sv
rtl/tas/cps_tas_table.sv
rtl/tas/cps_tas_lookahead.sv
rtl/tas/cps_tas_guard.sv
rtl/tas/cps_tas_cross.sv
rtl/tas/cps_tas_regs.sv
rtl/tas/cps_tas_sched.sv
rtl/tas/cps_tas.sv
rtl/tas/cps_tas_common.sv
rtl/tas/cps_tas_egress.sv
rtl/tx/cps_tx_credit.sv
rtl/tas/cps_tas_sched_checker.sv
rtl/tas/cps_tas_sched_bind.sv
rtl/tas/cps_tas_checker.sv
rtl/tas/cps_tas_egress_checker.sv
rtl/tas/cps_tas_bind.sv
rtl/tas/cps_tas_egress_bind.sv
rtl/tas/cps_tas_common_checker.sv
rtl/tas/cps_tas_common_bind.sv
rtl/common/cps_rr_arbiter_checker.sv
rtl/common/cps_rr_arbiter_bind.sv
dv/unit/tas/tb_egress.sv
dv/unit/tas/wrr_harness.sv
dv/unit/tas/tb.sv
