[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D CPS_BUILD_SMALL -G ENTRIES=2 --top formal_ord_vc cps_pkg.sv cps_ord_vc.sv cps_ord_pass_checker.sv ord_vc.sv
prep -top formal_ord_vc

[files]
../../rtl/common/cps_pkg.sv
../../rtl/ord/cps_ord_vc.sv
../../rtl/ord/cps_ord_pass_checker.sv
ord_vc.sv
