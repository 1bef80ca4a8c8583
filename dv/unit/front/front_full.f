-Irtl/lib
rtl/pkg/full/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/front/front.f
dv/unit/front/tb_front.sv
