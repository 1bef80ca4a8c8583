COVERAGE_BUILD := $(BUILD)/coverage

# The reference model's self-test and the register header's test run no RTL,
# and the RAM wrappers' test compiles the simulation models of the macros,
# which are not design.
# The full-size top-level tests cover the same source lines as their reduced
# twins, and the full build of the testbench is the slowest model to compile.
# The remaining top-level tests are left out to keep CI within its time.
COVERAGE_SKIP := test-model test-regs test-ram \
  test-top-registers test-top-clean test-top-throughput test-top-smoke_full test-top-line_rate_full \
  test-top-suspect test-top-resync_replay test-top-resync_loss test-top-resync_inflight \
  test-top-throughput_full test-top-apb_stress

COVERAGE_UNIT_TESTS := $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS))
COVERAGE_TOP_TESTS := $(filter-out $(COVERAGE_SKIP),$(TOP_TESTS))
COVERAGE_TESTS := $(COVERAGE_UNIT_TESTS) $(COVERAGE_TOP_TESTS)

# Every model is built ahead, half as many at a time as there are jobs: the
# top-level testbench first, then the order table's five, the longest chain
# of one test, whose runs also start first, as does the 65,540 drives of
# momentum_drives. A build that fails here fails again in the run that
# needs it.
COVERAGE_PREBUILDS := $(shell echo $$(( ($(JOBS) + 1) / 2 )))
COVERAGE_FIRST := test-order test-top-momentum_drives
COVERAGE_PREBUILD_ORDER := coverage-testbench $(filter $(COVERAGE_FIRST),$(COVERAGE_UNIT_TESTS)) \
  $(filter-out $(COVERAGE_FIRST),$(COVERAGE_UNIT_TESTS))

# cover points of the test plan, bound into the top-level testbench, and
# those that the testbench counts itself
VERILATOR_FILES_tb := -f dv/cover/cover.f
COVERAGE_EXCLUSIONS := dv/cover/exclusions.txt
COVERAGE_SOURCES := $(wildcard dv/cover/*.sv) dv/tb/tb.sv dv/tb/vq_tb_mac.sv

.PHONY: coverage coverage-testbench coverage-report
coverage:
	@rm -rf $(COVERAGE_BUILD)/verilator/data $(COVERAGE_BUILD)/log
	@mkdir -p $(COVERAGE_BUILD)/log
	@printf '%s\n' $(COVERAGE_PREBUILD_ORDER) | xargs -I{} $(MAKE) --no-print-directory SIM=verilator \
	  VERILATOR_PREBUILD=$(COVERAGE_PREBUILDS) BUILD=$(COVERAGE_BUILD) {} > $(COVERAGE_BUILD)/log/prebuild.log 2>&1 || true
	@printf '%s\n' $(filter $(COVERAGE_FIRST),$(COVERAGE_TESTS)) $(filter-out $(COVERAGE_FIRST),$(COVERAGE_TESTS)) | xargs -P $(JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory SIM=verilator BUILD=$(COVERAGE_BUILD) {} > $(COVERAGE_BUILD)/log/{}.log 2>&1; \
	   echo $$? > $(COVERAGE_BUILD)/log/{}.rc'
	@$(MAKE) --no-print-directory coverage-report

# the report alone, from the runs already in the coverage build; a subset is
# given as COVERAGE_TESTS='test-top-errors test-top-line_rate'
coverage-report:
	python3 dv/coverage/coverage.py --build $(COVERAGE_BUILD) --tests '$(COVERAGE_TESTS)' \
	  --known-fail '$(KNOWN_FAIL)' --exclusions $(COVERAGE_EXCLUSIONS) --cover-sources '$(COVERAGE_SOURCES)'

# the model of the top-level testbench on the reduced build, which every
# top-level test of the run uses
coverage-testbench:
	$(call sim_run,$(TB_REDUCED_F),tb,1)
