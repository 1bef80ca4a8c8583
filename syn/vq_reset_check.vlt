`verilator_config
// the bench holds the APB inputs idle, so the counters' clear is constant and
// its loops fold away
lint_off -rule UNUSEDLOOP -file "*rtl/csr/vq_csr_counters.sv"
