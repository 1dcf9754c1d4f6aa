[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -D CPS_BUILD_SMALL --top formal_xbar_wait cps_pkg.sv cps_stream_if.sv cps_rr_arbiter.sv cps_xbar_stream.sv cps_xbar_wait_checker.sv xbar_wait.sv
prep -top formal_xbar_wait

[files]
../../rtl/common/cps_pkg.sv
../../rtl/if/cps_stream_if.sv
../../rtl/common/cps_rr_arbiter.sv
../../rtl/xbar/cps_xbar_stream.sv
../../rtl/xbar/cps_xbar_wait_checker.sv
xbar_wait.sv
