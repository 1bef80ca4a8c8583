UNIT_TESTS += test-throttle test-throttle-limits

THROTTLE_F := dv/unit/throttle/throttle.f

# directed cases at 8 and 16 entries, random traffic over 8 and 16 entries
# with the gateway taking every beat, taking beats at random and stalling for
# long stretches, the same at the reduced size, core resets in mid-traffic,
# and the reset case again from a random start state
.PHONY: test-throttle test-throttle-limits
THROTTLE_PARTS := test-throttle-1 test-throttle-2 test-throttle-3 test-throttle-4 test-throttle-5 test-throttle-6 test-throttle-7 test-throttle-8 test-throttle-9 test-throttle-10

.PHONY: $(THROTTLE_PARTS)
test-throttle: $(THROTTLE_PARTS)
$(THROTTLE_PARTS): COVERAGE_NAME := test-throttle

# With the simulator alone the parts run one after another, as a planted-fault
# run records each simulation in one file.
ifneq ($(SIM),verilator)
.NOTPARALLEL: test-throttle
endif

test-throttle-1:
	$(call sim_run,$(THROTTLE_F),tb_throttle,1,+test=directed -GENTRIES=8)

test-throttle-2:
	$(call sim_run,$(THROTTLE_F),tb_throttle,2,+test=directed -GENTRIES=16)

test-throttle-3:
	$(call sim_run,$(THROTTLE_F),tb_throttle,3,+test=random +ready=steady -GENTRIES=8)

test-throttle-4:
	$(call sim_run,$(THROTTLE_F),tb_throttle,4,+test=random +ready=random -GENTRIES=8)

test-throttle-5:
	$(call sim_run,$(THROTTLE_F),tb_throttle,5,+test=random +ready=long -GENTRIES=8)

test-throttle-6:
	$(call sim_run,$(THROTTLE_F),tb_throttle,6,+test=random +ready=long -GENTRIES=16)

test-throttle-7:
	$(call sim_run,$(THROTTLE_F),tb_throttle,7,+test=random +ready=random -GENTRIES=16)

test-throttle-8:
	$(call sim_run,$(THROTTLE_F),tb_throttle,8,+test=reset -GENTRIES=8)

test-throttle-9:
	$(call sim_run,$(THROTTLE_F),tb_throttle,9,+test=random +ready=long +slots=20000)

test-throttle-10:
	$(call sim_run_random,$(THROTTLE_F),tb_throttle,10,vq_throttle,+test=reset +slots=10000 -GENTRIES=16)

# durations and hold-offs of over an hour, refreshes, cap changes and
# release-alls behind a gateway that opens for a few beats every third round,
# and a trigger in the first cycle after the initialization sweep
test-throttle-limits:
	$(call sim_run,$(THROTTLE_F),tb_throttle,11,+test=long -GENTRIES=8)
	$(call sim_run,$(THROTTLE_F),tb_throttle,12,+test=stall -GENTRIES=8)
	$(call sim_run,$(THROTTLE_F),tb_throttle,13,+test=reset +early -GENTRIES=8)
