UNIT_TESTS += test-ram

# the wrappers built from the macro models, then from registers
.PHONY: test-ram
test-ram:
	$(call sim_run,dv/unit/ram/ram_macros.f,tb_ram,$(SEED))
	$(call sim_run,dv/unit/ram/ram.f,tb_ram,$(SEED))
