`verilator_config
// each unit reads only its own fields of the shared configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/sketch/*" -match "*cfg_pending_i*"
// the sketch reads totals, not the updated pane counters of its banks
lint_off -rule UNUSEDSIGNAL -file "*rtl/sketch/vq_sketch.sv" -match "*upd_pane*"
// the tracker taps the sketch output and reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/sketch/vq_heavy.sv" -match "*slot_i*"
// a sketch table read reports the command's own pane number, not the tag
// of the bank, which includes the restart offset
lint_off -rule UNUSEDSIGNAL -file "*rtl/sketch/vq_sketch.sv" -match "*res_tag*"
