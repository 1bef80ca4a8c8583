-Irtl/lib
rtl/pkg/full/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/csr/csr.f
dv/unit/csr/tb_csr.sv
