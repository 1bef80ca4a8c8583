COVERAGE_BUILD := $(BUILD)/coverage

# The reference model's self-test and the register header's test run no RTL,
# and the RAM wrappers' test compiles the simulation models of the macros,
# which are not design. Every top-level test runs.
COVERAGE_SKIP := test-model test-regs test-ram

COVERAGE_UNIT_TESTS := $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS))
COVERAGE_TOP_TESTS := $(filter-out $(COVERAGE_SKIP),$(TOP_TESTS))
COVERAGE_TESTS := $(COVERAGE_UNIT_TESTS) $(COVERAGE_TOP_TESTS)

# The alert engine's, the order table's and the pattern tracker's tests start
# first, because their models, built one after another, make the longest jobs.
# The full-size throughput test follows, because it builds the full testbench
# (about 3 minutes) and then runs for about 3 minutes more.
COVERAGE_FIRST := test-alert test-order test-pattern test-top-throughput_full
COVERAGE_ORDER := $(filter $(COVERAGE_FIRST),$(COVERAGE_TESTS)) $(filter-out $(COVERAGE_FIRST),$(COVERAGE_TESTS))
COVERAGE_JOBS := $(addprefix coverage-job-,$(COVERAGE_ORDER))

# cover points of the test plan, bound into the top-level testbench, and
# those that the testbench counts itself
VERILATOR_OPTIONS_tb := -f dv/cover/cover.f
COVERAGE_EXCLUSIONS := dv/cover/exclusions.txt
COVERAGE_SOURCES := $(wildcard dv/cover/*.sv) dv/tb/tb.sv dv/tb/vq_tb_mac.sv dv/tb/vq_tb_gateway.sv

# The control unit's read multiplexer is a loop of 32 by 384 steps, which the
# testbench's model runs whole at every clock edge. Unrolled, the top-level
# runs hit the same points in a sixth of the time.
VERILATOR_OPTIONS_tb += --unroll-count 1024 --unroll-stmts 1000000

# the throttle controller's cover points, bound into its unit testbench
VERILATOR_OPTIONS_tb_throttle := dv/cover/vq_throttle_cover.sv dv/cover/vq_throttle_cover_bind.sv

.PHONY: coverage coverage-runs coverage-start coverage-model-tb coverage-testbench coverage-report $(COVERAGE_JOBS)
coverage:
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-runs
	@$(MAKE) --no-print-directory coverage-report

# Each test target is one job with its log and exit code in the coverage
# build. The testbench's model is built first, and the top-level runs wait
# for it; a unit test builds its own models as its runs need them. A build
# that fails here fails again in the run that needs it.
coverage-runs: coverage-model-tb $(COVERAGE_JOBS)

coverage-start:
	@rm -rf $(COVERAGE_BUILD)/verilator/data $(COVERAGE_BUILD)/log
	@mkdir -p $(COVERAGE_BUILD)/log

coverage-model-tb: coverage-start
	@$(MAKE) --no-print-directory SIM=verilator VERILATOR_BUILD_ONLY=1 BUILD=$(COVERAGE_BUILD) \
	  coverage-testbench > $(COVERAGE_BUILD)/log/coverage-testbench.log 2>&1 || true

$(COVERAGE_JOBS): coverage-job-%: coverage-start
	@$(MAKE) --no-print-directory SIM=verilator BUILD=$(COVERAGE_BUILD) $* > $(COVERAGE_BUILD)/log/$*.log 2>&1; \
	  echo $$? > $(COVERAGE_BUILD)/log/$*.rc

# the report alone, from the runs already in the coverage build; a subset is
# given as COVERAGE_TESTS='test-top-errors test-top-line_rate'
coverage-report:
	python3 dv/coverage/coverage.py --build $(COVERAGE_BUILD) --tests '$(COVERAGE_TESTS)' \
	  --known-fail '$(KNOWN_FAIL)' --exclusions $(COVERAGE_EXCLUSIONS) --cover-sources '$(COVERAGE_SOURCES)'

# the model of the top-level testbench on the reduced build, which every
# top-level test of the run uses
coverage-testbench:
	$(call sim_run,$(TB_REDUCED_F),tb,1)
