// the ingest, order table, book and register block signals below are unit
// internals, named by hierarchy
bind vq_top vq_top_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .core_rst_ni(core_rst_n),
    .mac0_clk_i(mac0_clk_i),
    .mac0_rst_ni(mac0_rst_n),
    .mac0_tvalid_i(mac0_tvalid_i),
    .mac0_tready_i(mac0_tready_o),
    .mac1_clk_i(mac1_clk_i),
    .mac1_rst_ni(mac1_rst_n),
    .mac1_tvalid_i(mac1_tvalid_i),
    .mac1_tready_i(mac1_tready_o),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .paddr_i(paddr_i),
    .pwdata_i(pwdata_i),
    .port0_count_inc_i(port0_count_inc),
    .port1_count_inc_i(port1_count_inc),
    .seq_slot_i(seq_slot),
    .book_slot_i(book_slot),
    .end_slot_i(end_slot),
    .gap_i(gap),
    .stash_full_i(stash_full),
    .overflow_full_i(overflow_full),
    .crossed_i(crossed),
    .alert_dropped_i(alert_dropped),
    .stats_dropped_i(stats_dropped),
    .init_done_i(init_done),
    .payload_i({u_port1.u_ingest.emit, u_port0.u_ingest.emit}),
    .vlan_i({u_port1.u_ingest.tag_q, u_port0.u_ingest.tag_q}),
    .ip_options_i({u_port1.u_ingest.ihl > 4'd5, u_port0.u_ingest.ihl > 4'd5}),
    .udp_checksum_set_i({u_port1.u_ingest.udp_csum_set_q, u_port0.u_ingest.udp_csum_set_q}),
    .payload_lane2_i({
      u_port1.u_ingest.payload_pos_q[2:0] == 3'd2, u_port0.u_ingest.payload_pos_q[2:0] == 3'd2
    }),
    .payload_lane6_i({
      u_port1.u_ingest.payload_pos_q[2:0] == 3'd6, u_port0.u_ingest.payload_pos_q[2:0] == 3'd6
    }),
    .stash_full_level_i(u_order_table.full_q),
    .commit_busy_i(u_csr.commit_busy_q),
    .recenter_i(u_book.inject),
    .cross_healed_i      (u_book.u_header.check && !u_book.u_header.crossed
                          && u_book.u_header.prior.crossing.valid && !u_book.u_header.past_grace)
);
