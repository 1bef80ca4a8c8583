`verilator_config
// the controller takes only the throttle fields of the configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/throttle/vq_throttle.sv" -match "*cfg_pending_i*"
