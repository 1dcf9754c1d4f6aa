`verilator_config
// With line coverage on, Verilator reports the look-ahead stop of the slot
// table as a circular path. It only slows the model, and lint, which runs
// without coverage, does not see it.
lint_off -rule UNOPTFLAT -file "*rtl/tas/cps_tas_table.sv"

// The unit testbenches mix 32-bit integers into 64-bit time arithmetic and
// index two-entry arrays with integer loop variables, as intended
lint_off -rule WIDTHEXPAND -file "*dv/unit/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/*"
