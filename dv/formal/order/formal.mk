FORMAL_TESTS += formal-order

# Bounded proofs of the order table's results and of the one place of the
# watched key, on two ways of two buckets of two entries and a stash of two:
# from reset (prove), and after a fixed start that fills the watched key's
# buckets and the stash (filled), each with the cover traces that show what
# its depth reaches. SymbiYosys runs from the repository root, where the file
# paths start.
ORDER_SBY_TASKS := prove cover filled filled_cover

.PHONY: formal-order $(addprefix formal-order-,$(ORDER_SBY_TASKS))
formal-order: $(addprefix formal-order-,$(ORDER_SBY_TASKS))

$(addprefix formal-order-,$(ORDER_SBY_TASKS)): formal-order-%:
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/order_$* dv/formal/order/order.sby $* > $(BUILD)/formal/order_$*.log 2>&1 \
	  || { tail -n 30 $(BUILD)/formal/order_$*.log; exit 1; }
	@grep -E 'DONE|summary: (reached|unreached)' $(BUILD)/formal/order_$*.log
