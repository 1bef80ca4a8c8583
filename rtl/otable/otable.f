rtl/otable/vq_ot_pkg.sv
rtl/otable/vq_ot_hash.sv
rtl/otable/vq_ot_decide.sv
rtl/otable/vq_order_table.sv
