UNIT_TESTS += test-sketch

# reduced and full builds, and the reduced build from a random start state
.PHONY: test-sketch
test-sketch:
	$(call sim_run,dv/unit/sketch/sketch_reduced.f,tb_sketch,$(SEED))
	$(call sim_run,dv/unit/sketch/sketch_full.f,tb_sketch,$(SEED))
	$(call sim_run_random,dv/unit/sketch/sketch_reduced.f,tb_sketch,$(SEED),vq_sketch)
