# Commands of the team's simulator and synthesis tools, used by the Makefile.

# SIMULATION
# $(call sim_run,SOURCES,TOP,SEED,PLUSARGS)
sim_run = poppy sim $(1) --top $(2) --seed $(3) $(4)

# $(call sim_check,SOURCES,TOP): compile and elaborate without running
sim_check = poppy sim --lint-only $(1) --top $(2)

# Unit testbenches give their delays in nanoseconds
SIM_UNIT_FLAGS = --timescale 1ns/1ps

# Random start state of every register of the design under test
SIM_RANDOM_INIT = --two-state=random:$(SEED) --two-state-module cps_top

# SYNTHESIS LINT
# A read that can pass the end of an array (SV-276) and an x that can reach
# two-state logic (SV-217) let simulation and the netlist disagree, so either
# warning fails the lint. The tool itself exits 0 on warnings.
ELAB_FATAL := SV-276|SV-217

# The clock gate wrapper holds the design's only latch and stays a black box.
# $(call elab_lint,TOP,FILELIST,MACRO MODELS,DEFINES,LOG)
elab_lint = gatesyn lint --top $(1) --rules chip --no-latches --blackbox cps_clock_gate $(addprefix --ours ,$(3)) $(4) -f $(2) > $(5) 2>&1; \
  status=$$?; cat $(5); \
  if grep -q -E '\[($(ELAB_FATAL))\]' $(5); then \
    echo "elab: $$(grep -c -E '\[($(ELAB_FATAL))\]' $(5)) warnings of $(ELAB_FATAL), see $(5)"; exit 1; \
  fi; \
  if grep -q '\[SV-258\]' $(5); then \
    $(call gate_tied_lint,$(1),$(2),$(3),$(4),$(5)) || exit 1; \
  fi; \
  exit $$status

# SV-258 (a register clocks a block) is waived for the registers that reach the
# enable of a receive clock gate. The black box hides the gate's latch, which
# holds the enable while the clock is high, so the lint takes every register in
# the enable's cone for a clock source. The waiver holds only while the same
# lint with every gate enable tied high reports no SV-258.
gate_tied_lint = dir=$(dir $(5))gate_tied; mkdir -p $$dir; \
  sed -e 's/\.enable *(rx_clock_en\[port\])/.enable(1'"'"'b1)/' rtl/top/cps_top.sv > $$dir/cps_top.sv; \
  grep -q "enable(1'b1)" $$dir/cps_top.sv || { echo "elab: no receive clock gate found to tie for the SV-258 waiver"; exit 1; }; \
  sed -e "s\#^rtl/top/cps_top.sv\#$$dir/cps_top.sv\#" $(2) > $$dir/files.f; \
  gatesyn lint --top $(1) --rules chip --no-latches --blackbox cps_clock_gate $(addprefix --ours ,$(3)) $(4) -f $$dir/files.f \
    > $$dir/log 2>&1 || { echo "elab: the lint with the clock gate enables tied high failed, see $$dir/log"; exit 1; }; \
  if grep -q '\[SV-258\]' $$dir/log; then \
    echo "elab: SV-258 remains with the clock gate enables tied high, see $$dir/log"; false; \
  else \
    echo "elab: $$(grep -c 'Warning: \[SV-258\]' $(5)) SV-258 warnings shown, all in the enable cone of the receive clock gates (waived)"; \
  fi

# THREADS
# Synthesis, the flow and the equivalence check share the machine with other
# jobs, so each takes two threads unless told otherwise.
SYNTH_THREADS ?= 2
PNR_CORES ?= 2
export EQ_THREADS ?= 2

# SYNTHESIS
# Threads of one run, two by default because the machine is shared
SYNTH_THREADS ?= 2

# $(call synth_run,TOP,FILELIST,DEFINES,SDC,LIBERTY FILES,DONT USE,OUT,UNIT INSTANCES)
synth_run = SYNTH_TOP='$(1)' SYNTH_FILES='$(2)' SYNTH_DEFINES='$(3)' SYNTH_SDC='$(4)' \
  SYNTH_LIBS='$(5)' SYNTH_DONT_USE='$(6)' SYNTH_OUT='$(7)' SYNTH_UNITS='$(8)' SYNTH_THREADS=$(SYNTH_THREADS) \
  gatesyn --run-record $(7)/run.json tools/synth.tcl > $(7)/log 2>&1 \
  || { echo "gatesyn failed, see $(7)/log"; exit 1; }; \
  tools/synth_summary.py $(7) $(1) $(8) > $(7)/summary.txt; status=$$?; cat $(7)/summary.txt; exit $$status

# LAYOUT
# $(call pnr_run,CONFIG,FOLDER,NETLIST,SDC,TOP): the stock OpenROAD flow scripts on laypnr
pnr_run = cd $(2) && CPS_NETLIST=$(3) CPS_SDC=$(4) CPS_DESIGN=$(5) $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES)

# NETLIST SIMULATION
# Cell models run without their timing, from unknown values.
SIM_NETLIST_FLAGS = -nospecify

# EQUIVALENCE
# $(call eq_run,FOLDER,TOP,REFERENCE,NETLIST,STAGES,LIBERTY FILES,CLOCK,LOG)
# The checker runs in FOLDER, and every input lies in a folder below it.
eq_run = tools/eqcheck_run.sh '$(1)' '$(2)' '$(3)' '$(4)' '$(5)' '$(6)' '$(7)' '$(8)'
