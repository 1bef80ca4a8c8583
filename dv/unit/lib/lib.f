-Irtl/lib
rtl/lib/vq_priority_encoder.sv
rtl/lib/vq_prefix_adder.sv
rtl/lib/vq_carry_save.sv
dv/unit/lib/tb_lib.sv
