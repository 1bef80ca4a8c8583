-Irtl/lib
rtl/lib/vq_ram_tiles.sv
rtl/lib/vq_ram_1r1w.sv
rtl/lib/vq_ram_dc.sv
-f rtl/lib/macros/macros.f
dv/unit/ram/tb_ram_pkg.sv
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram_dc_check.sv
dv/unit/ram/tb_ram.sv
