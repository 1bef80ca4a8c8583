UNIT_TESTS += test-order

ORDER_F := dv/unit/order/order.f
ORDER_FULL_F := dv/unit/order/order_full.f

# tables of 4 and 16 buckets a way make keys collide; the model's
# counterexamples replay on a stash of 2 as in the model; load and reset run
# at reduced size, one run starts from a random state, two at full size
.PHONY: test-order
test-order:
	$(call sim_run,$(ORDER_F),tb_order,1,+test=chains)
	$(call sim_run,$(ORDER_F),tb_order,2,-GBUCKETS=4 +test=chains)
	$(call sim_run,$(ORDER_F),tb_order,3,-GBUCKETS=4 -GSTASH=2 +test=traces +events=12)
	$(call sim_run,$(ORDER_F),tb_order,4,-GBUCKETS=4 +test=relocation +events=20000)
	$(call sim_run,$(ORDER_F),tb_order,5,-GBUCKETS=16 +test=relocation +events=20000)
	$(call sim_run,$(ORDER_F),tb_order,6,-GBUCKETS=4 +test=stash_full)
	$(call sim_run,$(ORDER_F),tb_order,7,-GBUCKETS=4 +test=generations +events=100)
	$(call sim_run,$(ORDER_F),tb_order,8,+test=generations +events=400)
	$(call sim_run,$(ORDER_F),tb_order,9,+test=load +events=20000)
	$(call sim_run,$(ORDER_F),tb_order,10,+test=reset)
	$(call sim_run_random,$(ORDER_F),tb_order,11,vq_order_table,-GBUCKETS=4 +test=relocation +events=10000)
	$(call sim_run,$(ORDER_FULL_F),tb_order,12,+test=load +events=20000)
	$(call sim_run,$(ORDER_FULL_F),tb_order,13,+test=mixed +events=20000)
	$(call sim_run,$(ORDER_F),tb_order,14,-GBUCKETS=4 +test=drain +events=40)
	$(call sim_run,$(ORDER_F),tb_order,15,-GBUCKETS=4 +test=starve +events=200)
	$(call sim_run,$(ORDER_F),tb_order,16,+test=resync)
