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

.PHONY: all lint lint-verilator lint-slang $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) test elab model formal mutants $(UNIT_TESTS) $(TOP_TESTS)

all: lint test elab

# lint of each shipped build, the builds side by side
lint:
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target lint-verilator lint-slang

# each build also as synthesis sees it, with the arrays on register-file macros
MACRO_LINT := -DVQ_RAM_MACROS -f rtl/lib/macros/macros.f

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))
lint-slang: $(addprefix lint-slang-,$(BUILDS))

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "verilator lint: $*"
	@verilator --lint-only -Wall --top-module vq_top $(LINT_WAIVERS) -f rtl/vq_$*.f
	@echo "verilator lint: $* with macros"
	@verilator --lint-only -Wall --top-module vq_top $(LINT_WAIVERS) $(MACRO_LINT) -f rtl/vq_$*.f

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
TEST_FIRST := test-top-throughput_full test-top-line_rate_full test-top-throughput test-top-momentum_drives
TEST_ORDER := $(filter $(TEST_FIRST),$(TOP_TESTS)) $(filter-out $(TEST_FIRST),$(UNIT_TESTS) $(TOP_TESTS))

# every unit and top-level test; known failures are reported but do not fail the run
test:
	@mkdir -p $(BUILD)/log
	@printf '%s\n' $(TEST_ORDER) | xargs -P $(JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory {} > $(BUILD)/log/{}.log 2>&1; echo $$? > $(BUILD)/log/{}.rc'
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
