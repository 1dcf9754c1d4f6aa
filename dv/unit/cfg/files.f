rtl/common/cps_pkg.sv
rtl/cfg/cps_cfg_pkg.sv
rtl/common/cps_rr_arbiter.sv
rtl/cfg/cps_cfg_msg.sv
rtl/common/cps_rr_arbiter_checker.sv
rtl/common/cps_rr_arbiter_bind.sv
dv/unit/cfg/tb_msg.sv
