rtl/window/vq_window_pkg.sv
rtl/window/vq_window_bank.sv
rtl/window/vq_pdir.sv
