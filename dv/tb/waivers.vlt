`verilator_config
// The schedule, power, message and flush tests mix 32-bit integers into 64-bit time and
// counter arithmetic, where the widening is the intent
lint_off -rule WIDTHEXPAND -file "*dv/tb/tb_tests_sched.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tb/tb_tests_power.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tb/tb_tests_msg.svh"
lint_off -rule WIDTHEXPAND -file "*dv/tb/tb_tests_flush.svh"
