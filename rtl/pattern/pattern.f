rtl/pattern/vq_pattern_pkg.sv
rtl/pattern/vq_pattern_events.sv
rtl/pattern/vq_pattern_pairs.sv
rtl/pattern/vq_pattern_store.sv
rtl/pattern/vq_pattern_totals.sv
rtl/pattern/vq_pattern_momentum.sv
rtl/pattern/vq_pattern.sv
