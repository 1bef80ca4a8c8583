COVERAGE_BUILD := $(BUILD)/coverage

# every unit testbench, and top-level tests on the reduced build
COVERAGE_UNITS := ingest front seq order book window pdir sketch heavy alert csr
COVERAGE_TOP := smoke errors dual_loss silence port_reset core_reset core_reset_frame line_rate \
  backpressure reconfig seed_switch crossed replace_window stash pane_expiry

# cover points of the test plan, bound into the top-level testbench
COVERAGE_CHECKERS := dv/cover/cover.f
COVERAGE_EXCLUSIONS := dv/cover/exclusions.txt

# unit testbenches that do not build under Verilator, reported as not measured
COVERAGE_NOT_BUILT :=

.PHONY: coverage
coverage:
	python3 dv/coverage/coverage.py --build $(COVERAGE_BUILD) --jobs $(JOBS) \
	  --top-tests '$(COVERAGE_TOP)' --not-built '$(COVERAGE_NOT_BUILT)' \
	  --checkers '$(COVERAGE_CHECKERS)' --exclusions $(COVERAGE_EXCLUSIONS) --known-fail '$(KNOWN_FAIL)' \
	  $(COVERAGE_UNITS)
