rtl/sketch/vq_sketch.sv
rtl/sketch/vq_heavy_tree.sv
rtl/sketch/vq_heavy.sv
