rtl/seq/vq_seq_pkg.sv
rtl/seq/vq_seq_pane.sv
rtl/seq/vq_sequencer.sv
