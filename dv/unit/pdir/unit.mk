UNIT_TESTS += test-pdir

# reduced and full builds, and the reduced build from a random start state
.PHONY: test-pdir
test-pdir:
	$(call sim_run,dv/unit/pdir/pdir_reduced.f,tb_pdir,$(SEED))
	$(call sim_run,dv/unit/pdir/pdir_full.f,tb_pdir,$(SEED),-GRANDOM_SLOTS=60000)
	$(call sim_run_random,dv/unit/pdir/pdir_reduced.f,tb_pdir,$(SEED),vq_pdir)
