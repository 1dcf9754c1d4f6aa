rtl/common/cps_pkg.sv
rtl/if/cps_voq_if.sv
rtl/if/cps_credit_if.sv
rtl/if/cps_route_if.sv
rtl/if/cps_cand_if.sv
rtl/if/cps_admit_if.sv
rtl/ord/cps_ord_vc.sv
rtl/ord/cps_ord_tc.sv
rtl/ord/cps_ord.sv
rtl/ord/cps_ord_checker.sv
rtl/ord/cps_ord_tc_checker.sv
rtl/ord/cps_ord_bind.sv
rtl/ord/cps_ord_pass_checker.sv
rtl/ord/cps_ord_pass_bind.sv
dv/unit/ord/tb.sv
