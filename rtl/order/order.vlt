`verilator_config
// records pass whole between stages and each stage reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/order/*" -match "Bits of *"
