UNIT_TESTS += test-front

# both builds, and the full build again from a random start state
.PHONY: test-front
test-front:
	$(call sim_run,dv/unit/front/front_full.f,tb_front,$(SEED))
	$(call sim_run,dv/unit/front/front_reduced.f,tb_front,$(SEED))
	$(call sim_run_random,dv/unit/front/front_full.f,tb_front,$(SEED),vq_front)
