-f rtl/ingest/ingest.f
-f rtl/front/front.f
-f rtl/seq/seq.f
-f rtl/order/order.f
-f rtl/book/book.f
-f rtl/window/window.f
-f rtl/sketch/sketch.f
-f rtl/pattern/pattern.f
-f rtl/alert/alert.f
-f rtl/throttle/throttle.f
-f rtl/csr/csr.f
rtl/top/vq_top.sv
