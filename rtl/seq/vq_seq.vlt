`verilator_config
// of the pending set the sequencer loads only the pane width, the skew
// allowance, the seeds and the key mode
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/vq_seq_pane.sv" -match "*cfg_pending_i*"
