UNIT_TESTS += test-seq

# both builds, and the full build again from a random start state
.PHONY: test-seq
test-seq:
	$(call sim_run,dv/unit/seq/seq_full.f,tb_seq,$(SEED))
	$(call sim_run,dv/unit/seq/seq_reduced.f,tb_seq,$(SEED))
	$(call sim_run_random,dv/unit/seq/seq_full.f,tb_seq,$(SEED),vq_sequencer)
