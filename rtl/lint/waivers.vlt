`verilator_config

// The stream signal named abort is never C++ code of the model
lint_off -rule SYMRSVDWORD -file "*rtl/if/*.sv" -match "*abort*"

// Scheduler checkers hold their assertions until a reset has been seen
lint_off -rule PROCASSINIT -file "*rtl/tas/*_checker.sv" -match "*'reset_seen'*"

// Read by the schedule and power management, which are not in the build yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cps_top.sv" -match "*'ptp_time_ns'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cps_cand_if.sv" -match "*'stored'*"

// Read by the guard band once it is connected
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cps_top.sv" -match "*'egress_backlog_dw'*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/cps_pkg.sv" -match "*'SLOT_IDX_W'*"

// The local sink has no schedule, so no guard reads its winner's stream start
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/cps_top.sv" -match "*'gnt_start'*"

// The arbiter counts its weights in grants, so no unit reads the answer yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cps_grant_if.sv" -match "*'gnt_acc'*"

// Checkers are never synthesized, so the flag that holds their assertions off
// until the first reset may start from an initializer
lint_off -rule PROCASSINIT -file "*rtl/*/cps_*_checker.sv" -match "*'reset_seen'*"
