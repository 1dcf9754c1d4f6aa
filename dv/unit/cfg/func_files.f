rtl/common/cps_pkg.sv
rtl/cfg/cps_cfg_pkg.sv
rtl/cfg/cps_cfg_aer.sv
rtl/cfg/cps_cfg_func.sv
dv/unit/cfg/tb_func.sv
