TOP_BUILD := $(BUILD)/top
TB_REDUCED_F := dv/tb/tb.f
TB_FULL_F := dv/tb/tb_full.f

# $(call top_test,NAME,STIMULUS,SIZE,SEED,PLUSARGS) defines test-top-NAME in the suite
define top_test
TOP_TESTS += test-top-$(1)
$(call top_target,$(1),$(2),$(3),$(4),$(5))
endef

# $(call top_test_random,NAME,STIMULUS,SIZE,SEED,PLUSARGS) is a top_test whose
# design starts from a random state drawn from SEED
define top_test_random
TOP_TESTS += test-top-$(1)
$(call top_target,$(1),$(2),$(3),$(4),$(5),random)
endef

# $(call top_target,NAME,STIMULUS,SIZE,SEED,PLUSARGS[,random]) defines test-top-NAME alone
define top_target
.PHONY: test-top-$(1)
test-top-$(1):
	rm -rf $(TOP_BUILD)/$(1)
	mkdir -p $(TOP_BUILD)/$(1)
	python3 dv/model/gen.py $(2) --seed $(4) --out $(TOP_BUILD)/$(1) --build $(3)
	$$(call $(if $(6),sim_run_random,sim_run),$(if $(filter full,$(3)),$(TB_FULL_F),$(TB_REDUCED_F)),tb,$(4),$(if $(6),vq_top$(comma)+random_start )+dir=$(TOP_BUILD)/$(1) $(5)) \
	  > $(TOP_BUILD)/$(1)/sim.log 2>&1 || { tail -n 40 $(TOP_BUILD)/$(1)/sim.log; exit 1; }
	python3 dv/model/check.py $(TOP_BUILD)/$(1)
endef

$(eval $(call top_test,smoke,smoke,reduced,11,))
$(eval $(call top_test,registers,registers,reduced,10,))
$(eval $(call top_test,clean,clean,reduced,12,))
$(eval $(call top_test,errors,errors,reduced,13,))
$(eval $(call top_test,dual_loss,dual_loss,reduced,14,))
$(eval $(call top_test,silence,silence,reduced,15,))
$(eval $(call top_test,port_reset,port_reset,reduced,16,))
$(eval $(call top_test,core_reset,core_reset,reduced,17,))
$(eval $(call top_test,core_reset_frame,core_reset_frame,reduced,29,))
$(eval $(call top_test,line_rate,line_rate,reduced,18,+lossless))
$(eval $(call top_test,backpressure,backpressure,reduced,19,))
$(eval $(call top_test,reconfig,reconfig,reduced,20,))
$(eval $(call top_test,seed_switch,seed_switch,reduced,21,))
$(eval $(call top_test,crossed,crossed,reduced,22,))
$(eval $(call top_test,replace_window,replace_window,reduced,23,))
$(eval $(call top_test,stash,stash,reduced,24,))
$(eval $(call top_test,pane_expiry,pane_expiry,reduced,25,))
$(eval $(call top_test,throughput,throughput,reduced,26,+lossless))
$(eval $(call top_test,smoke_full,smoke,full,27,))
$(eval $(call top_test,line_rate_full,line_rate,full,28,+lossless))
$(eval $(call top_test,suspect,suspect,reduced,31,))
$(eval $(call top_test,resync_replay,resync_replay,reduced,32,))
$(eval $(call top_test,resync_loss,resync_loss,reduced,33,))
$(eval $(call top_test,resync_inflight,resync_inflight,reduced,37,))
$(eval $(call top_test,throughput_full,throughput,full,30,+lossless))
$(eval $(call top_test,apb_stress,apb_stress,reduced,43,))
$(eval $(call top_test,pattern_spoof,pattern_spoof,reduced,44,))
$(eval $(call top_test,pattern_requote,pattern_requote,reduced,45,))
$(eval $(call top_test,pattern_steady,pattern_steady,reduced,46,))
$(eval $(call top_test,pattern_sets,pattern_sets,reduced,47,))
$(eval $(call top_test,pattern_resync,pattern_resync,reduced,48,))
$(eval $(call top_test,pattern_silence,pattern_silence,reduced,49,))
$(eval $(call top_test,pattern_limits,pattern_limits,reduced,50,))
$(eval $(call top_test,pattern_line_rate,pattern_line_rate,reduced,51,+lossless))
$(eval $(call top_test,momentum_ramp,momentum_ramp,reduced,52,))
$(eval $(call top_test,momentum_narrow,momentum_narrow,reduced,53,))
$(eval $(call top_test,momentum_sets,momentum_sets,reduced,54,))
$(eval $(call top_test,momentum_window,momentum_window,reduced,55,))
$(eval $(call top_test,momentum_scrub,momentum_scrub,reduced,56,))
$(eval $(call top_test,momentum_resync,momentum_resync,reduced,57,))
$(eval $(call top_test,momentum_silence,momentum_silence,reduced,58,))
$(eval $(call top_test,momentum_limits,momentum_limits,reduced,59,))
$(eval $(call top_test,momentum_alerts,momentum_alerts,reduced,60,))
$(eval $(call top_test,momentum_meet,momentum_meet,reduced,61,))
$(eval $(call top_test,momentum_line_rate,momentum_line_rate,reduced,62,+lossless))
$(eval $(call top_test,momentum_drives,momentum_drives,reduced,63,))
$(eval $(call top_test,momentum_edges,momentum_edges,reduced,64,))
$(eval $(call top_test,momentum_reuse,momentum_reuse,reduced,65,))
$(eval $(call top_test,momentum_pending,momentum_pending,reduced,66,))
$(eval $(call top_test,momentum_line_rate_background,momentum_line_rate,reduced,1003,+lossless))
$(eval $(call top_test,seed_switch_burst,seed_switch,reduced,1013,))
$(eval $(call top_test,core_reset_frame_inflight,core_reset_frame,reduced,1001,))
$(eval $(call top_test,throttle_raise,throttle_raise,reduced,70,+gateway=steady))
$(eval $(call top_test,throttle_smoke,throttle_smoke,reduced,71,+gateway=steady))
$(eval $(call top_test,throttle_smoke_full,throttle_smoke,full,72,+gateway=steady))
$(eval $(call top_test,throttle_classes,throttle_classes,reduced,73,+gateway=random +gateway_stall=30))
$(eval $(call top_test,throttle_suspect,throttle_suspect,reduced,74,+gateway=random +gateway_stall=50))
$(eval $(call top_test,throttle_seed_switch,throttle_seed_switch,reduced,75,+gateway=steady))
$(eval $(call top_test,throttle_caps,throttle_caps,reduced,76,+gateway=random +gateway_stall=40))
$(eval $(call top_test,throttle_duration,throttle_duration,reduced,77,+gateway=steady))
$(eval $(call top_test,throttle_guard,throttle_guard,reduced,78,+gateway=random +gateway_stall=20))
$(eval $(call top_test,throttle_sweep,throttle_sweep,reduced,79,+gateway=long +gateway_burst=2 +gateway_stall=6000 +gateway_stalls=1))
$(eval $(call top_test,throttle_limits,throttle_limits,reduced,80,+gateway=steady))
$(eval $(call top_test,throttle_stall,throttle_stall,reduced,81,+gateway=long +gateway_burst=8 +gateway_stall=1000))
$(eval $(call top_test,throttle_release_all,throttle_release_all,reduced,82,+gateway=long +gateway_burst=2 +gateway_stall=20000 +gateway_stalls=1))
$(eval $(call top_test,throttle_silence,throttle_silence,reduced,83,+gateway=steady))
$(eval $(call top_test,throttle_disabled,throttle_disabled,reduced,84,+gateway=random +gateway_stall=25))
$(eval $(call top_test,throttle_settings,throttle_settings,reduced,85,+gateway=random +gateway_stall=30))
$(eval $(call top_test,throttle_core_reset,throttle_core_reset,reduced,86,+gateway=long +gateway_burst=2 +gateway_stall=30000 +gateway_stalls=1))
$(eval $(call top_test,throttle_table,throttle_table,reduced,87,+gateway=random +gateway_stall=50))
$(eval $(call top_test,throttle_line_rate,throttle_line_rate,reduced,88,+lossless +gateway=steady))
$(eval $(call top_test,core_reset_slow_sink,core_reset_slow_sink,reduced,1017,))
$(eval $(call top_test,resync_order_key,resync_order_key,reduced,1018,))

# power-on from a random state with a short core reset, and with a long one
# during which the core clock starts only one cycle before the release
$(eval $(call top_test_random,power_up_2,power_up,reduced,9302,+core_reset=2))
$(eval $(call top_test_random,power_up_3,power_up,reduced,9303,+core_reset=3))
$(eval $(call top_test_random,power_up_4,power_up,reduced,9404,+core_reset=4))
$(eval $(call top_test_random,power_up_5,power_up,reduced,9305,+core_reset=5))
$(eval $(call top_test_random,power_up_6,power_up,reduced,9506,+core_reset=6))
$(eval $(call top_test_random,power_up_7,power_up,reduced,9307,+core_reset=7))
$(eval $(call top_test_random,power_up_8,power_up,reduced,9308,+core_reset=8))
$(eval $(call top_test_random,power_up_9,power_up,reduced,9309,+core_reset=9))
$(eval $(call top_test_random,power_up_10,power_up,reduced,9410,+core_reset=10))
$(eval $(call top_test_random,power_up_11,power_up,reduced,9311,+core_reset=11))
$(eval $(call top_test_random,power_up_12,power_up,reduced,9412,+core_reset=12))
$(eval $(call top_test_random,power_up_late_12,power_up,reduced,9512,+core_reset=12 +core_clock_late=11))
$(eval $(call top_test_random,power_up_late_40,power_up,reduced,9340,+core_reset=40 +core_clock_late=39))
$(eval $(call top_test_random,power_up_full,power_up,full,9204,+core_reset=4))
