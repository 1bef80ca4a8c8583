`verilator_config
// APB protection is ignored by the specification
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/vq_csr.sv" -match "*pprot_i*"
// the slot at the end of the pipeline is watched for its kind, cause and epoch flag only
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/vq_csr.sv" -match "*end_slot_i*"
