# order table pipeline model, in two halves that each finish in minutes:
# relocation with one generation, and generations with no relocation on a
# stash of one entry, which keeps that half under five minutes
ORDER_MODEL_DIR := $(BUILD)/model-order
ORDER_MODELS := vq_order_pipe_reloc vq_order_pipe_gen
MODEL_TARGETS += model-order

$(ORDER_MODEL_DIR)/vq_order_pipe_reloc.m: dv/protocol/order/vq_order_pipe.m
	@mkdir -p $(ORDER_MODEL_DIR)
	cp $< $@

$(ORDER_MODEL_DIR)/vq_order_pipe_gen.m: dv/protocol/order/vq_order_pipe.m
	@mkdir -p $(ORDER_MODEL_DIR)
	sed -e 's/^  GENERATIONS: false;/  GENERATIONS: true;/' -e 's/^  STASH: 2;/  STASH: 1;/' $< > $@
	@grep -q '^  GENERATIONS: true;' $@ || { echo "model substitution failed"; exit 1; }
	@grep -q '^  STASH: 1;' $@ || { echo "model size substitution failed"; exit 1; }

$(ORDER_MODEL_DIR)/%.c: $(ORDER_MODEL_DIR)/%.m
	rumur --deadlock-detection stuck --output $@ $<

$(ORDER_MODEL_DIR)/%.bin: $(ORDER_MODEL_DIR)/%.c
	$(CC) -O2 -mcx16 -std=gnu11 -o $@ $< -lpthread

.PHONY: model-order
model-order: $(addprefix $(ORDER_MODEL_DIR)/,$(addsuffix .bin,$(ORDER_MODELS)))
	@set -e; for m in $(ORDER_MODELS); do \
	  $(ORDER_MODEL_DIR)/$$m.bin > $(ORDER_MODEL_DIR)/$$m.log 2>&1 || { tail -n 60 $(ORDER_MODEL_DIR)/$$m.log; exit 1; }; \
	  grep -q 'No error found' $(ORDER_MODEL_DIR)/$$m.log || { tail -n 60 $(ORDER_MODEL_DIR)/$$m.log; exit 1; }; \
	  grep -E 'states, .* rules fired' $(ORDER_MODEL_DIR)/$$m.log; \
	done
	@echo "PASS model-order"
