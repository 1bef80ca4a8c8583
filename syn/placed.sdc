# recovery and removal are timed again once the reset nets can be buffered
unset_path_exceptions -to [all_registers -async_pins]
