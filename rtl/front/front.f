rtl/front/vq_front_pkg.sv
rtl/front/vq_decoder.sv
rtl/front/vq_merge.sv
rtl/front/vq_validator.sv
rtl/front/vq_front.sv
