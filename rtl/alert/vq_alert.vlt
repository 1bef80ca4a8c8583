`verilator_config
// the statistics take only the kind, cause, type, pane and stream time of their slot
lint_off -rule UNUSEDSIGNAL -file "*rtl/alert/vq_alert.sv" -match "*stats_slot*"
