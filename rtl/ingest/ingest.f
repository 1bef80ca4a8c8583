rtl/ingest/vq_ingest_csum.sv
rtl/ingest/vq_ingest.sv
rtl/ingest/vq_ingest_write.sv
rtl/ingest/vq_msg_fifo.sv
rtl/ingest/vq_port.sv
