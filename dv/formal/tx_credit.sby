[options]
mode bmc
depth 6
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D CPS_BUILD_SMALL --top formal_tx_credit cps_pkg.sv cps_credit_if.sv cps_tx_credit.sv tx_credit.sv
prep -top formal_tx_credit

[files]
../../rtl/common/cps_pkg.sv
../../rtl/if/cps_credit_if.sv
../../rtl/tx/cps_tx_credit.sv
tx_credit.sv
