FORMAL_TESTS += formal-window

# bounded proofs of pane expiry in a window bank of 4 keys (16 steps) and of
# 2 keys (15 steps), and the cover traces that show the steps are reached;
# SymbiYosys runs from the repository root, where the file paths start
WINDOW_SBY_TASKS := keys4 keys2 cover

.PHONY: formal-window $(addprefix formal-window-,$(WINDOW_SBY_TASKS))
formal-window: $(addprefix formal-window-,$(WINDOW_SBY_TASKS))

$(addprefix formal-window-,$(WINDOW_SBY_TASKS)): formal-window-%:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/window_$* dv/formal/window/window.sby $* > $(BUILD)/formal/window_$*.log 2>&1 \
	  || { tail -n 30 $(BUILD)/formal/window_$*.log; exit 1; }
	@grep -E 'DONE|summary: (reached|unreached)' $(BUILD)/formal/window_$*.log
