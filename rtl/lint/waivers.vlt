`verilator_config

// The stream signal named abort is never C++ code of the model
lint_off -rule SYMRSVDWORD -file "*rtl/if/*.sv" -match "*abort*"

// Scheduler checkers hold their assertions until a reset has been seen
lint_off -rule PROCASSINIT -file "*rtl/tas/*_checker.sv" -match "*'reset_seen'*"

// The local sink has no schedule, so no guard reads its winner's stream start
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/cps_top.sv" -match "*'gnt_start'*"

// Checkers are never synthesized, so the flag that holds their assertions off
// until the first reset may start from an initializer
lint_off -rule PROCASSINIT -file "*rtl/*/cps_*_checker.sv" -match "*'reset_seen'*"

// The register-file models are never synthesized, so their count of the
// first read edges may start from an initializer
lint_off -rule PROCASSINIT -file "*rtl/ram/fakeregfile_*.sv" -match "*'start_edges'*"

// The shared queue's ready, valid, count, slot map and contents and the
// arbiter's pointer are left open where the user needs none of them
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'push_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'pop_valid'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'count'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'held'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'slots'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*.sv" -match "*'pointer'*"
