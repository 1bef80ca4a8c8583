-Irtl/lib
rtl/pkg/reduced/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/throttle/throttle.f
dv/unit/throttle/tb_throttle_pkg.sv
dv/unit/throttle/tb_throttle_ref.sv
dv/unit/throttle/tb_throttle.sv
