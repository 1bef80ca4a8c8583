[tasks]
keys4
keys2
cover

[options]
keys4: mode bmc
keys4: depth 16
keys2: mode bmc
keys2: depth 15
cover: mode cover
cover: depth 16

[engines]
keys4: abc bmc3
keys2: abc bmc3
cover: smtbmc yices

[script]
keys4: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_carry_save.sv vq_window_pkg.sv vq_window_bank.sv vq_window_bank_check.sv vq_window_bank_formal.sv -G KEYS=4 --top vq_window_bank_formal
keys2: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_carry_save.sv vq_window_pkg.sv vq_window_bank.sv vq_window_bank_check.sv vq_window_bank_formal.sv -G KEYS=2 --top vq_window_bank_formal
cover: read_slang -DFORMAL -DSYNTHESIS -I lib vq_cfg_pkg.sv vq_pkg.sv vq_ram_1r1w.sv vq_prefix_adder.sv vq_carry_save.sv vq_window_pkg.sv vq_window_bank.sv vq_window_bank_check.sv vq_window_bank_formal.sv -G KEYS=4 --top vq_window_bank_formal
prep -top vq_window_bank_formal

[files]
lib/vq_assert.svh rtl/lib/vq_assert.svh
vq_cfg_pkg.sv rtl/pkg/reduced/vq_cfg_pkg.sv
vq_pkg.sv rtl/pkg/vq_pkg.sv
vq_ram_1r1w.sv rtl/lib/vq_ram_1r1w.sv
vq_prefix_adder.sv rtl/lib/vq_prefix_adder.sv
vq_carry_save.sv rtl/lib/vq_carry_save.sv
vq_window_pkg.sv rtl/window/vq_window_pkg.sv
vq_window_bank.sv rtl/window/vq_window_bank.sv
vq_window_bank_check.sv dv/formal/window/vq_window_bank_check.sv
vq_window_bank_formal.sv dv/formal/window/vq_window_bank_formal.sv
