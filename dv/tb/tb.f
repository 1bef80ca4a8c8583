-f rtl/vq_reduced.f
dv/tb/vq_tb_mac.sv
dv/tb/vq_tb_dma.sv
dv/tb/vq_tb_gateway.sv
dv/tb/vq_tb_apb.sv
dv/tb/vq_tb_reloc_watch.sv
dv/tb/vq_tb_scrub_watch.sv
dv/tb/tb.sv
