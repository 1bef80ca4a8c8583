rtl/pkg/full/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/order/order.f
dv/unit/order/tb_order_pkg.sv
dv/unit/order/tb_order.sv
