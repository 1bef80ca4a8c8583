rtl/alert/vq_alert_pkg.sv
rtl/alert/vq_alert_fifo.sv
rtl/alert/vq_alert_eval.sv
rtl/alert/vq_alert_pair.sv
rtl/alert/vq_alert_state.sv
rtl/alert/vq_alert_trigger.sv
rtl/alert/vq_alert_stats.sv
rtl/alert/vq_alert_dma.sv
rtl/alert/vq_alert.sv
