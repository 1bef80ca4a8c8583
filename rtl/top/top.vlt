`verilator_config
// the merge output is the documented interface that the testbench observes
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/vq_top.sv" -match "*merge_slot*"
