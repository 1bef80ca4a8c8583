-Irtl/lib
rtl/pkg/full/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/alert/alert.f
dv/unit/alert/tb_alert_eval.sv
