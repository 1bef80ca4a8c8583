UNIT_TESTS += test-csr

test-csr:
	$(call sim_run,dv/unit/csr/csr.f,tb_csr,$(SEED))
	$(call sim_run_random,dv/unit/csr/csr.f,tb_csr,$(SEED),vq_csr)
