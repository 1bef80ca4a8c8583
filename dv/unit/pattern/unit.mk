UNIT_TESTS += test-pattern

PATTERN_F := dv/unit/pattern/pattern_reduced.f

# directed cases, random traffic over two and three sets on several seeds,
# a core reset in mid-traffic, and the same from three random start states
.PHONY: test-pattern
test-pattern:
	$(call sim_run,$(PATTERN_F),tb_pattern,1,+test=directed)
	$(call sim_run,$(PATTERN_F),tb_pattern,2,+test=random)
	$(call sim_run,$(PATTERN_F),tb_pattern,3,+test=random)
	$(call sim_run,$(PATTERN_F),tb_pattern,4,+test=random -GRANDOM_SETS=2)
	$(call sim_run,$(PATTERN_F),tb_pattern,5,+test=reset)
	$(call sim_run_random,$(PATTERN_F),tb_pattern,6,vq_pattern,+test=reset)
	$(call sim_run_random,$(PATTERN_F),tb_pattern,7,vq_pattern,+test=reset +slots=20000)
	$(call sim_run_random,$(PATTERN_F),tb_pattern,11,vq_pattern,+test=reset +slots=20000)
