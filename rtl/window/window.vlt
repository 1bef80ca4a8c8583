`verilator_config
// each unit reads only its own fields of the shared configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_pdir.sv" -match "*cfg_pending_i*"
// the participant directory adds fixed increments, so it takes neither the
// conservative-update base nor the tag from its bank, and only the message
// lane of the updated panes
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_pdir.sv" -match "*bank_base*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_pdir.sv" -match "*bank_link*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_pdir.sv" -match "*bank_res_tag*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_pdir.sv" -match "*bank_upd_pane*"
// a window total fits in the low bits of its adder, so the carry out and the
// upper sum bits are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_window_bank.sv" -match "*total_sum*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_window_bank.sv" -match "*total_carry*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_pdir.sv" -match "*pre_restart_sum*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/window/vq_pdir.sv" -match "*pre_restart_carry*"
