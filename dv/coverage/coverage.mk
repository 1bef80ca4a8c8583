COVERAGE_BUILD := $(BUILD)/coverage

# every unit testbench, and top-level tests on the reduced build
COVERAGE_UNITS := ingest front seq otable book window pdir sketch heavy alert csr
COVERAGE_TOP := smoke errors

# unit testbenches that do not build under Verilator, reported as not measured
COVERAGE_NOT_BUILT :=

.PHONY: coverage
coverage:
	python3 dv/coverage/coverage.py --build $(COVERAGE_BUILD) --jobs $(JOBS) \
	  --top-tests '$(COVERAGE_TOP)' --not-built '$(COVERAGE_NOT_BUILT)' $(COVERAGE_UNITS)
