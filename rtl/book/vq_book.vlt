`verilator_config
// the assertion macros sample rst_ni in disable iff, while every flop resets on it asynchronously
lint_off -rule SYNCASYNCNET -file "*rtl/book/*" -match "*rst_ni*"
