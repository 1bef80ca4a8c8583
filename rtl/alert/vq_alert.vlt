`verilator_config
// the assertion macros sample rst_ni in disable iff, beside its use as the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*rtl/alert/*"
