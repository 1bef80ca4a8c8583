`verilator_config
// each unit reads only its own fields of the shared slot and configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/pattern/vq_pattern.sv" -match "*slot_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pattern/vq_pattern.sv" -match "*'cfg'*"
// the set is the upper bits of the hash, whose lower bits only carry into them
lint_off -rule UNUSEDSIGNAL -file "*rtl/pattern/vq_pattern_events.sv" -match "*hash_upper*"
// the alignment check looks back exactly the tracker's latency
lint_off -rule TICKCOUNT -file "*rtl/pattern/vq_pattern.sv"
// accesses pass whole between stages and each stage reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pattern/vq_pattern_events.sv" -match "Bits of signal are not used: 'slot_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pattern/vq_pattern_totals.sv" -match "Bits of signal are not used: 'access1*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pattern/vq_pattern_momentum.sv" -match "Bits of signal are not used: 'access1*"
