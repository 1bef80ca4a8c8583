rtl/pkg/reduced/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-Irtl/lib
rtl/lib/vq_ram_1r1w.sv
rtl/lib/vq_prefix_adder.sv
rtl/lib/vq_carry_save.sv
-f rtl/window/window.f
dv/unit/pdir/tb_pdir.sv
