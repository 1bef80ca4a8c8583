[tasks]
prove
write
momentum
cover

[options]
prove: mode bmc
prove: depth 20
write: mode bmc
write: depth 15
momentum: mode bmc
momentum: depth 15
cover: mode cover
cover: depth 22

[engines]
prove: abc bmc3
write: abc bmc3
momentum: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_carry_save.sv vq_pattern_pkg.sv vq_pattern_events.sv vq_pattern_pairs.sv vq_pattern_store.sv vq_pattern_totals.sv vq_pattern_momentum.sv vq_pattern.sv vq_pattern_ref_pkg.sv vq_pattern_ref.sv vq_pattern_check.sv vq_pattern_formal.sv -G EVENTS=3 --top vq_pattern_formal
write: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_carry_save.sv vq_pattern_pkg.sv vq_pattern_events.sv vq_pattern_pairs.sv vq_pattern_store.sv vq_pattern_totals.sv vq_pattern_momentum.sv vq_pattern.sv vq_pattern_ref_pkg.sv vq_pattern_ref.sv vq_pattern_check.sv vq_pattern_formal.sv -G EVENTS=3 --top vq_pattern_formal
momentum: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_carry_save.sv vq_pattern_pkg.sv vq_pattern_events.sv vq_pattern_pairs.sv vq_pattern_store.sv vq_pattern_totals.sv vq_pattern_momentum.sv vq_pattern.sv vq_pattern_ref_pkg.sv vq_pattern_ref.sv vq_pattern_check.sv vq_pattern_formal.sv -G EVENTS=3 --top vq_pattern_formal
cover: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_carry_save.sv vq_pattern_pkg.sv vq_pattern_events.sv vq_pattern_pairs.sv vq_pattern_store.sv vq_pattern_totals.sv vq_pattern_momentum.sv vq_pattern.sv vq_pattern_ref_pkg.sv vq_pattern_ref.sv vq_pattern_check.sv vq_pattern_formal.sv -G EVENTS=5 --top vq_pattern_formal
prep -top vq_pattern_formal
prove: chformal -assert -remove c:u_check.a_control c:u_check.a_totals c:u_check.a_fired c:u_check.a_momentum_control c:u_check.a_momentum_totals c:u_check.a_momentum_fired
write: chformal -assert -remove c:u_check.a_result c:u_check.a_resp c:u_check.a_resp_due c:u_check.a_eviction c:u_check.a_momentum_eviction c:u_check.a_momentum_control c:u_check.a_momentum_totals c:u_check.a_momentum_fired
momentum: chformal -assert -remove c:u_check.a_result c:u_check.a_resp c:u_check.a_resp_due c:u_check.a_eviction c:u_check.a_momentum_eviction c:u_check.a_control c:u_check.a_totals c:u_check.a_fired
memory_map
opt

[files]
lib/vq_assert.svh rtl/lib/vq_assert.svh
vq_cfg_pkg.sv dv/formal/pattern/vq_cfg_pkg.sv
vq_pkg.sv rtl/pkg/vq_pkg.sv
vq_ram_1r1w.sv rtl/lib/vq_ram_1r1w.sv
vq_prefix_adder.sv rtl/lib/vq_prefix_adder.sv
vq_carry_save.sv rtl/lib/vq_carry_save.sv
vq_pattern_pkg.sv rtl/pattern/vq_pattern_pkg.sv
vq_pattern_events.sv rtl/pattern/vq_pattern_events.sv
vq_pattern_pairs.sv rtl/pattern/vq_pattern_pairs.sv
vq_pattern_store.sv rtl/pattern/vq_pattern_store.sv
vq_pattern_totals.sv rtl/pattern/vq_pattern_totals.sv
vq_pattern_momentum.sv rtl/pattern/vq_pattern_momentum.sv
vq_pattern.sv rtl/pattern/vq_pattern.sv
vq_pattern_ref_pkg.sv dv/formal/pattern/vq_pattern_ref_pkg.sv
vq_pattern_ref.sv dv/formal/pattern/vq_pattern_ref.sv
vq_pattern_check.sv dv/formal/pattern/vq_pattern_check.sv
vq_pattern_harness.svh dv/formal/pattern/vq_pattern_harness.svh
vq_pattern_formal.sv dv/formal/pattern/vq_pattern_formal.sv
