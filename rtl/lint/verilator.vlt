`verilator_config
// package constants serve the builds that need them, so unused ones are expected
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// the assertion macros sample the reset in disable iff, which the linter takes
// for a synchronous use of a net that resets flops asynchronously elsewhere
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
// a reset synchronizer's last stage is a shift register bit and the
// asynchronous reset of the logic behind it
lint_off -rule SYNCASYNCNET -file "*rtl/lib/vq_reset_sync.sv" -match "*chain_q*"
