[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D CPS_BUILD_SMALL -G ENTRIES=2 -G BCAST=1 --top formal_ord_tc cps_pkg.sv cps_ord_tc.sv cps_ord_tc_checker.sv ord_tc.sv
prep -top formal_ord_tc

[files]
../../rtl/common/cps_pkg.sv
../../rtl/ord/cps_ord_tc.sv
../../rtl/ord/cps_ord_tc_checker.sv
ord_tc.sv
