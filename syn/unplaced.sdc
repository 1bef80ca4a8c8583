# Reset nets are buffered only once the design is placed, so recovery and
# removal at the asynchronous pins are timed from placement on and left out
# before it.
set_false_path -to [all_registers -async_pins]
