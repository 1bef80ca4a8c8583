UNIT_TESTS += test-alert

# both builds, the reduced build again with slots waiting two cycles for the
# tracker, the full build again from a random start state, and the class tests
# alone against exact products; the parts are targets of their own, so that
# a parallel make builds their models side by side
ALERT_PARTS := test-alert-full test-alert-reduced test-alert-delay test-alert-random test-alert-eval

.PHONY: test-alert $(ALERT_PARTS)
test-alert: $(ALERT_PARTS)
$(ALERT_PARTS): COVERAGE_NAME := test-alert

# With the simulator alone the parts run one after another, as a planted-fault
# run records each simulation in one file.
ifneq ($(SIM),verilator)
.NOTPARALLEL: test-alert
endif

test-alert-full:
	$(call sim_run,dv/unit/alert/alert_full.f,tb_alert,$(SEED))

test-alert-reduced:
	$(call sim_run,dv/unit/alert/alert_reduced.f,tb_alert,$(SEED))

test-alert-delay:
	$(call sim_run,dv/unit/alert/alert_reduced.f,tb_alert,$(SEED),-GSLOT_DELAY=2)

test-alert-random:
	$(call sim_run_random,dv/unit/alert/alert_full.f,tb_alert,$(SEED),vq_alert)

test-alert-eval:
	$(call sim_run,dv/unit/alert/alert_eval.f,tb_alert_eval,$(SEED))
