dv/cover/vq_top_cover.sv
dv/cover/vq_top_cover_bind.sv
