`include "vq_assert.svh"

module vq_pdir
  import vq_pkg::*, vq_cfg_pkg::*, vq_window_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vq_cfg_t      cfg_pending_i,
    input  logic         cfg_load_i,
    input  vq_slot_t     slot_i,
    output vq_slot_t     slot_o,
    output vq_tbl_resp_t tbl_resp_o,
    output logic         init_done_o,

    output logic [TOTAL_W-1:0] pre_restart_o
);

  localparam int unsigned LATENCY = 7;
  // cycles after slot_i of the bank's results
  localparam int unsigned RESULT_AT = LATENCY - 1;
  localparam int unsigned TAG_W = PANE_TAG_W;
  localparam int unsigned SINCE_W = PANE_IDX_W + 1;
  // a window count holds at most 16 full pane counters
  localparam int unsigned WINDOW_W = PANE_COUNT_W + PANE_IDX_W;

  // active configuration, the fields this unit reads
  logic [31:0] fleeting_ns_q;
  logic [31:0] away_ticks_q;
  logic [31:0] fleeting_ns;
  logic [31:0] away_ticks;

  assign fleeting_ns = slot_i.epoch ? cfg_pending_i.fleeting_ns : fleeting_ns_q;
  assign away_ticks  = slot_i.epoch ? cfg_pending_i.away_ticks : away_ticks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fleeting_ns_q <= '0;
      away_ticks_q  <= '0;
    end else if (cfg_load_i || slot_i.epoch) begin
      fleeting_ns_q <= cfg_pending_i.fleeting_ns;
      away_ticks_q  <= cfg_pending_i.away_ticks;
    end
  end

  // slot classes
  logic bank_ready;
  logic counted;
  logic table_read;
  logic index_in_range;

  assign counted = (slot_i.kind == SLOT_EVENT) && (slot_i.cause == CAUSE_NONE) &&
                   (slot_i.msg.msg_type != MSG_HEARTBEAT) && !slot_i.op.second;
  assign table_read = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_TABLE_READ) &&
                      (slot_i.cmd.table_id == TBL_PARTICIPANT);
  assign index_in_range = (slot_i.cmd.index < 32'(PARTICIPANTS));

  // current pane, as far as the bank uses it; empty slots carry none, so
  // they and the scrubber take the last one
  logic [TAG_W-1:0] pane_q;
  logic [TAG_W-1:0] pane;
  logic             pane_ahead;

  assign pane_ahead = TAG_W'(slot_i.pane[TAG_W-1:0] - pane_q) < TAG_W'(1 << (TAG_W - 1));
  assign pane = (slot_i.kind != SLOT_EMPTY) ? slot_i.pane[TAG_W-1:0] : pane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pane_q <= '0;
    end else if (slot_i.kind != SLOT_EMPTY) begin
      pane_q <= slot_i.pane[TAG_W-1:0];
    end
  end

  // stage 1: fields for the lanes
  logic [PD_LANES-1:0] lanes;
  logic                touch_valid;
  logic [ PRICE_W-1:0] ahead_price;
  logic [ PRICE_W-1:0] behind_price;

  always_comb begin
    lanes = '0;
    lanes[LANE_MESSAGES] = 1'b1;
    lanes[LANE_ADDS] = (slot_i.msg.msg_type == MSG_ADD);
    lanes[LANE_CANCELS] = (slot_i.msg.msg_type == MSG_CANCEL) ||
                          (slot_i.msg.msg_type == MSG_PARTIAL);
    lanes[LANE_EXECUTIONS] = (slot_i.msg.msg_type == MSG_EXECUTE);
    touch_valid = (slot_i.msg.side == SIDE_BID) ? slot_i.bbo_before.bid_valid :
                                                  slot_i.bbo_before.ask_valid;
    // bid: best - price, ask: price - best
    ahead_price = (slot_i.msg.side == SIDE_BID) ? slot_i.bbo_before.bid : slot_i.msg.price;
    behind_price = (slot_i.msg.side == SIDE_BID) ? slot_i.msg.price : slot_i.bbo_before.ask;
  end

  logic                p1_counted;
  logic                p1_restart;
  logic [PD_LANES-1:0] p1_lanes;
  logic                p1_cancel;
  logic [        31:0] p1_time;
  logic [        31:0] p1_add_time;
  logic [        31:0] p1_fleeting_ns;
  logic                p1_away_candidate;
  logic [ PRICE_W-1:0] p1_ahead;
  logic [ PRICE_W-1:0] p1_behind;
  logic [        31:0] p1_away_ticks;
  logic [ SINCE_W-1:0] p1_pane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_counted <= 1'b0;
      p1_restart <= 1'b0;
    end else begin
      p1_counted <= counted;
      p1_restart <= slot_i.restart_sketch;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_lanes <= lanes;
    p1_cancel <= (slot_i.msg.msg_type == MSG_CANCEL);
    p1_time <= slot_i.msg.timestamp[31:0];
    p1_add_time <= slot_i.ot.add_time;
    p1_fleeting_ns <= fleeting_ns;
    p1_away_candidate <= (slot_i.msg.msg_type == MSG_ADD) && !slot_i.suspect &&
                         !slot_i.quarantined && touch_valid;
    p1_ahead <= ahead_price;
    p1_behind <= behind_price;
    p1_away_ticks <= away_ticks;
    p1_pane <= pane[SINCE_W-1:0];
  end

  // stage 2: lifetime, distance from the touch, and panes since the last
  // sketch restart, counted in slot order up to 16; a slot moves the pane by
  // at most 16, so five bits of the pane give the step
  logic [SINCE_W-1:0] last_pane_q;
  logic [SINCE_W-1:0] since_q;
  logic [SINCE_W-1:0] step;
  logic [  SINCE_W:0] since_sum;
  logic [SINCE_W-1:0] since_restart;
  logic               recent;

  assign step = p1_pane - last_pane_q;
  assign since_sum = {1'b0, since_q} + {1'b0, step};
  assign since_restart = p1_restart ? '0 :
                         (since_sum >= (SINCE_W + 1)'(PANES)) ? SINCE_W'(PANES) :
                                                                SINCE_W'(since_sum);
  assign recent = (since_restart < SINCE_W'(PANES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pane_q <= '0;
      since_q     <= SINCE_W'(PANES);
    end else begin
      last_pane_q <= p1_pane;
      since_q     <= since_restart;
    end
  end

  // the lifetime and the distance are formed in 16-bit halves over two
  // cycles, and compared in halves in the next, to keep each carry chain short
  localparam int unsigned HALF_W = 16;

  logic                  p2_counted;
  logic [  PD_LANES-1:0] p2_lanes;
  logic                  p2_cancel;
  logic [      HALF_W:0] p2_lifetime_low;
  logic [    HALF_W-1:0] p2_time_high;
  logic [    HALF_W-1:0] p2_add_time_high;
  logic [          31:0] p2_fleeting_ns;
  logic                  p2_away_candidate;
  logic [      HALF_W:0] p2_behind_low;
  logic [    HALF_W-1:0] p2_ahead_high;
  logic [    HALF_W-1:0] p2_behind_high;
  logic [          31:0] p2_away_ticks;
  logic                  p2_recent;
  logic [PANE_IDX_W-1:0] p2_since_restart;
  logic [PANE_IDX_W-1:0] p2_pane_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_counted <= 1'b0;
    end else begin
      p2_counted <= p1_counted;
    end
  end

  always_ff @(posedge clk_i) begin
    p2_lanes          <= p1_lanes;
    p2_cancel         <= p1_cancel;
    p2_lifetime_low   <= {1'b0, p1_time[HALF_W-1:0]} - {1'b0, p1_add_time[HALF_W-1:0]};
    p2_time_high      <= p1_time[31:HALF_W];
    p2_add_time_high  <= p1_add_time[31:HALF_W];
    p2_fleeting_ns    <= p1_fleeting_ns;
    p2_away_candidate <= p1_away_candidate;
    p2_behind_low     <= {1'b0, p1_ahead[HALF_W-1:0]} - {1'b0, p1_behind[HALF_W-1:0]};
    p2_ahead_high     <= p1_ahead[PRICE_W-1:HALF_W];
    p2_behind_high    <= p1_behind[PRICE_W-1:HALF_W];
    p2_away_ticks     <= p1_away_ticks;
    p2_recent         <= recent;
    p2_since_restart  <= PANE_IDX_W'(since_restart);
    p2_pane_index     <= p1_pane[PANE_IDX_W-1:0];
  end

  // stage 3: upper halves and the restart mask; pane j is (pane - j) mod
  // PANES behind the current one
  logic [PANES-1:0] pre_mask_p2;

  always_comb begin
    for (int j = 0; j < PANES; j++) begin
      pre_mask_p2[j] = p2_recent &&
                       (PANE_IDX_W'(p2_pane_index - PANE_IDX_W'(j)) > p2_since_restart);
    end
  end

  logic                p3_counted;
  logic [PD_LANES-1:0] p3_lanes;
  logic                p3_cancel;
  logic [  HALF_W-1:0] p3_lifetime_high;
  logic [  HALF_W-1:0] p3_fleeting_high;
  logic                p3_lifetime_low_below;
  logic                p3_away_candidate;
  logic [    HALF_W:0] p3_behind_high;
  logic [  HALF_W-1:0] p3_ticks_high;
  logic                p3_behind_low_above;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_counted <= 1'b0;
    end else begin
      p3_counted <= p2_counted;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_lanes <= p2_lanes;
    p3_cancel <= p2_cancel;
    p3_lifetime_high <= p2_time_high - p2_add_time_high - HALF_W'(p2_lifetime_low[HALF_W]);
    p3_fleeting_high <= p2_fleeting_ns[31:HALF_W];
    p3_lifetime_low_below <= (p2_lifetime_low[HALF_W-1:0] < p2_fleeting_ns[HALF_W-1:0]);
    p3_away_candidate <= p2_away_candidate;
    p3_behind_high        <= {1'b0, p2_ahead_high} - {1'b0, p2_behind_high} -
                             (HALF_W + 1)'(p2_behind_low[HALF_W]);
    p3_ticks_high <= p2_away_ticks[31:HALF_W];
    p3_behind_low_above <= (p2_behind_low[HALF_W-1:0] > p2_away_ticks[HALF_W-1:0]);
  end

  // stage 4: the lanes
  logic [PD_LANES-1:0] lanes_p3;

  always_comb begin
    lanes_p3 = p3_lanes;
    lanes_p3[LANE_FLEETING] = p3_cancel &&
        ((p3_lifetime_high < p3_fleeting_high) ||
         ((p3_lifetime_high == p3_fleeting_high) && p3_lifetime_low_below));
    lanes_p3[LANE_AWAY] = p3_away_candidate && !p3_behind_high[HALF_W] &&
        ((p3_behind_high[HALF_W-1:0] > p3_ticks_high) ||
         ((p3_behind_high[HALF_W-1:0] == p3_ticks_high) && p3_behind_low_above));
    if (!p3_counted) begin
      lanes_p3 = '0;
    end
  end

  // increments and restart mask
  localparam int unsigned MASK_DELAY = 3;
  logic [  PD_LANES-1:0]            inc_q;
  logic [MASK_DELAY-1:0][PANES-1:0] mask_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= lanes_p3;
    end
  end

  always_ff @(posedge clk_i) begin
    mask_line_q <= {mask_line_q[MASK_DELAY-2:0], pre_mask_p2};
  end

  // participant window bank
  logic                                                                  bank_req;
  logic          [PARTICIPANT_W-1:0]                                     bank_key;
  logic          [     PD_LANES-1:0][PANE_COUNT_W-1:0]                   bank_base;
  logic                                                                  bank_link;
  logic                                                                  bank_upd_valid;
  logic          [     PD_LANES-1:0][       PANES-1:0][PANE_COUNT_W-1:0] bank_upd_pane;
  logic                                                                  bank_res_valid;
  logic          [        TAG_W-1:0]                                     bank_res_tag;
  vq_pd_counts_t                                                         bank_res_total;

  assign bank_req = bank_ready && (counted || (table_read && index_in_range));
  assign bank_key = counted ? slot_i.msg.participant[PARTICIPANT_W-1:0] :
                              slot_i.cmd.index[PARTICIPANT_W-1:0];

  vq_window_bank #(
      .KEYS (PARTICIPANTS),
      .LANES(PD_LANES)
  ) u_bank (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(bank_req),
      .req_key_i  (bank_key),
      .pane_i     (pane),
      .base_o     (bank_base),
      .link_o     (bank_link),
      .inc_i      (inc_q),
      .bias_i     ('0),
      .upd_valid_o(bank_upd_valid),
      .upd_pane_o (bank_upd_pane),
      .res_valid_o(bank_res_valid),
      .res_tag_o  (bank_res_tag),
      .res_total_o(bank_res_total),
      .init_done_o(bank_ready)
  );

  assign init_done_o = bank_ready;

  // pre-restart message count
  logic       [  PANES-1:0][TOTAL_W-1:0] pre_restart_panes;
  redundant_t                            pre_restart_parts;
  redundant_t                            pre_restart_parts_q;
  logic       [TOTAL_W-1:0]              pre_restart_sum;
  logic                                  pre_restart_carry;

  always_comb begin
    for (int j = 0; j < PANES; j++) begin
      pre_restart_panes[j] = mask_line_q[MASK_DELAY-1][j] ?
          TOTAL_W'(bank_upd_pane[LANE_MESSAGES][j]) : '0;
    end
  end

  vq_carry_save #(
      .WIDTH(TOTAL_W),
      .ROWS (SUM_ROWS)
  ) u_pre_restart_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rows_i (pre_restart_panes),
      .sum_o  (pre_restart_parts[0]),
      .carry_o(pre_restart_parts[1])
  );

  always_ff @(posedge clk_i) begin
    pre_restart_parts_q <= pre_restart_parts;
  end

  vq_prefix_adder #(
      .WIDTH(TOTAL_W)
  ) u_pre_restart_adder (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .left_i (pre_restart_parts_q[0]),
      .right_i(pre_restart_parts_q[1]),
      .carry_i(1'b0),
      .sum_o  (pre_restart_sum),
      .carry_o(pre_restart_carry)
  );

  // Slot delay line and output registers. The line has no reset, so a stage
  // that no slot has reached since reset is passed on as an empty slot.
  vq_slot_t [RESULT_AT-1:0] slot_line_q;
  logic     [RESULT_AT-1:0] live_line_q;
  logic     [RESULT_AT-1:0] counted_line_q;
  logic     [RESULT_AT-1:0] read_line_q;
  logic     [RESULT_AT-1:0] range_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_line_q    <= '0;
      counted_line_q <= '0;
      read_line_q    <= '0;
    end else begin
      live_line_q    <= {live_line_q[RESULT_AT-2:0], 1'b1};
      counted_line_q <= {counted_line_q[RESULT_AT-2:0], counted && bank_ready};
      read_line_q    <= {read_line_q[RESULT_AT-2:0], table_read};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_line_q  <= {slot_line_q[RESULT_AT-2:0], slot_i};
    range_line_q <= {range_line_q[RESULT_AT-2:0], index_in_range && bank_ready};
  end

  vq_slot_t                  slot_q;
  logic     [   TOTAL_W-1:0] pre_restart_q;
  logic                      read_valid_q;
  logic     [TBL_DATA_W-1:0] read_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_line_q[RESULT_AT-1];
    end
  end

  // The output slot is loaded empty on the two edges that the reset
  // synchronizer gives before it releases the core. It has no reset of its
  // own, because the library's only flop with one cannot drive the slot's load.
  always_ff @(posedge clk_i) begin
    slot_q        <= live_line_q[RESULT_AT-1] ? slot_line_q[RESULT_AT-1] : '0;
    slot_q.counts <= counted_line_q[RESULT_AT-1] ? bank_res_total : '0;
    pre_restart_q <= counted_line_q[RESULT_AT-1] ?
        TOTAL_W'(WINDOW_W'(pre_restart_sum)) : '0;
    read_data_q   <= (read_line_q[RESULT_AT-1] && range_line_q[RESULT_AT-1]) ?
        TBL_DATA_W'(bank_res_total) : '0;
  end

  assign slot_o        = slot_q;
  assign pre_restart_o = pre_restart_q;

  always_comb begin
    tbl_resp_o       = '0;
    tbl_resp_o.valid = read_valid_q;
    tbl_resp_o.data  = read_data_q;
  end

  `VQ_ASSERT_KNOWN(a_pdir_kind_known, clk_i, rst_ni, slot_i.kind)
  `VQ_ASSERT_NEVER(a_pdir_event_in_init, clk_i, rst_ni, counted && !bank_ready)
  `VQ_ASSERT(
      a_pdir_result_aligned, clk_i, rst_ni,
      bank_res_valid == (counted_line_q[RESULT_AT-1] || (read_line_q[RESULT_AT-1] && range_line_q[RESULT_AT-1])))
  `VQ_ASSERT(
      a_pdir_update_aligned, clk_i, rst_ni,
      bank_upd_valid == (counted_line_q[RESULT_AT-2] || (read_line_q[RESULT_AT-2] && range_line_q[RESULT_AT-2])))
  `VQ_ASSERT(a_pdir_participant_range, clk_i, rst_ni,
             counted |-> (32'(slot_i.msg.participant) < PARTICIPANTS))
  `VQ_ASSERT_NEVER(a_pdir_pane_behind, clk_i, rst_ni, (slot_i.kind != SLOT_EMPTY) && !pane_ahead)

endmodule
