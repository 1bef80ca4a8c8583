UNIT_TESTS += test-heavy

# reduced and full builds, and the reduced build from a random start state
.PHONY: test-heavy
test-heavy:
	$(call sim_run,dv/unit/heavy/heavy_reduced.f,tb_heavy,$(SEED))
	$(call sim_run,dv/unit/heavy/heavy_full.f,tb_heavy,$(SEED))
	$(call sim_run_random,dv/unit/heavy/heavy_reduced.f,tb_heavy,$(SEED),vq_heavy)
