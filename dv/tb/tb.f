+incdir+.
../model/cps_model_pkg.sv
tb_pkg.sv
tb_link.sv
tb_pin_checker.sv
tb_tests.sv
tb_top.sv
tb_cover.sv
