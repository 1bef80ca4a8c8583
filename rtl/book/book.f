rtl/book/vq_book_pkg.sv
rtl/book/vq_book_ovf_edit.sv
rtl/book/vq_book_exec.sv
rtl/book/vq_book_side.sv
rtl/book/vq_book_search.sv
rtl/book/vq_book_recenter.sv
rtl/book/vq_book_header.sv
rtl/book/vq_book.sv
