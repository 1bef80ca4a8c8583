UNIT_TESTS += test-alert

# both builds, the reduced build again with slots waiting two cycles for the
# tracker, the full build again from a random start state, and the class tests
# alone against exact products
test-alert:
	$(call sim_run,dv/unit/alert/alert_full.f,tb_alert,$(SEED))
	$(call sim_run,dv/unit/alert/alert_reduced.f,tb_alert,$(SEED))
	$(call sim_run,dv/unit/alert/alert_reduced.f,tb_alert,$(SEED),-GSLOT_DELAY=2)
	$(call sim_run_random,dv/unit/alert/alert_full.f,tb_alert,$(SEED),vq_alert)
	$(call sim_run,dv/unit/alert/alert_eval.f,tb_alert_eval,$(SEED))
