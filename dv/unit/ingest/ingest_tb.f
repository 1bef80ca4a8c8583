rtl/pkg/full/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/ingest/ingest.f
dv/unit/ingest/tb_ingest_pkg.sv
dv/unit/ingest/tb_ingest.sv
