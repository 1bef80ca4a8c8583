# protocol models, checked by make model outside CI

MODEL_DIR := $(BUILD)/model
MODEL_CFLAGS := -O2 -mcx16 -std=gnu11
MODEL_RUMUR := rumur --deadlock-detection stuck

# the session model runs twice: one session on two symbols, and two sessions
# sharing one symbol. In the second run a start resync waits until no copy of
# the session is in a port, which keeps it under five minutes, so the cover of
# a start resync with a copy in a port is taken out there.
MODEL_SESSION_PAIR := -e 's/^  SESSIONS: 1;/  SESSIONS: 2;/' \
  -e 's/^  SYMBOLS: 2;/  SYMBOLS: 1;/' \
  -e 's/^  LAST_SEQ: 3;/  LAST_SEQ: 2;/' \
  -e 's/^  PORT_DEPTH: 2;/  PORT_DEPTH: 1;/' \
  -e 's/^  START_WITH_COPIES: true;/  START_WITH_COPIES: false;/' \
  -e '/cover "start resync with an applied copy in a port"/d'

MODELS := vq_session vq_session_pair vq_seq_pipe vq_pane
MODEL_TARGETS += $(addprefix model-,$(MODELS))

$(MODEL_DIR)/vq_session_pair.m: dv/protocol/vq_session.m
	@mkdir -p $(MODEL_DIR)
	sed $(MODEL_SESSION_PAIR) $< > $@
	@grep -q '^  SESSIONS: 2;' $@ || { echo "model size substitution failed"; exit 1; }
	@grep -q '^  START_WITH_COPIES: false;' $@ || { echo "model start substitution failed"; exit 1; }

$(MODEL_DIR)/%.m: dv/protocol/%.m
	@mkdir -p $(MODEL_DIR)
	cp $< $@

$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(MODEL_RUMUR) --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

.PHONY: $(addprefix model-,$(MODELS))

$(addprefix model-,$(MODELS)): model-%: $(MODEL_DIR)/%.bin
	$< > $(MODEL_DIR)/$*.log 2>&1 || { tail -n 60 $(MODEL_DIR)/$*.log; exit 1; }
	@grep -E 'states, .* rules fired' $(MODEL_DIR)/$*.log
	@echo "PASS model-$*"
