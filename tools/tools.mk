# tool commands for the project's make targets; the rest of the build names
# no tool directly

SIM ?= poppy
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

# $(call sim_run,FILELIST,TOP,SEED,EXTRA) runs one test with assertions on
# $(call sim_run_random,FILELIST,TOP,SEED,MODULE,EXTRA) starts MODULE's state from random values
ifeq ($(SIM),poppy)
sim_run = $(sim_open) -f $(1) --top $(2) --seed $(3) $(4)$(sim_close)
sim_run_random = $(sim_open) -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)$(sim_close)

# With SIM_RECORD=FILE, as in a planted-fault run, a run stops at its first
# error, takes a model that an earlier run compiled from the same sources out
# of FILE.cache, and appends to FILE how it ended: passed, failed (an error or
# fatal of the test's own checks, assertions and watchdog included), refused
# (the sources did not compile) or other (a fault of the simulator, or no status).
sim_open = $(if $(SIM_RECORD),{ rm -f $(SIM_RECORD).status; poppy sim --cache $(SIM_RECORD).cache \
  --stop-after-errors 1 --status $(SIM_RECORD).status --status-ended,poppy sim)
sim_close = $(if $(SIM_RECORD),; code=$$?; $(sim_verdict) >> $(SIM_RECORD); (exit $$code); })
sim_verdict = { test -f $(SIM_RECORD).status && awk 'NR == 1 { first = $$1; count = $$2 } NR == 2 { end = $$1 } \
  END { if (first == "refused") print "refused"; else if (end == "errors" || end == "fatal") print "failed"; \
  else if (first == "ran" && count == "0" && end == "finish") print "passed"; else print "other" }' \
  $(SIM_RECORD).status || echo other; }

# Under Verilator the model of a file list, top and parameter set is built
# once and reused, and every run writes its own coverage data under the
# test's name. A random start state covers the whole model, not MODULE alone.
# With VERILATOR_BUILD_ONLY=1 a call only builds its model. A run of a
# test's part writes its data under COVERAGE_NAME, the whole test's name.
else ifeq ($(SIM),verilator)
verilator_run = python3 dv/coverage/simulate.py --models $(BUILD)/verilator/models \
  --data $(BUILD)/verilator/data/$(or $(COVERAGE_NAME),$@) --filelist $(1) --top $(2) --seed $(3) \
  --build-options '$(VERILATOR_OPTIONS_$(2))' $(if $(VERILATOR_BUILD_ONLY),--build-only)
sim_run = $(call verilator_run,$(1),$(2),$(3)) -- $(4)
sim_run_random = $(call verilator_run,$(1),$(2),$(3)) --random-state -- $(5)
else
$(error SIM is poppy or verilator, not $(SIM))
endif

# $(call elab_check,FILELIST,TOP) refuses latches, loops, undriven and multiply driven nets
elab_check = $(SYNTH) lint --top $(2) --rules chip --no-latches -f $(1)

# $(call synth_run,TOP,FILELIST,OUTDIR,SDCS,DEFINES,DONT_USE,LIBS,THREADS,KEEP,BOXES,PORTS)
# writes OUTDIR/TOP.v, the reports and OUTDIR/summary.txt; the log goes to
# OUTDIR.log. LIBS ends with the macros, since the first Liberty file sets the
# units, the modules of KEEP keep their ports and those of BOXES are black
# boxes. PORTS is linked for a netlist that the whole design links as written,
# whose output loads then fall on the cells that drive the ports.
# FLOW-040 carries the tool's own estimate of slack after layout.
synth_run = mkdir -p $(3) && $(SYNTH) tools/synth.tcl $(1) $(2) $(3) $(8) '$(4)' '$(5)' '$(6)' '$(7)' '$(9)' '$(10)' '$(11)' \
  > $(3).log 2>&1 || { tail -n 30 $(3).log; exit 1; }; \
  sed -n 's/^Note: \[FLOW-040\] /estimate /p' $(3).log >> $(3)/summary.txt; \
  grep -q '^estimate ' $(3)/summary.txt || { echo "no FLOW-040 in $(3).log"; exit 1; }

# $(call time_run,TOP,OUTDIR,SDCS,LIBS,THREADS,NETLISTS) times TOP as written in
# NETLISTS and writes the reports and OUTDIR/summary.txt like synth_run
time_run = mkdir -p $(2) && $(SYNTH) tools/time_top.tcl $(1) $(2) $(5) '$(3)' '$(4)' '$(6)' \
  > $(2).log 2>&1 || { tail -n 30 $(2).log; exit 1; }

# $(call pnr_run,FLOWDIR,CONFIG,NETLIST,VARIABLES,TARGETS) runs the layout flow
# of OpenROAD-flow-scripts on laypnr in FLOWDIR, from a netlist of synthesis.
# The hook gives each corner its own mode at every stage that times the tree.
PNR_ALIGN_STAGES := CTS GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT
pnr_run = $(MAKE) --no-print-directory -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(2) \
  OPENROAD_EXE=$(shell command -v $(PNR)) SYNTH_NETLIST_FILES=$(abspath $(3)) \
  $(foreach stage,$(PNR_ALIGN_STAGES),PRE_$(stage)_TCL=$(abspath tools/pnr_align.tcl)) $(4) $(5)

# $(call pnr_check,RESULTS,OUTDIR,LEFS,SLOW_LIBS,FAST_LIBS) times the routed
# design at WC and BC, each in its own mode, and checks its wiring and design rules
pnr_check = mkdir -p $(2) && VQ_RESULTS=$(1) VQ_OUT=$(2) VQ_LEFS='$(3)' VQ_CORNERS='WC BC' \
  WC_LIB_FILES='$(4)' BC_LIB_FILES='$(5)' \
  $(PNR) -exit tools/pnr_check.tcl > $(2).log 2>&1 || { tail -n 20 $(2).log; exit 1; }; tail -n 20 $(2).log

# $(call equiv_run,TOP,FILELIST,DEFINES,NETLIST,DIR,LIBS,CLOCKS,HINTS) proves
# NETLIST equal to the RTL, macros compared at their pins. The clocks are
# asynchronous, so the job leaves glitches and crossings unchecked. The whole
# reduced vq_top gets two hours, a unit one.
EQUIV_BUDGET_S ?= $(if $(filter vq_top,$(PNR_TOP)),7200,3600)
equiv_run = rm -rf $(5) && mkdir -p $(5)/in && \
  $(SYNTH) ref --top $(1) $(addprefix --lib ,$(6)) $(addprefix -D ,$(3)) -f $(2) \
    -o $(5)/in/ref.v --findings $(5)/in/findings.txt > $(5)/ref.log 2>&1 && \
  cp $(4) $(5)/in/net.v && cp -r $(8) $(5)/in/hints && \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(1)'"; \
    echo "verilog_design2_top: '$(1)'"; \
    echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(6),'$(lib)'))]"; \
    echo "mode: replace"; \
    echo "golden_x: dont_care"; \
    echo "coarse_cells: true"; \
    echo "clock: [$(subst $(space),$(comma)$(space),$(foreach clock,$(7),'$(clock)'))]"; \
    echo "control_rule: off"; \
    echo "hints: ['in/hints']"; \
    echo "budget_wall_s: $(EQUIV_BUDGET_S)"; \
    echo "report_json: 'report.json'"; } > $(5)/job.yaml && \
  ( cd $(5) && $(EQUIV) --config job.yaml > eqcheck.log 2>&1 ) || { tail -n 5 $(5)/eqcheck.log; exit 1; }; \
  grep -o 'Verdict: [A-Z-]* (exit [0-9]*)' $(5)/eqcheck.log
comma := ,
empty :=
space := $(empty) $(empty)
