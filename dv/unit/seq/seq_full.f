-Irtl/lib
rtl/pkg/full/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/seq/seq.f
dv/unit/seq/tb_seq.sv
