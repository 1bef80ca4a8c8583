UNIT_TESTS += test-ingest

# once from reset, once with the port's registers started at random values
.PHONY: test-ingest
test-ingest:
	$(call sim_run,dv/unit/ingest/ingest_tb.f,tb_ingest,$(SEED),)
	$(call sim_run_random,dv/unit/ingest/ingest_tb.f,tb_ingest,$(SEED),vq_port,)
