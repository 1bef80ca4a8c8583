rtl/order/vq_order_pkg.sv
rtl/order/vq_order_hash.sv
rtl/order/vq_order_stash.sv
rtl/order/vq_order_ways.sv
rtl/order/vq_order_lookup.sv
rtl/order/vq_order_decide.sv
rtl/order/vq_order_check.sv
rtl/order/vq_order_reloc_check.sv
rtl/order/vq_order_table.sv
