rtl/throttle/vq_throttle_pkg.sv
rtl/throttle/vq_throttle_times.sv
rtl/throttle/vq_throttle_compare.sv
rtl/throttle/vq_throttle_table.sv
rtl/throttle/vq_throttle_queue.sv
rtl/throttle/vq_throttle.sv
