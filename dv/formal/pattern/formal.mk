FORMAL_TESTS += formal-pattern

# Bounded proofs that the pipelined pair tables, spoofing and momentum, give
# the outcomes of one event at a time, on two sets of four ways over four
# participants and four symbols, with at most three messages or resyncs
# after the sweep and reads of either table in any slot. The first slot after
# the sweep arrives in cycle 3. The prove task runs 20 cycles and checks the
# results of the first two slots after the sweep and the reads up to the slot
# after them. The write task runs 15 cycles and checks the control words of
# both tables written by the first four slots after the sweep and the totals
# written by the first. The cover task allows five events and shows five
# back-to-back events into one set, an eviction in each table, every class
# and an open read. SymbiYosys runs from the repository root, where the file
# paths start.
PATTERN_SBY_TASKS := prove write momentum cover

.PHONY: formal-pattern $(addprefix formal-pattern-,$(PATTERN_SBY_TASKS))
formal-pattern:
	@$(MAKE) --no-print-directory -j4 $(addprefix formal-pattern-,$(PATTERN_SBY_TASKS))

$(addprefix formal-pattern-,$(PATTERN_SBY_TASKS)): formal-pattern-%:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/pattern_$* dv/formal/pattern/pattern.sby $* > $(BUILD)/formal/pattern_$*.log 2>&1 \
	  || { tail -n 30 $(BUILD)/formal/pattern_$*.log; exit 1; }
	@grep -E 'DONE|summary: (reached|unreached)' $(BUILD)/formal/pattern_$*.log
