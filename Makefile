BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

FULL_F := rtl/vq_full.f
REDUCED_F := rtl/vq_reduced.f
BUILDS := full reduced
LINT_WAIVERS := rtl/lint/verilator.vlt $(sort $(wildcard rtl/*/*.vlt))

UNIT_TESTS :=
TOP_TESTS :=
FORMAL_TESTS :=
MODEL_TARGETS :=

# tests that fail today and are listed under known issues in the README
KNOWN_FAIL :=

-include $(sort $(wildcard dv/unit/*/unit.mk))

# self-tests of the reference model on hand-worked cases
UNIT_TESTS += test-model
test-model:
	cd dv/model && python3 -m pytest -q -p no:cacheprovider test_model.py
-include dv/tb/top.mk
-include syn/synth.mk
-include dv/coverage/coverage.mk
-include $(sort $(wildcard dv/formal/*/formal.mk))
-include $(sort $(wildcard dv/protocol/*.mk dv/protocol/*/model.mk))

.PHONY: all lint lint-verilator lint-slang lint-reset-check $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) test elab model formal mutants $(UNIT_TESTS) $(TOP_TESTS)
.PHONY: test-start test-summary ci ci-start ci-jobs ci-report

all: lint test elab

# lint of each shipped build, the builds side by side
lint:
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target lint-verilator lint-slang lint-reset-check

# each build also as synthesis sees it, with the arrays on register-file macros
MACRO_LINT := -DVQ_RAM_MACROS -f rtl/lib/macros/macros.f

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "verilator lint: $*"
	@verilator --lint-only -Wall --top-module vq_top $(LINT_WAIVERS) -f rtl/vq_$*.f
	@echo "verilator lint: $* with macros"
	@verilator --lint-only -Wall --top-module vq_top $(LINT_WAIVERS) $(MACRO_LINT) -f rtl/vq_$*.f

# the netlist reset bench over the reduced RTL, so that a port of vq_top that
# it leaves open fails here and not only in the netlist run
lint-reset-check:
	@echo "verilator lint: netlist reset bench"
	@verilator --lint-only -Wall --timing --timescale 1ps/1ps --top-module vq_reset_check \
	  $(LINT_WAIVERS) syn/vq_reset_check.vlt -f $(REDUCED_F) syn/vq_reset_check.sv

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "slang: $*"
	@slang --top vq_top -f rtl/vq_$*.f
	@echo "slang: $* with macros"
	@slang --top vq_top $(MACRO_LINT) -f rtl/vq_$*.f

# elaboration check of the whole design
elab:
	@set -e; for b in $(BUILDS); do \
	  echo "elaboration check: $$b"; \
	  $(call elab_check,rtl/vq_$$b.f,vq_top); \
	done

# the longest tests start first, so that none of them runs alone at the end
TEST_FIRST := test-top-throughput_full test-pattern test-top-momentum_drives test-top-line_rate_full \
  test-order test-top-throughput
TEST_ORDER := $(foreach test,$(TEST_FIRST),$(filter $(test),$(UNIT_TESTS) $(TOP_TESTS))) \
  $(filter-out $(TEST_FIRST),$(UNIT_TESTS) $(TOP_TESTS))
TEST_JOBS := $(addprefix test-job-,$(TEST_ORDER))
.PHONY: $(TEST_JOBS)

# every unit and top-level test; known failures are reported but do not fail the run
test:
	@$(MAKE) --no-print-directory -j$(JOBS) $(TEST_JOBS)
	@$(MAKE) --no-print-directory test-summary

# one test target with its log and exit code in the build
test-start:
	@mkdir -p $(BUILD)/log
	@rm -f $(BUILD)/log/*.rc

$(TEST_JOBS): test-job-%: test-start
	@$(MAKE) --no-print-directory $* > $(BUILD)/log/$*.log 2>&1; echo $$? > $(BUILD)/log/$*.rc

test-summary:
	@pass=0; fail=0; known=0; \
	for t in $(UNIT_TESTS) $(TOP_TESTS); do \
	  rc=$$(cat $(BUILD)/log/$$t.rc 2>/dev/null || echo 1); \
	  if [ "$$rc" = 0 ]; then pass=$$((pass + 1)); echo "PASS $$t"; \
	  elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then known=$$((known + 1)); echo "KNOWN FAIL $$t"; \
	  else fail=$$((fail + 1)); echo "FAIL $$t"; tail -n 30 $(BUILD)/log/$$t.log; fi; \
	done; \
	echo "known failures: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# the proofs are independent and each runs on one core
formal:
	@$(MAKE) --no-print-directory -j$(JOBS) $(FORMAL_TESTS)

model: $(MODEL_TARGETS)

# planted faults of the mutant table, each run on a copy against its own test,
# JOBS rows at a time
mutants:
	python3 dv/mutants/mutants.py run --jobs $(JOBS)

# CI runs the jobs of lint, test, elab, formal, mutants and coverage in one
# pool of JOBS, so that no target waits for the last long job of another, and
# then prints their results in that order. The longest jobs start first. The
# planted faults start last, once the pool has nothing else to start, and then
# run as many at a time as make mutants runs them.
LINT_JOBS := $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) lint-reset-check

# a proof with a task list runs task by task
formal_tasks = $(or $(addprefix $(1)-,$($(shell echo $(1:formal-%=%) | tr a-z A-Z)_SBY_TASKS)),$(1))
FORMAL_TASKS := $(foreach proof,$(FORMAL_TESTS),$(call formal_tasks,$(proof)))

CI_JOBS := coverage-model-tb $(filter $(addprefix coverage-job-,$(COVERAGE_FIRST)),$(COVERAGE_JOBS)) \
  $(addprefix ci-job-,$(FORMAL_TASKS) $(LINT_JOBS)) $(COVERAGE_JOBS) $(TEST_JOBS) $(addprefix ci-job-,elab mutants)
.PHONY: $(CI_JOBS)

ci:
	@$(MAKE) --no-print-directory -j$(JOBS) ci-jobs
	@$(MAKE) --no-print-directory ci-report

ci-jobs: $(CI_JOBS)

ci-start:
	@rm -rf $(BUILD)/ci
	@mkdir -p $(BUILD)/ci

$(addprefix ci-job-,$(FORMAL_TASKS) $(LINT_JOBS) elab mutants): ci-job-%: ci-start
	@$(MAKE) --no-print-directory $* > $(BUILD)/ci/$*.log 2>&1; echo $$? > $(BUILD)/ci/$*.rc

# the output of each job and the summaries, target by target
ci_result = for job in $(2); do cat $(BUILD)/ci/$$job.log; \
  [ "$$(cat $(BUILD)/ci/$$job.rc 2>/dev/null)" = 0 ] || failed="$$failed $(1)"; done
ci-report:
	@failed=; \
	$(call ci_result,lint,$(LINT_JOBS)); \
	$(MAKE) --no-print-directory test-summary || failed="$$failed test"; \
	$(call ci_result,elab,elab); \
	$(call ci_result,formal,$(FORMAL_TASKS)); \
	$(call ci_result,mutants,mutants); \
	$(MAKE) --no-print-directory coverage-report || failed="$$failed coverage"; \
	failed=$$(echo $$failed | tr ' ' '\n' | uniq | xargs); \
	if [ -n "$$failed" ]; then echo "ci failed: $$failed"; exit 1; fi; \
	echo "ci: lint test elab formal mutants coverage passed"
