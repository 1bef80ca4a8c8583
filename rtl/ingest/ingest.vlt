`verilator_config
// the assertion macros sample each reset in disable iff, which the linter
// counts as a synchronous use of a net that elsewhere resets flops
lint_off -rule SYNCASYNCNET -file "*rtl/ingest/*" -match "*rst_ni*"
// a reset synchronizer's last stage is both a shift register bit and the
// asynchronous reset of the logic behind it
lint_off -rule SYNCASYNCNET -file "*rtl/lib/vq_reset_sync.sv" -match "*chain_q*"
