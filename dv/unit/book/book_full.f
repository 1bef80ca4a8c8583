-Idv/unit/book
rtl/pkg/full/vq_cfg_pkg.sv
rtl/pkg/vq_pkg.sv
-f rtl/lib/lib.f
-f rtl/book/book.f
dv/unit/book/tb_book.sv
