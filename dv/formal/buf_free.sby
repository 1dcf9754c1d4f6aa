[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -G DEPTH=4 --top formal_buf_free cps_buf_free.sv cps_buf_free_checker.sv buf_free.sv
prep -top formal_buf_free

[files]
../../rtl/buf/cps_buf_free.sv
../../rtl/buf/cps_buf_free_checker.sv
buf_free.sv
