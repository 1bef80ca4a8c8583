UNIT_TESTS += test-lib

LIB_F := dv/unit/lib/lib.f

# the shared adder, reducer and priority encoder against plain sums and a
# scan, random and at the carry chains' corners
.PHONY: test-lib
test-lib:
	$(call sim_run,$(LIB_F),tb_lib,$(SEED))
