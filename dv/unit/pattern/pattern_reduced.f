-Irtl/lib
-Idv/formal/pattern
rtl/pkg/reduced/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/pattern/pattern.f
dv/formal/pattern/vq_pattern_ref_pkg.sv
dv/formal/pattern/vq_pattern_ref.sv
dv/formal/pattern/vq_pattern_check.sv
dv/unit/pattern/tb_pattern.sv
