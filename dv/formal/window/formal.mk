FORMAL_TESTS += formal-window

# bounded proofs of pane expiry in a window bank of 4 keys (16 steps) and of
# 2 keys (15 steps), and the cover traces that show the steps are reached;
# SymbiYosys runs from the repository root, where the file paths start
.PHONY: formal-window
formal-window:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/window_keys4 dv/formal/window/window.sby keys4
	sby -f -d $(BUILD)/formal/window_keys2 dv/formal/window/window.sby keys2
	sby -f -d $(BUILD)/formal/window_cover dv/formal/window/window.sby cover
