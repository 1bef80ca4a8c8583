`include "vq_assert.svh"

module vq_book
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_book_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vq_cfg_t      cfg_pending_i,
    input  logic         cfg_load_i,
    input  vq_slot_t     slot_i,
    output vq_slot_t     slot_o,
    output vq_tbl_resp_t tbl_resp_o,
    output logic         init_done_o,
    output logic         overflow_full_o,
    output logic         agg_overflow_o,
    output logic         crossed_o,
    output logic         suspect_o
);

  // initialization sweep, one symbol a cycle
  logic sweep_q;
  logic [SYMBOL_W-1:0] sweep_symbol_q;
  logic init_done_q;
  (* keep *)
  logic init_done_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_symbol_q <= '0;
      init_done_q <= 1'b0;
      init_done_out_q <= 1'b0;
    end else if (sweep_q) begin
      sweep_symbol_q <= sweep_symbol_q + SYMBOL_W'(1);
      if (32'(sweep_symbol_q) == SYMBOLS - 1) begin
        sweep_q <= 1'b0;
        init_done_q <= 1'b1;
        init_done_out_q <= 1'b1;
      end
    end
  end

  // the port has a copy of the flag of its own
  assign init_done_o = init_done_out_q;

  // slot decode
  logic is_command;
  logic index_ok;
  logic book_read;
  logic event_symbol_ok;
  logic marks_suspect;
  logic replace_first;
  logic [TIME_W-1:0] last_event_time_q;

  assign is_command = slot_i.kind == SLOT_COMMAND;
  assign index_ok = slot_i.cmd.index < SYMBOLS;
  assign book_read = is_command && (slot_i.cmd.op == CMD_TABLE_READ) &&
      ((slot_i.cmd.table_id == TBL_LEVEL) || (slot_i.cmd.table_id == TBL_OVERFLOW) ||
       (slot_i.cmd.table_id == TBL_SYMBOL));
  assign event_symbol_ok = (slot_i.kind == SLOT_EVENT) &&
      (slot_i.msg.msg_type != MSG_HEARTBEAT) && (32'(slot_i.msg.symbol) < SYMBOLS);
  assign marks_suspect = (slot_i.cause == CAUSE_DUP_ORDER) ||
      (slot_i.cause == CAUSE_FIELD_MISMATCH) || (slot_i.cause == CAUSE_OVER_RESTING) ||
      (slot_i.cause == CAUSE_TABLE_FULL);
  assign replace_first = (slot_i.kind == SLOT_EVENT) && (slot_i.msg.msg_type == MSG_REPLACE) &&
      !slot_i.op.second;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_event_time_q <= '0;
    end else if (slot_i.kind == SLOT_EVENT) begin
      last_event_time_q <= slot_i.stream_time;
    end
  end

  vq_side_op_t slot_side;
  vq_hdr_op_t  slot_hdr;

  always_comb begin
    slot_side = '0;
    if ((slot_i.kind != SLOT_COMMAND) &&
        ((slot_i.op.kind == BOOK_ADD) || (slot_i.op.kind == BOOK_SUB))) begin
      slot_side.kind = (slot_i.op.kind == BOOK_ADD) ? SOP_ADD : SOP_SUB;
      slot_side.symbol = slot_i.op.symbol;
      slot_side.side = slot_i.op.side;
      slot_side.price = slot_i.op.price;
      slot_side.qty = slot_i.op.qty;
      slot_side.tick = slot_i.op.price[TICK_W-1:0];
    end else if (is_command && index_ok) begin
      slot_side.symbol = slot_i.cmd.index[SYMBOL_W-1:0];
      slot_side.side   = vq_side_e'(slot_i.cmd.data[0]);
      slot_side.price  = slot_i.cmd.data[63:32];
      slot_side.tick   = slot_i.cmd.data[32+:TICK_W];
      slot_side.entry  = slot_i.cmd.data[32+:OVERFLOW_W];
      if (slot_i.cmd.op == CMD_SYMBOL_RESYNC) begin
        slot_side.kind = SOP_CLEAR;
      end else if (slot_i.cmd.op == CMD_TABLE_READ) begin
        if (slot_i.cmd.table_id == TBL_LEVEL) begin
          slot_side.kind = SOP_LEVEL_READ;
        end else if (slot_i.cmd.table_id == TBL_OVERFLOW) begin
          slot_side.kind = SOP_OVF_READ;
        end
      end
    end
    if (sweep_q) begin
      slot_side = '0;
      slot_side.kind = SOP_CLEAR;
      slot_side.symbol = sweep_symbol_q;
    end
  end

  always_comb begin
    slot_hdr = '0;
    if (slot_side.kind == SOP_ADD || slot_side.kind == SOP_SUB) begin
      slot_hdr.kind = HDR_OP;
      slot_hdr.symbol = slot_i.op.symbol;
      slot_hdr.side = slot_i.op.side;
      slot_hdr.replace_first = replace_first;
      slot_hdr.reject = (slot_i.kind == SLOT_EVENT) && marks_suspect;
      slot_hdr.report = 1'b1;
      slot_hdr.time_ns = slot_i.op.second ? last_event_time_q : slot_i.stream_time;
    end else if (event_symbol_ok) begin
      slot_hdr.kind = HDR_READ;
      slot_hdr.symbol = slot_i.msg.symbol[SYMBOL_W-1:0];
      slot_hdr.reject = marks_suspect;
      slot_hdr.report = 1'b1;
      slot_hdr.time_ns = slot_i.stream_time;
    end else if (is_command && index_ok) begin
      slot_hdr.symbol = slot_i.cmd.index[SYMBOL_W-1:0];
      if (slot_i.cmd.op == CMD_SYMBOL_RESYNC) begin
        slot_hdr.kind = HDR_CLEAR;
      end else if ((slot_i.cmd.op == CMD_TABLE_READ) && (slot_i.cmd.table_id == TBL_SYMBOL)) begin
        slot_hdr.kind = HDR_READ;
        slot_hdr.symbol_read = 1'b1;
      end
    end
    if (sweep_q) begin
      slot_hdr = '0;
      slot_hdr.kind = HDR_CLEAR;
      slot_hdr.symbol = sweep_symbol_q;
    end
  end

  // re-centering steps take the side path of slots that leave it idle
  localparam int unsigned TAGS = LATENCY + 1;

  vq_side_tag_t [TAGS-1:1] tag_q;
  vq_plan_t plan;
  logic [ROW_W-1:0] plan_next_row;
  logic inject;
  vq_side_op_t engine_op;
  vq_side_op_t side_op;

  vq_book_recenter u_recenter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (init_done_q),
      .plan_i    (plan),
      .next_row_i(plan_next_row),
      .tag_i     (tag_q),
      .idle_i    (slot_side.kind == SOP_NONE),
      .inject_o  (inject),
      .op_o      (engine_op)
  );

  assign side_op = inject ? engine_op : slot_side;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k < TAGS; k++) begin
        tag_q[k] <= '{kind: SOP_NONE, symbol: '0, side: SIDE_BID};
      end
    end else begin
      tag_q[1] <= '{kind: side_op.kind, symbol: side_op.symbol, side: side_op.side};
      for (int k = 2; k < TAGS; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // side state
  vq_side_res_t side_res;
  logic [PRICE_W-1:0] search_anchor;
  logic agg_overflow3;
  logic overflow_full3;
  logic [RESP_W-1:0] read_data3;

  vq_book_side u_side (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_i           (side_op),
      .res_o          (side_res),
      .search_anchor_o(search_anchor),
      .agg_overflow_o (agg_overflow3),
      .overflow_full_o(overflow_full3),
      .read_data_o    (read_data3)
  );

  vq_best_t best5;

  vq_book_search u_search (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .res_i     (side_res),
      .anchor_i  (search_anchor),
      .best_o    (best5),
      .plan_o    (plan),
      .next_row_o(plan_next_row)
  );

  // side results to the header stage
  logic agg_overflow4_q;
  logic agg_overflow5_q;
  logic overflow_full4_q;
  logic overflow_full5_q;
  logic [RESP_W-1:0] read_data4_q;
  logic [RESP_W-1:0] read_data5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agg_overflow4_q  <= 1'b0;
      agg_overflow5_q  <= 1'b0;
      overflow_full4_q <= 1'b0;
      overflow_full5_q <= 1'b0;
    end else begin
      agg_overflow4_q  <= agg_overflow3;
      agg_overflow5_q  <= agg_overflow4_q;
      overflow_full4_q <= overflow_full3;
      overflow_full5_q <= overflow_full4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_data4_q <= read_data3;
    read_data5_q <= read_data4_q;
  end

  // slot pipeline, empty at a stage no slot has reached since reset
  vq_slot_t [LATENCY-1:1] slot_q;
  vq_slot_t [LATENCY-1:1] slot;
  logic [LATENCY-1:1] slot_live_q;
  logic [LATENCY:1] book_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_live_q <= '0;
      book_read_q <= '0;
    end else begin
      slot_live_q <= {slot_live_q[LATENCY-2:1], 1'b1};
      book_read_q <= {book_read_q[LATENCY-1:1], book_read};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q <= {slot_q[LATENCY-2:1], slot_i};
  end

  always_comb begin
    for (int k = 1; k < LATENCY; k++) begin
      slot[k] = slot_live_q[k] ? slot_q[k] : '0;
    end
  end

  // outgoing slot, gated ahead of its register
  vq_slot_t slot_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_out_q <= '0;
    end else begin
      slot_out_q <= slot[LATENCY-1];
    end
  end

  // active cross grace, switched where the header stage uses it. The epoch flag of
  // stage 5 is registered from stage 4 so that the select does not wait for the slot's
  // valid gating.
  logic epoch5_q;
  logic [31:0] grace_q;
  logic [31:0] grace5;

  assign grace5 = epoch5_q ? cfg_pending_i.cross_grace_ns : grace_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch5_q <= 1'b0;
      grace_q  <= '0;
    end else begin
      epoch5_q <= slot[4].epoch;
      if (cfg_load_i || epoch5_q) begin
        grace_q <= cfg_pending_i.cross_grace_ns;
      end
    end
  end

  // best prices, crossing and suspect flags
  vq_bbo_t bbo_before6;
  vq_bbo_t bbo_after6;
  logic suspect6;
  logic [RESP_W-1:0] resp_data6;

  vq_book_header u_header (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_i           (slot_hdr),
      .grace_i        (grace5),
      .best_i         (best5),
      .agg_overflow_i (agg_overflow5_q),
      .overflow_full_i(overflow_full5_q),
      .bbo_before_o   (bbo_before6),
      .bbo_after_o    (bbo_after6),
      .suspect_o      (suspect6),
      .suspect_pulse_o(suspect_o),
      .crossed_pulse_o(crossed_o),
      .agg_overflow_o (agg_overflow_o),
      .overflow_full_o(overflow_full_o),
      .read_valid_i   (book_read_q[LATENCY-1]),
      .read_data_i    (read_data5_q),
      .resp_data_o    (resp_data6)
  );

  always_comb begin
    slot_o = slot_out_q;
    slot_o.bbo_before = bbo_before6;
    slot_o.bbo_after = bbo_after6;
    slot_o.suspect = suspect6;
  end

  always_comb begin
    tbl_resp_o = '0;
    tbl_resp_o.valid = book_read_q[LATENCY];
    tbl_resp_o.data[RESP_W-1:0] = resp_data6;
  end

  logic unused_cfg;
  assign unused_cfg = ^cfg_pending_i;

  // interface rules
  logic replace_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replace_prev_q <= 1'b0;
    end else begin
      replace_prev_q <= replace_first && (slot_side.kind == SOP_SUB);
    end
  end

  `VQ_ASSERT(
      a_quiet_during_sweep, clk_i, rst_ni,
      sweep_q |-> ((slot_i.kind != SLOT_EVENT) && (slot_i.op.kind == BOOK_NONE) && !(is_command && (slot_i.cmd.op == CMD_SYMBOL_RESYNC)) && !book_read))
  `VQ_ASSERT(
      a_second_after_replace, clk_i, rst_ni,
      (slot_i.op.second && (slot_i.op.kind != BOOK_NONE)) |-> (replace_prev_q && (slot_i.op.kind == BOOK_ADD)))
  `VQ_ASSERT(a_replace_pairs, clk_i, rst_ni,
             replace_prev_q |-> (slot_i.op.second && (slot_i.op.kind == BOOK_ADD)))
  `VQ_ASSERT(a_done_copy, clk_i, rst_ni, init_done_out_q == init_done_q)
  `VQ_ASSERT(a_epoch_stage5, clk_i, rst_ni, epoch5_q == slot[5].epoch)
  `VQ_ASSERT_KNOWN(a_slot_kind_known, clk_i, rst_ni, slot_o.kind)
  `VQ_ASSERT_KNOWN(a_pulses_known, clk_i, rst_ni, {overflow_full_o, agg_overflow_o, crossed_o,
                                                   suspect_o, tbl_resp_o.valid})
  `VQ_ASSERT(a_resp_alone, clk_i, rst_ni, tbl_resp_o.valid |-> (slot_o.kind == SLOT_COMMAND))

endmodule
