`verilator_config
// package constants serve the builds that need them, so unused ones are expected
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
