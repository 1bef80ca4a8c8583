BUILD ?= build
SEED ?= 1

include tools/tools.mk

FULL_F := rtl/vq_full.f
REDUCED_F := rtl/vq_reduced.f

UNIT_TESTS :=
TOP_TESTS :=

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tb/top.mk

.PHONY: all lint test elab model

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS)
	@echo "$(words $(UNIT_TESTS) $(TOP_TESTS)) passed, 0 failed"
