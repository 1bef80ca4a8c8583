rtl/csr/vq_csr_pkg.sv
rtl/csr/vq_csr_counters.sv
rtl/csr/vq_csr_cmd.sv
rtl/csr/vq_csr.sv
