rtl/sketch/vq_sketch.sv
rtl/sketch/vq_heavy_pkg.sv
rtl/sketch/vq_heavy_history.sv
rtl/sketch/vq_heavy_records.sv
rtl/sketch/vq_heavy_tree.sv
rtl/sketch/vq_heavy.sv
