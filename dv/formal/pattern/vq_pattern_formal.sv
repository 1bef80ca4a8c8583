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

  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  assign rst_n = reset_count_q != 2'd0;

  // two windows, free enables and small thresholds
  vq_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.class_enable[CLASS_MOMENTUM:CLASS_SPOOF] = enable_i;
    cfg.spoof_min = 32'd2;
    cfg.spoof_num = 16'd1;
    cfg.spoof_den = 16'd1;
    cfg.layer_levels = 6'd2;
    cfg.layer_min = 32'd2;
    cfg.layer_ticks = 5'd1;
    cfg.pattern_ns = window_i ? PAT_WINDOW_W'(6) : PAT_WINDOW_W'(3);
    cfg.ign_ns = window_i ? PAT_WINDOW_W'(6) : PAT_WINDOW_W'(3);
    cfg.ign_ticks = 16'd1;
    cfg.ign_drives = 16'd2;
    cfg.ign_min = 32'd2;
  end

  // legal slots only, with empty slots during the sweep, an empty slot
  // behind every replace and stream time that only messages raise
  logic            init_done;
  logic            resync_ready;
  logic            replace_q;
  logic     [63:0] stream_q;
  logic     [63:0] stream;
  logic     [31:0] base;
  vq_slot_t        slot_in;
  vq_slot_t        replace_slot_q;
  logic            message;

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

  always_ff @(posedge clk_i or negedge rst_n) begin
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

  vq_pat_result_t result;
  vq_tbl_resp_t   tbl_resp;
  logic           eviction;
  logic           momentum_eviction;

  vq_pattern #(
      .ALIGN(ALIGN)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_pending_i      (cfg),
      .cfg_load_i         (1'b0),
      .slot_i             (slot_in),
      .result_o           (result),
      .tbl_resp_o         (tbl_resp),
      .init_done_o        (init_done),
      .resync_ready_o     (resync_ready),
      .eviction_o         (eviction),
      .momentum_eviction_o(momentum_eviction)
  );

  logic [31:0] ref_evictions;
  logic [31:0] dut_evictions;
  logic [31:0] trades;
  logic [31:0] pulls;
  logic [31:0] spoofs;
  logic [31:0] layers;
  logic [31:0] reads;
  logic [31:0] open_reads;
  logic [31:0] pending_reads;
  logic [31:0] ref_momentum_evictions;
  logic [31:0] dut_momentum_evictions;
  logic [31:0] drives;
  logic [31:0] exits;
  logic [31:0] momentum;

  vq_pattern_check #(
      .ALIGN(ALIGN)
  ) u_check (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .cfg_pending_i           (cfg),
      .cfg_load_i              (1'b0),
      .slot_i                  (slot_in),
      .result_i                (result),
      .tbl_resp_i              (tbl_resp),
      .eviction_i              (eviction),
      .momentum_eviction_i     (momentum_eviction),
      .control_we_i            (u_dut.u_pairs.u_ram.we_i),
      .control_addr_i          (u_dut.u_pairs.u_ram.waddr_i),
      .control_data_i          (u_dut.u_pairs.u_ram.wdata_i),
      .totals_we_i             (u_dut.u_totals.u_totals.u_ram.we_i),
      .totals_addr_i           (u_dut.u_totals.u_totals.u_ram.waddr_i),
      .totals_data_i           (u_dut.u_totals.u_totals.u_ram.wdata_i),
      .fired_we_i              (u_dut.u_totals.u_fired.u_ram.we_i),
      .fired_addr_i            (u_dut.u_totals.u_fired.u_ram.waddr_i),
      .fired_data_i            (u_dut.u_totals.u_fired.u_ram.wdata_i),
      .momentum_control_we_i   (u_dut.u_momentum_pairs.u_ram.we_i),
      .momentum_control_addr_i (u_dut.u_momentum_pairs.u_ram.waddr_i),
      .momentum_control_data_i (u_dut.u_momentum_pairs.u_ram.wdata_i),
      .momentum_totals_we_i    (u_dut.u_momentum_totals.u_totals.u_ram.we_i),
      .momentum_totals_addr_i  (u_dut.u_momentum_totals.u_totals.u_ram.waddr_i),
      .momentum_totals_data_i  (u_dut.u_momentum_totals.u_totals.u_ram.wdata_i),
      .momentum_fired_we_i     (u_dut.u_momentum_totals.u_fired.u_ram.we_i),
      .momentum_fired_addr_i   (u_dut.u_momentum_totals.u_fired.u_ram.waddr_i),
      .momentum_fired_data_i   (u_dut.u_momentum_totals.u_fired.u_ram.wdata_i),
      .ref_evictions_o         (ref_evictions),
      .dut_evictions_o         (dut_evictions),
      .trades_o                (trades),
      .pulls_o                 (pulls),
      .spoofs_o                (spoofs),
      .layers_o                (layers),
      .reads_o                 (reads),
      .open_reads_o            (open_reads),
      .pending_reads_o         (pending_reads),
      .ref_momentum_evictions_o(ref_momentum_evictions),
      .dut_momentum_evictions_o(dut_momentum_evictions),
      .drives_o                (drives),
      .exits_o                 (exits),
      .momentum_o              (momentum)
  );

  logic [3:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (init_done && !replace_q && kind_i[0] && sent_q != 4'hF) begin
      sent_q <= sent_q + 4'd1;
    end
  end

  // the validator passes known types with a quantity, a resync waits for
  // the scrubber, and the slots that change state are limited to EVENTS
  am_type :
  assume property (@(posedge clk_i) type_i >= 3'd1 && type_i <= 3'd6);
  am_qty :
  assume property (@(posedge clk_i) qty_i != 3'd0 && rest_i != 3'd0);
  am_resync :
  assume property (@(posedge clk_i) !rst_n || kind_i != 2'd3 || resync_ready);
  am_budget :
  assume property (@(posedge clk_i) !rst_n || !kind_i[0] || 32'(sent_q) < EVENTS);

  // what the depth reaches
  logic [31:0] pair_product;
  logic        pair_set;
  logic        last_message_q;
  logic        last_set_q;

  assign pair_product = {16'(participant_i), 16'(symbol_i)} * 32'hCC9E_2D51;
  assign pair_set = pair_product[31];

  logic [2:0] run_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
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
  cover property (@(posedge clk_i) rst_n && message && !rejected_i && last_message_q &&
                                                  pair_set == last_set_q);
  cv_five_same_set :
  cover property (@(posedge clk_i) rst_n && run_q == 3'd5);
  cv_eviction :
  cover property (@(posedge clk_i) rst_n && dut_evictions != 32'd0);
  cv_spoof :
  cover property (@(posedge clk_i) rst_n && result.raised[0]);
  cv_momentum :
  cover property (@(posedge clk_i) rst_n && result.raised[2]);
  cv_momentum_eviction :
  cover property (@(posedge clk_i) rst_n && dut_momentum_evictions != 32'd0);
  cv_layer :
  cover property (@(posedge clk_i) rst_n && result.raised[1]);
  cv_open_read :
  cover property (@(posedge clk_i) rst_n && tbl_resp.valid && tbl_resp.data[0]);

endmodule
