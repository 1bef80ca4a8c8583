-Irtl/lib
rtl/pkg/reduced/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/otable/otable.f
dv/unit/otable/tb_otable.sv
