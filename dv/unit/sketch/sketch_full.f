rtl/pkg/full/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-Irtl/lib
rtl/lib/vq_ram_1r1w.sv
rtl/lib/vq_prefix_adder.sv
rtl/lib/vq_carry_save.sv
-f rtl/window/window.f
-f rtl/sketch/sketch.f
dv/unit/sketch/tb_sketch.sv
