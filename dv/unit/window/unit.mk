UNIT_TESTS += test-window

WINDOW_F := dv/unit/window/window.f

# a small bank, the participant directory's geometry, the longest pane at the
# full event rate, and a small bank from a random start state
.PHONY: test-window
test-window:
	$(call sim_run,$(WINDOW_F),tb_window,$(SEED))
	$(call sim_run,$(WINDOW_F),tb_window,$(SEED),-GKEYS=4096 -GLANES=6)
	$(call sim_run,$(WINDOW_F),tb_window,$(SEED),+longest)
	$(call sim_run_random,$(WINDOW_F),tb_window,$(SEED),vq_window_bank)
