FORMAL_TESTS += formal-pattern

# Bounded proof that the pipelined pair table gives the outcomes of one event
# at a time, on two sets of four ways over four participants and four
# symbols: 20 cycles from reset with at most three messages or resyncs after
# the sweep and reads in any slot, so the results of the first two events
# and the reads up to the slot after them are checked. The cover task allows
# five events and shows an eviction, both classes and back-to-back events of
# one set. SymbiYosys runs from the repository root, where the file paths
# start.
PATTERN_SBY_TASKS := prove cover

.PHONY: formal-pattern $(addprefix formal-pattern-,$(PATTERN_SBY_TASKS))
formal-pattern:
	@$(MAKE) --no-print-directory -j2 $(addprefix formal-pattern-,$(PATTERN_SBY_TASKS))

$(addprefix formal-pattern-,$(PATTERN_SBY_TASKS)): formal-pattern-%:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/pattern_$* dv/formal/pattern/pattern.sby $* > $(BUILD)/formal/pattern_$*.log 2>&1 \
	  || { tail -n 30 $(BUILD)/formal/pattern_$*.log; exit 1; }
	@grep -E 'DONE|summary: (reached|unreached)' $(BUILD)/formal/pattern_$*.log
