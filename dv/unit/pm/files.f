rtl/common/cps_pkg.sv
rtl/cfg/cps_cfg_pkg.sv
rtl/tas/cps_tas_pkg.sv
rtl/pm/cps_pm_pkg.sv
rtl/common/cps_clock_gate.sv
rtl/pm/cps_pm_regs.sv
rtl/pm/cps_pm_slot.sv
rtl/pm/cps_pm.sv
rtl/pm/cps_pm_checker.sv
rtl/pm/cps_pm_bind.sv
dv/unit/pm/tb.sv
