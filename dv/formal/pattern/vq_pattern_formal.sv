module vq_pattern_formal
  import vq_pkg::*, vq_cfg_pkg::*;
#(
    parameter int unsigned ALIGN  = PDIR_LATENCY + SKETCH_LATENCY,
    // messages and resyncs after the sweep; reads are not counted
    parameter int unsigned EVENTS = 6
) (
    input logic       clk_i,
    // 0 empty, 1 message, 2 pattern read, 3 symbol resync
    input logic [1:0] kind_i,
    input logic [2:0] type_i,
    input logic [1:0] participant_i,
    input logic [1:0] symbol_i,
    input logic       side_i,
    input logic [2:0] price_i,
    input logic [2:0] new_price_i,
    input logic [2:0] qty_i,
    input logic [2:0] rest_i,
    input logic [1:0] step_i,
    input logic       best_i,
    input logic       suspect_i,
    input logic       quarantined_i,
    input logic       rejected_i,
    input logic       epoch_i,
    input logic       window_i,
    input logic [2:0] enable_i,
    input logic       momentum_table_i,
    input logic [1:0] way_i,
    input logic       set_i,
    input logic       far_i
);

  localparam logic [31:0] BEST_BID = 32'd16;
  localparam logic [31:0] BEST_ASK = 32'd18;
  localparam logic [63:0] LONG_STEP = (64'd1 << 30) + 64'd1;

  logic       clk;
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  assign clk = clk_i;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  assign rst_n = reset_count_q != 2'd0;

  // two windows, free enables and small thresholds
  vq_cfg_t cfg_pending;
  logic    cfg_load;

  assign cfg_load = 1'b0;

  always_comb begin
    cfg_pending = '0;
    cfg_pending.class_enable[CLASS_MOMENTUM:CLASS_SPOOF] = enable_i;
    cfg_pending.spoof_min = 32'd2;
    cfg_pending.spoof_num = 16'd1;
    cfg_pending.spoof_den = 16'd1;
    cfg_pending.layer_levels = 6'd2;
    cfg_pending.layer_min = 32'd2;
    cfg_pending.layer_ticks = 5'd1;
    cfg_pending.pattern_ns = window_i ? PAT_WINDOW_W'(6) : PAT_WINDOW_W'(3);
    cfg_pending.ign_ns = window_i ? PAT_WINDOW_W'(6) : PAT_WINDOW_W'(3);
    cfg_pending.ign_ticks = 16'd1;
    cfg_pending.ign_drives = 16'd2;
    cfg_pending.ign_min = 32'd2;
  end

  // legal slots only, with empty slots during the sweep, an empty slot
  // behind every replace and stream time that only messages raise
  logic            replace_q;
  logic     [63:0] stream_q;
  logic     [63:0] stream;
  logic     [31:0] base;
  vq_slot_t        slot_in;
  vq_slot_t        replace_slot_q;
  logic            message;
  logic            suspect_after;

  // the slot behind a replace repeats its flags, so its second book
  // operation leaves the symbol as the first did
  assign suspect_after = 1'b0;

  `include "vq_pattern_harness.svh"

  assign message = init_done && !replace_q && (kind_i == 2'd1);
  assign base = side_i ? BEST_ASK : BEST_BID;
  assign stream = !message ? stream_q : (step_i == 2'd0) ? stream_q :
      (step_i == 2'd1) ? stream_q + 64'd1 : (step_i == 2'd2) ? stream_q + 64'd3 :
      stream_q + LONG_STEP;

  always_comb begin
    slot_in = '0;
    if (replace_q) begin
      slot_in = replace_slot_q;
      slot_in.kind = SLOT_EMPTY;
      slot_in.op.second = 1'b1;
    end else if (init_done && kind_i == 2'd1) begin
      slot_in.kind = SLOT_EVENT;
      slot_in.msg.msg_type = vq_msg_type_e'({1'b0, type_i});
      slot_in.cause = rejected_i ? CAUSE_UNKNOWN_ORDER : CAUSE_NONE;
      slot_in.msg.side = vq_side_e'(side_i);
      slot_in.msg.participant = 16'(participant_i);
      slot_in.msg.symbol = 16'(symbol_i);
      slot_in.msg.price = base + 32'(new_price_i) - 32'd4;
      slot_in.msg.qty = 32'(qty_i);
      slot_in.ot.found = 1'b1;
      slot_in.ot.price = base + 32'(price_i) - 32'd4;
      slot_in.ot.qty_before = 32'(rest_i);
      slot_in.bbo_before.bid_valid = best_i || side_i;
      slot_in.bbo_before.bid = BEST_BID;
      slot_in.bbo_before.ask_valid = best_i || !side_i;
      slot_in.bbo_before.ask = BEST_ASK;
      slot_in.suspect = suspect_i;
      slot_in.quarantined = quarantined_i;
      slot_in.epoch = epoch_i;
    end else if (init_done && kind_i == 2'd2) begin
      slot_in.kind = SLOT_COMMAND;
      slot_in.cmd.op = CMD_TABLE_READ;
      slot_in.cmd.table_id = momentum_table_i ? TBL_MOMENTUM : TBL_PATTERN;
      slot_in.cmd.index = far_i ? 32'(PAT_SETS) : 32'(set_i);
      slot_in.cmd.data[1:0] = way_i;
      slot_in.cmd.data[8] = side_i;
    end else if (init_done && kind_i == 2'd3) begin
      slot_in.kind = SLOT_COMMAND;
      slot_in.cmd.op = CMD_SYMBOL_RESYNC;
      slot_in.cmd.index = far_i ? 32'(SYMBOLS) : 32'(symbol_i);
    end
    slot_in.port = side_i;
    slot_in.index = 32'(stream_q[7:0]) ^ {30'd0, kind_i};
    slot_in.stream_time = stream;
    slot_in.msg.timestamp = stream;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_q <= 1'b0;
      replace_slot_q <= '0;
      stream_q <= '0;
    end else begin
      replace_q <= message && (slot_in.msg.msg_type == MSG_REPLACE);
      replace_slot_q <= slot_in;
      stream_q <= stream;
    end
  end

  logic [3:0] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (init_done && !replace_q && kind_i[0] && sent_q != 4'hF) begin
      sent_q <= sent_q + 4'd1;
    end
  end

  // the validator passes known types with a quantity, a resync waits for
  // the scrubber, and the slots that change state are limited to EVENTS
  am_type :
  assume property (@(posedge clk) type_i >= 3'd1 && type_i <= 3'd6);
  am_qty :
  assume property (@(posedge clk) qty_i != 3'd0 && rest_i != 3'd0);
  am_resync :
  assume property (@(posedge clk) !rst_n || kind_i != 2'd3 || resync_ready);
  am_budget :
  assume property (@(posedge clk) !rst_n || !kind_i[0] || 32'(sent_q) < EVENTS);

  // what the depth reaches
  logic [31:0] pair_product;
  logic        pair_set;
  logic        last_message_q;
  logic        last_set_q;

  assign pair_product = {16'(participant_i), 16'(symbol_i)} * 32'hCC9E_2D51;
  assign pair_set = pair_product[31];

  logic [2:0] run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_message_q <= 1'b0;
      last_set_q <= 1'b0;
      run_q <= '0;
    end else begin
      last_message_q <= message && !rejected_i;
      last_set_q <= pair_set;
      if (!message || rejected_i) begin
        run_q <= '0;
      end else if (last_message_q && pair_set == last_set_q && run_q != '1) begin
        run_q <= run_q + 3'd1;
      end else begin
        run_q <= 3'd1;
      end
    end
  end

  cv_same_set :
  cover property (@(posedge clk) rst_n && message && !rejected_i && last_message_q &&
                                                  pair_set == last_set_q);
  cv_five_same_set :
  cover property (@(posedge clk) rst_n && run_q == 3'd5);
  cv_eviction :
  cover property (@(posedge clk) rst_n && dut_evictions != 32'd0);
  cv_spoof :
  cover property (@(posedge clk) rst_n && result.raised[0]);
  cv_momentum :
  cover property (@(posedge clk) rst_n && result.raised[2]);
  cv_momentum_eviction :
  cover property (@(posedge clk) rst_n && dut_momentum_evictions != 32'd0);
  cv_layer :
  cover property (@(posedge clk) rst_n && result.raised[1]);
  cv_open_read :
  cover property (@(posedge clk) rst_n && tbl_resp.valid && tbl_resp.data[0]);

endmodule
