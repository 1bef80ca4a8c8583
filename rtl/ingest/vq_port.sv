`include "vq_assert.svh"

module vq_port
  import vq_pkg::*;
(
    input  logic                                 mac_clk_i,
    input  logic                                 mac_rst_ni,
    input  logic         [           63:0]       mac_tdata_i,
    input  logic         [            7:0]       mac_tkeep_i,
    input  logic                                 mac_tlast_i,
    input  logic                                 mac_tuser_i,
    input  logic                                 mac_tvalid_i,
    output logic                                 mac_tready_o,
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  vq_port_cfg_t                         cfg_i,
    input  logic                                 core_ready_i,
    output logic                                 msg_valid_o,
    output logic         [           31:0]       msg_index_o,
    output logic         [   MSG_BITS-1:0]       msg_data_o,
    input  logic                                 msg_ready_i,
    output logic         [PORT_COUNTS-1:0][15:0] count_inc_o
);

  // the core reset on the mac clock resets everything on the mac side that
  // the core depends on: the write stage, the frame counts and the fifo's
  // write pointer
  logic mac_ptr_rst_n;

  vq_reset_sync u_ptr_rst_sync (
      .clk_i (mac_clk_i),
      .rst_ni(rst_ni),
      .rst_no(mac_ptr_rst_n)
  );

  // The parser, the frame counts and the message index are reset only when
  // both resets are asserted. A port reset alone stops the input and lets the
  // beats already taken drain, and a core reset alone leaves the parser
  // running, so neither loses work that the port has finished. Both resets
  // are released on the mac clock, so the combined release is synchronous.
  logic hold_rst_n;

  assign hold_rst_n = mac_rst_ni || mac_ptr_rst_n;

  // levels seen on the mac side
  logic enable_m;
  logic core_ready_m;
  logic port_run_m;
  logic core_run_m;

  vq_sync u_enable_sync (
      .clk_i (mac_clk_i),
      .rst_ni(hold_rst_n),
      .d_i   (cfg_i.enable),
      .q_o   (enable_m)
  );

  vq_sync u_ready_sync (
      .clk_i (mac_clk_i),
      .rst_ni(hold_rst_n),
      .d_i   (core_ready_i),
      .q_o   (core_ready_m)
  );

  vq_sync u_port_run_sync (
      .clk_i (mac_clk_i),
      .rst_ni(hold_rst_n),
      .d_i   (mac_rst_ni),
      .q_o   (port_run_m)
  );

  vq_sync u_core_run_sync (
      .clk_i (mac_clk_i),
      .rst_ni(hold_rst_n),
      .d_i   (mac_ptr_rst_n),
      .q_o   (core_run_m)
  );

  // start of a core reset on the mac side. The synchronizer's output in
  // this cycle is the sample taken one edge earlier, so the beat taken at
  // that edge is the first after the assertion. The parser sees the core not
  // ready from this cycle and keeps the end of a frame whose last beat was
  // that one.
  logic core_run_q;
  logic core_start;

  always_ff @(posedge mac_clk_i or negedge hold_rst_n) begin
    if (!hold_rst_n) begin
      core_run_q <= 1'b0;
    end else begin
      core_run_q <= core_run_m;
    end
  end

  assign core_start = core_run_q && !core_run_m;

  // mac side

  logic                             parse_valid;
  logic           [   MSG_BITS-1:0] parse_data;
  logic           [PORT_COUNTS-1:0] frame_count;
  logic                             wr_valid;
  vq_fifo_entry_t                   wr_entry;
  logic                             wr_full;
  logic                             wr_drop;
  logic                             wr_run;
  logic                             parse_busy;
  logic                             write_busy;

  vq_ingest u_ingest (
      .clk_i        (mac_clk_i),
      .rst_ni       (hold_rst_n),
      .tdata_i      (mac_tdata_i),
      .tkeep_i      (mac_tkeep_i),
      .tlast_i      (mac_tlast_i),
      .tuser_i      (mac_tuser_i),
      .tvalid_i     (mac_tvalid_i),
      .tready_i     (wr_run),
      .abort_i      (!port_run_m),
      .core_start_i (core_start),
      .enable_i     (enable_m),
      .core_ready_i (core_ready_m && core_run_m),
      .mac_addr_i   (cfg_i.mac_addr),
      .mac_filter_i (cfg_i.mac_filter),
      .ip_addr_i    (cfg_i.ip_addr),
      .udp_port_i   (cfg_i.udp_port),
      .msg_valid_o  (parse_valid),
      .msg_data_o   (parse_data),
      .frame_count_o(frame_count),
      .busy_o       (parse_busy)
  );

  vq_ingest_write u_write (
      .clk_i        (mac_clk_i),
      .rst_ni       (hold_rst_n),
      .wr_rst_ni    (mac_ptr_rst_n),
      .abort_i      (!port_run_m),
      .core_start_i (core_start),
      .msg_valid_i  (parse_valid),
      .msg_data_i   (parse_data),
      .frame_count_i(frame_count),
      .fifo_full_i  (wr_full),
      .fifo_valid_o (wr_valid),
      .fifo_entry_o (wr_entry),
      .fifo_drop_o  (wr_drop),
      .busy_o       (write_busy)
  );

  assign mac_tready_o = wr_run;

  // crossing

  logic                            rd_valid;
  logic                            rd_flush;
  logic                            rd_flushing;
  vq_fifo_entry_t                  rd_entry;
  logic                            rd_ready;
  logic           [FIFO_PTR_W-1:0] rd_drops;

  vq_msg_fifo u_fifo (
      .wclk_i       (mac_clk_i),
      .wrst_ni      (mac_rst_ni),
      .wptr_rst_ni  (mac_ptr_rst_n),
      .wr_valid_i   (wr_valid),
      .wr_entry_i   (wr_entry),
      .wr_full_o    (wr_full),
      .wr_drop_i    (wr_drop),
      .wr_run_o     (wr_run),
      .wr_idle_i    (!parse_busy && !write_busy),
      .rclk_i       (clk_i),
      .rrst_ni      (rst_ni),
      .rd_valid_o   (rd_valid),
      .rd_flush_o   (rd_flush),
      .rd_flushing_o(rd_flushing),
      .rd_entry_o   (rd_entry),
      .rd_ready_i   (rd_ready),
      .rd_drops_o   (rd_drops)
  );

  // core side: status entries and flushed entries are consumed here

  logic status_head;
  logic flushed_msg;
  logic rd_message;
  logic out_load;
  logic out_discard;

  assign status_head = rd_valid && rd_entry.is_status;
  assign flushed_msg = rd_valid && rd_flush && !rd_entry.is_status;
  assign rd_message  = rd_valid && !rd_flush && !rd_entry.is_status;
  assign rd_ready    = rd_valid && (rd_flush || rd_entry.is_status || out_load);

  // message output register, refilled in the cycle it is taken
  logic                out_valid_q;
  logic [        31:0] out_index_q;
  logic [MSG_BITS-1:0] out_data_q;

  // the port's valid is a copy that nothing in the unit reads
  (* keep *)
  logic                port_valid_q;

  // a flush discards the presented message unless the core takes it in
  // the same cycle
  assign out_discard = out_valid_q && !msg_ready_i && rd_flushing;
  assign out_load    = !out_valid_q || msg_ready_i || rd_flushing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      port_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= rd_message;
      port_valid_q <= rd_message;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && rd_message) begin
      out_index_q <= rd_entry.index;
      out_data_q  <= rd_entry.data;
    end
  end

  assign msg_valid_o = port_valid_q;
  assign msg_index_o = out_index_q;
  assign msg_data_o  = out_data_q;

  logic [PORT_COUNTS-1:0][15:0] count_d;

  always_comb begin
    count_d = status_head ? rd_entry.data : '0;
    count_d[PORT_MESSAGES] = 16'(out_valid_q && msg_ready_i);
    count_d[PORT_FIFO_FULL] = 16'(rd_drops);
    count_d[PORT_RESET] = 16'(flushed_msg) + 16'(out_discard);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc_o <= '0;
    end else begin
      count_inc_o <= count_d;
    end
  end

  `VQ_ASSERT(a_valid_copy, clk_i, rst_ni, port_valid_q == out_valid_q)
  `VQ_ASSERT(a_msg_stable, clk_i, rst_ni,
             msg_valid_o && !msg_ready_i && !rd_flushing |=> msg_valid_o && $stable(msg_index_o)
             && $stable(msg_data_o))
  `VQ_ASSERT(a_flush_discards, clk_i, rst_ni,
             msg_valid_o && !msg_ready_i && rd_flushing |=> !msg_valid_o)
  `VQ_ASSERT(a_flush_no_wait, clk_i, rst_ni, rd_flushing && rd_valid |-> rd_ready)
  `VQ_ASSERT(
      a_status_core_fields, clk_i, rst_ni,
      status_head |-> (rd_entry.data[16*PORT_MESSAGES+:16] == '0) && (rd_entry.data[16*PORT_FIFO_FULL+:16] == '0) && (rd_entry.data[16*PORT_RESET+:16] == '0))
  `VQ_ASSERT(a_no_transfer_in_reset, mac_clk_i, mac_rst_ni, !mac_ptr_rst_n |-> !wr_valid)
  `VQ_ASSERT(a_no_index_in_core_reset, mac_clk_i, hold_rst_n, !core_run_m |-> !parse_valid)
  `VQ_ASSERT_KNOWN(a_msg_valid_known, clk_i, rst_ni, msg_valid_o)
  `VQ_ASSERT_KNOWN(a_count_known, clk_i, rst_ni, count_inc_o)
  `VQ_ASSERT_KNOWN(a_tready_known, mac_clk_i, mac_rst_ni, mac_tready_o)

endmodule
