[tasks]
prove
wide
times
compare
cover

[options]
prove: mode bmc
prove: depth 22
wide: mode bmc
wide: depth 18
times: mode prove
times: depth 6
compare: mode prove
compare: depth 4
cover: mode cover
cover: depth 22

[engines]
prove: abc bmc3
wide: abc bmc3
times: smtbmc bitwuzla
compare: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg_small.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_throttle_pkg.sv vq_throttle_times.sv vq_throttle_compare.sv vq_throttle_table.sv vq_throttle_queue.sv vq_throttle.sv vq_throttle_check.sv vq_throttle_formal.sv -G ENTRIES=4 -G TIME_FREE_W=16 -G US_FREE_W=6 --top vq_throttle_formal
cover: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg_small.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_throttle_pkg.sv vq_throttle_times.sv vq_throttle_compare.sv vq_throttle_table.sv vq_throttle_queue.sv vq_throttle.sv vq_throttle_check.sv vq_throttle_formal.sv -G ENTRIES=4 -G TIME_FREE_W=16 -G US_FREE_W=6 --top vq_throttle_formal
wide: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_throttle_pkg.sv vq_throttle_times.sv vq_throttle_compare.sv vq_throttle_table.sv vq_throttle_queue.sv vq_throttle.sv vq_throttle_check.sv vq_throttle_formal.sv -G ENTRIES=4 --top vq_throttle_formal
times: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_throttle_pkg.sv vq_throttle_times.sv vq_throttle_times_formal.sv --top vq_throttle_times_formal
compare: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_throttle_pkg.sv vq_throttle_compare.sv vq_throttle_compare_formal.sv --top vq_throttle_compare_formal
prove: prep -top vq_throttle_formal
cover: prep -top vq_throttle_formal
wide: prep -top vq_throttle_formal
times: prep -top vq_throttle_times_formal
compare: prep -top vq_throttle_compare_formal
memory_map
opt

[files]
lib/vq_assert.svh rtl/lib/vq_assert.svh
vq_cfg_pkg.sv rtl/pkg/reduced/vq_cfg_pkg.sv
vq_pkg.sv rtl/pkg/vq_pkg.sv
vq_pkg_small.sv @SMALL_PKG@
vq_ram_1r1w.sv rtl/lib/vq_ram_1r1w.sv
vq_prefix_adder.sv rtl/lib/vq_prefix_adder.sv
vq_throttle_pkg.sv rtl/throttle/vq_throttle_pkg.sv
vq_throttle_times.sv rtl/throttle/vq_throttle_times.sv
vq_throttle_compare.sv rtl/throttle/vq_throttle_compare.sv
vq_throttle_table.sv rtl/throttle/vq_throttle_table.sv
vq_throttle_queue.sv rtl/throttle/vq_throttle_queue.sv
vq_throttle.sv rtl/throttle/vq_throttle.sv
vq_throttle_check.sv dv/formal/throttle/vq_throttle_check.sv
vq_throttle_formal.sv dv/formal/throttle/vq_throttle_formal.sv
vq_throttle_times_formal.sv dv/formal/throttle/vq_throttle_times_formal.sv
vq_throttle_compare_formal.sv dv/formal/throttle/vq_throttle_compare_formal.sv
