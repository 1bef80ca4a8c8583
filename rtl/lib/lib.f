-Irtl/lib
rtl/lib/vq_sync.sv
rtl/lib/vq_reset_sync.sv
rtl/lib/vq_priority_encoder.sv
rtl/lib/vq_prefix_adder.sv
rtl/lib/vq_carry_save.sv
rtl/lib/vq_ram_tiles.sv
rtl/lib/vq_ram_1r1w.sv
rtl/lib/vq_ram_dc.sv
