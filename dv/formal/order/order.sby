[tasks]
prove
cover
filled
filled_cover

[options]
prove: mode bmc
prove: depth 18
cover: mode cover
cover: depth 26
filled: mode bmc
filled: depth 28
filled_cover: mode cover
filled_cover: depth 28

[engines]
prove: abc bmc3
cover: smtbmc yices
filled: abc bmc3
filled_cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_priority_encoder.sv vq_order_pkg.sv vq_order_hash.sv vq_order_stash.sv vq_order_ways.sv vq_order_lookup.sv vq_order_decide.sv vq_order_check.sv vq_order_reloc_check.sv vq_order_table.sv vq_order_formal.sv --top vq_order_formal
cover: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_priority_encoder.sv vq_order_pkg.sv vq_order_hash.sv vq_order_stash.sv vq_order_ways.sv vq_order_lookup.sv vq_order_decide.sv vq_order_check.sv vq_order_reloc_check.sv vq_order_table.sv vq_order_formal.sv --top vq_order_formal
filled: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_priority_encoder.sv vq_order_pkg.sv vq_order_hash.sv vq_order_stash.sv vq_order_ways.sv vq_order_lookup.sv vq_order_decide.sv vq_order_check.sv vq_order_reloc_check.sv vq_order_table.sv vq_order_formal.sv -G FILL=6 -G PREFIX=11 --top vq_order_formal
filled_cover: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_priority_encoder.sv vq_order_pkg.sv vq_order_hash.sv vq_order_stash.sv vq_order_ways.sv vq_order_lookup.sv vq_order_decide.sv vq_order_check.sv vq_order_reloc_check.sv vq_order_table.sv vq_order_formal.sv -G FILL=6 -G PREFIX=11 --top vq_order_formal
prep -top vq_order_formal
memory_map
opt

[files]
lib/vq_assert.svh rtl/lib/vq_assert.svh
vq_cfg_pkg.sv dv/formal/order/vq_cfg_pkg.sv
vq_pkg.sv rtl/pkg/vq_pkg.sv
vq_ram_1r1w.sv rtl/lib/vq_ram_1r1w.sv
vq_priority_encoder.sv rtl/lib/vq_priority_encoder.sv
vq_order_pkg.sv rtl/order/vq_order_pkg.sv
vq_order_hash.sv rtl/order/vq_order_hash.sv
vq_order_stash.sv rtl/order/vq_order_stash.sv
vq_order_ways.sv rtl/order/vq_order_ways.sv
vq_order_lookup.sv rtl/order/vq_order_lookup.sv
vq_order_decide.sv rtl/order/vq_order_decide.sv
vq_order_check.sv rtl/order/vq_order_check.sv
vq_order_reloc_check.sv rtl/order/vq_order_reloc_check.sv
vq_order_table.sv rtl/order/vq_order_table.sv
vq_order_formal.sv dv/formal/order/vq_order_formal.sv
