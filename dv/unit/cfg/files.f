rtl/common/cps_pkg.sv
rtl/cfg/cps_cfg_pkg.sv
rtl/cfg/cps_cfg_msg.sv
dv/unit/cfg/tb_msg.sv
