UNIT_TESTS += test-otable

OTABLE_REDUCED_F := dv/unit/otable/otable_reduced.f
OTABLE_FULL_F := dv/unit/otable/otable_full.f

# directed, 90% load and dense random runs at reduced size, one run from a random start
# state, and the full build
.PHONY: test-otable
test-otable:
	$(call sim_run,$(OTABLE_REDUCED_F),tb_otable,1,+test=directed)
	$(call sim_run,$(OTABLE_REDUCED_F),tb_otable,2,+test=load +seed=2 +slots=20000)
	$(call sim_run,$(OTABLE_REDUCED_F),tb_otable,3,+test=random +seed=3 +slots=30000)
	$(call sim_run,$(OTABLE_REDUCED_F),tb_otable,4,+test=random +seed=4 +slots=30000)
	$(call sim_run_random,$(OTABLE_REDUCED_F),tb_otable,5,vq_order_table,+test=random +seed=5 +slots=20000)
	$(call sim_run,$(OTABLE_FULL_F),tb_otable,6,+test=directed)
	$(call sim_run,$(OTABLE_FULL_F),tb_otable,7,+test=load +seed=7 +slots=20000)
