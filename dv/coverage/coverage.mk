COVERAGE_BUILD := $(BUILD)/coverage

# The reference model's self-test runs no RTL, and the RAM wrappers' test
# compiles the simulation models of the macros, which are not design.
# The full-size top-level tests cover the same source lines as their reduced
# twins, and the full build of the testbench is the slowest model to compile.
# The remaining top-level tests are left out to keep CI within its time.
COVERAGE_SKIP := test-model test-ram \
  test-top-registers test-top-clean test-top-throughput test-top-smoke_full test-top-line_rate_full \
  test-top-suspect test-top-resync_replay test-top-resync_loss test-top-resync_inflight \
  test-top-throughput_full test-top-apb_stress

COVERAGE_UNIT_TESTS := $(filter-out $(COVERAGE_SKIP),$(UNIT_TESTS))
COVERAGE_TOP_TESTS := $(filter-out $(COVERAGE_SKIP),$(TOP_TESTS))
COVERAGE_TESTS := $(COVERAGE_UNIT_TESTS) $(COVERAGE_TOP_TESTS)

# the testbench model is the longest build and every top-level test waits for
# it, so one top-level test starts it ahead of the unit tests
COVERAGE_ORDER := $(firstword $(COVERAGE_TOP_TESTS)) $(COVERAGE_UNIT_TESTS) $(wordlist 2,1000,$(COVERAGE_TOP_TESTS))

COVERAGE_PREBUILDS := $(shell echo $$(( ($(JOBS) + 1) / 2 )))

# cover points of the test plan, bound into the top-level testbench
VERILATOR_FILES_tb := -f dv/cover/cover.f
COVERAGE_EXCLUSIONS := dv/cover/exclusions.txt

# The unit tests' models are started first, half as many at a time as there
# are jobs, so the models of one test build side by side. A build that fails
# here fails again in the run that needs it.
.PHONY: coverage
coverage:
	@rm -rf $(COVERAGE_BUILD)/verilator/data $(COVERAGE_BUILD)/log
	@mkdir -p $(COVERAGE_BUILD)/log
	@printf '%s\n' $(COVERAGE_UNIT_TESTS) | xargs -I{} $(MAKE) --no-print-directory \
	  SIM=verilator VERILATOR_PREBUILD=$(COVERAGE_PREBUILDS) BUILD=$(COVERAGE_BUILD) {} > $(COVERAGE_BUILD)/log/prebuild.log 2>&1 || true
	@printf '%s\n' $(COVERAGE_ORDER) | xargs -P $(JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory SIM=verilator BUILD=$(COVERAGE_BUILD) {} > $(COVERAGE_BUILD)/log/{}.log 2>&1; \
	   echo $$? > $(COVERAGE_BUILD)/log/{}.rc'
	python3 dv/coverage/coverage.py --build $(COVERAGE_BUILD) --tests '$(COVERAGE_TESTS)' \
	  --known-fail '$(KNOWN_FAIL)' --exclusions $(COVERAGE_EXCLUSIONS) --cover-sources '$(wildcard dv/cover/*.sv)'
