dv/cover/vq_top_cover.sv
dv/cover/vq_top_cover_bind.sv
dv/cover/vq_throttle_cover.sv
dv/cover/vq_throttle_cover_bind.sv
