`include "vq_assert.svh"

module vq_msg_fifo
  import vq_pkg::*;
(
    input  logic                            wclk_i,
    input  logic                            wrst_ni,
    input  logic                            wptr_rst_ni,
    input  logic                            wr_valid_i,
    input  vq_fifo_entry_t                  wr_entry_i,
    output logic                            wr_full_o,
    input  logic                            wr_drop_i,
    output logic                            wr_run_o,
    input  logic                            wr_idle_i,
    input  logic                            rclk_i,
    input  logic                            rrst_ni,
    output logic                            rd_valid_o,
    output logic                            rd_flush_o,
    output logic                            rd_flushing_o,
    output vq_fifo_entry_t                  rd_entry_o,
    input  logic                            rd_ready_i,
    output logic           [FIFO_PTR_W-1:0] rd_drops_o
);

  localparam int unsigned ADDR_W = FIFO_PTR_W - 1;
  localparam int unsigned ENTRY_W = $bits(vq_fifo_entry_t);
  localparam logic [FIFO_PTR_W-1:0] DEPTH = FIFO_PTR_W'(vq_cfg_pkg::MSG_FIFO_DEPTH);

  // the one bit that changes when a gray count advances
  function automatic logic [FIFO_PTR_W-1:0] gray_step(input logic [FIFO_PTR_W-1:0] gray);
    return bin2gray(gray2bin(gray) + 1'b1) ^ gray;
  endfunction

  // write side flush handshake. Bit 0 of the state is the flush request and
  // crosses to the read side as it is, so it must stay a register bit.
  typedef enum logic [1:0] {
    WR_REQUEST = 2'b01,
    WR_RELEASE = 2'b00,
    WR_RUN     = 2'b10
  } wr_state_e;

  wr_state_e                  wr_state_q;
  logic                       ack_w;
  logic                       ack_q;

  logic      [FIFO_PTR_W-1:0] wptr;
  logic      [FIFO_PTR_W-1:0] wptr_gray_q;
  logic      [FIFO_PTR_W-1:0] wptr_gray_r;
  logic      [FIFO_PTR_W-1:0] rptr_q;
  logic      [FIFO_PTR_W-1:0] rptr_gray_q;
  logic      [FIFO_PTR_W-1:0] rptr_gray_w;
  logic      [FIFO_PTR_W-1:0] rptr_w_q;
  logic      [FIFO_PTR_W-1:0] drop_gray_q;
  logic      [FIFO_PTR_W-1:0] drop_gray_r;
  logic      [FIFO_PTR_W-1:0] wr_level;
  logic                       req_r;
  logic                       empty;
  logic                       rd_re;
  logic                       out_valid_q;
  logic                       out_flush_q;

  // write pointer and drop count, kept in gray code alone. They are reset by
  // the core reset, never by the port reset, and each advance toggles one
  // register bit, so the read side never samples a multi-bit change even if
  // a port reset disturbs the enable.

  always_ff @(posedge wclk_i or negedge wptr_rst_ni) begin
    if (!wptr_rst_ni) begin
      wptr_gray_q <= '0;
      drop_gray_q <= '0;
      rptr_w_q    <= '0;
    end else begin
      wptr_gray_q <= wptr_gray_q ^ ({FIFO_PTR_W{wr_valid_i}} & gray_step(wptr_gray_q));
      drop_gray_q <= drop_gray_q ^ ({FIFO_PTR_W{wr_drop_i}} & gray_step(drop_gray_q));
      rptr_w_q    <= gray2bin(rptr_gray_w);
    end
  end

  assign wptr = gray2bin(wptr_gray_q);

  vq_sync #(
      .WIDTH(FIFO_PTR_W)
  ) u_rptr_sync (
      .clk_i (wclk_i),
      .rst_ni(wptr_rst_ni),
      .d_i   (rptr_gray_q),
      .q_o   (rptr_gray_w)
  );

  // entries after the write in flight, against a read pointer that may lag
  assign wr_level  = wptr + FIFO_PTR_W'(wr_valid_i) - rptr_w_q;
  assign wr_full_o = wr_level >= DEPTH;

  vq_ram_dc #(
      .WIDTH(ENTRY_W),
      .DEPTH(vq_cfg_pkg::MSG_FIFO_DEPTH)
  ) u_ram (
      .wclk_i (wclk_i),
      .wrst_ni(wptr_rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(wptr[ADDR_W-1:0]),
      .wdata_i(wr_entry_i),
      .rclk_i (rclk_i),
      .rrst_ni(rrst_ni),
      .re_i   (rd_re),
      .raddr_i(rptr_q[ADDR_W-1:0]),
      .rdata_o(rd_entry_o)
  );

  // flush handshake, write side: request, wait for the acknowledge, drop the
  // request, wait for the acknowledge to drop, then run. The request is held
  // until the messages that the parser drains after the reset are written
  // and every written entry has been read, so none is read after it falls.

  always_ff @(posedge wclk_i or negedge wrst_ni) begin
    if (!wrst_ni) begin
      wr_state_q <= WR_REQUEST;
    end else begin
      case (wr_state_q)
        WR_REQUEST: if (ack_w && wr_idle_i && (wptr == rptr_w_q)) wr_state_q <= WR_RELEASE;
        WR_RELEASE: if (!ack_w) wr_state_q <= WR_RUN;
        WR_RUN:     wr_state_q <= WR_RUN;
        default:    wr_state_q <= WR_REQUEST;
      endcase
    end
  end

  vq_sync u_ack_sync (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   (ack_q),
      .q_o   (ack_w)
  );

  assign wr_run_o = wr_state_q == WR_RUN;

  // read side

  vq_sync #(
      .WIDTH(FIFO_PTR_W)
  ) u_wptr_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (wptr_gray_q),
      .q_o   (wptr_gray_r)
  );

  vq_sync u_req_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (wr_state_q[0]),
      .q_o   (req_r)
  );

  assign empty = rptr_gray_q == wptr_gray_r;
  assign rd_re = !empty && (!out_valid_q || rd_ready_i);

  // entries read while the request stands are tagged for discard, and the
  // request also tags the entry already presented
  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      rptr_q      <= '0;
      rptr_gray_q <= '0;
      out_valid_q <= 1'b0;
      out_flush_q <= 1'b0;
      ack_q       <= 1'b0;
    end else begin
      if (rd_re) begin
        rptr_q      <= rptr_q + 1'b1;
        rptr_gray_q <= bin2gray(rptr_q + 1'b1);
        out_valid_q <= 1'b1;
        out_flush_q <= req_r;
      end else if (rd_ready_i) begin
        out_valid_q <= 1'b0;
      end
      ack_q <= req_r && empty;
    end
  end

  assign rd_valid_o    = out_valid_q;
  assign rd_flush_o    = out_flush_q || req_r;
  assign rd_flushing_o = req_r;

  // fifo-full drops, counted on the write side in gray code

  logic [FIFO_PTR_W-1:0] drop_r_bin;
  logic [FIFO_PTR_W-1:0] drop_seen_q;

  vq_sync #(
      .WIDTH(FIFO_PTR_W)
  ) u_drop_sync (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (drop_gray_q),
      .q_o   (drop_gray_r)
  );

  assign drop_r_bin = gray2bin(drop_gray_r);

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      drop_seen_q <= '0;
      rd_drops_o  <= '0;
    end else begin
      drop_seen_q <= drop_r_bin;
      rd_drops_o  <= drop_r_bin - drop_seen_q;
    end
  end

  // assertions

  `VQ_ASSERT(a_no_overflow, wclk_i, wptr_rst_ni, wr_valid_i |-> (wptr - rptr_w_q) < DEPTH)
  `VQ_ASSERT(a_message_in_run, wclk_i, wrst_ni,
             wr_valid_i && !wr_entry_i.is_status |-> (wr_state_q == WR_REQUEST) || $past
             (wr_run_o, 2))
  `VQ_ASSERT(a_release_drained, wclk_i, wrst_ni, wr_state_q == WR_RELEASE |-> $past
                                                 (wr_state_q == WR_RELEASE || wr_idle_i))
  `VQ_ASSERT(a_wptr_gray_step, wclk_i, wptr_rst_ni, $countones(wptr_gray_q ^ $past(wptr_gray_q))
             <= 1)
  `VQ_ASSERT(a_drop_gray_step, wclk_i, wptr_rst_ni, $countones(drop_gray_q ^ $past(drop_gray_q))
             <= 1)
  `VQ_ASSERT(a_rptr_gray_step, rclk_i, rrst_ni, $countones(rptr_gray_q ^ $past(rptr_gray_q)) <= 1)
  `VQ_ASSERT(a_no_underflow, rclk_i, rrst_ni, rd_re |-> wptr_gray_r != rptr_gray_q)
  `VQ_ASSERT(a_ack_needs_req, rclk_i, rrst_ni, ack_q |-> $past(req_r))
  `VQ_ASSERT(a_out_stable, rclk_i, rrst_ni, rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable
                                            (rd_entry_o) && ($past(rd_flush_o) -> rd_flush_o))
  `VQ_ASSERT(a_flush_tags, rclk_i, rrst_ni, req_r && rd_valid_o |-> rd_flush_o)
  `VQ_ASSERT_KNOWN(a_full_known, wclk_i, wptr_rst_ni, wr_full_o)
  `VQ_ASSERT_KNOWN(a_rd_valid_known, rclk_i, rrst_ni, rd_valid_o)

endmodule
