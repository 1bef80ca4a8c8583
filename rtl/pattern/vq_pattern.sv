`include "vq_assert.svh"

module vq_pattern
  import vq_pkg::*, vq_cfg_pkg::*, vq_pattern_pkg::*;
#(
    parameter int unsigned ALIGN = PDIR_LATENCY + SKETCH_LATENCY
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  vq_cfg_t        cfg_pending_i,
    input  logic           cfg_load_i,
    input  vq_slot_t       slot_i,
    output vq_pat_result_t result_o,
    output vq_tbl_resp_t   tbl_resp_o,
    output logic           init_done_o,
    output logic           resync_ready_o,
    output logic           eviction_o
);

  localparam int unsigned LATENCY = 15;
  localparam int unsigned TOTALS_AT = 8;

  if (ALIGN < LATENCY) begin : g_align_check
    $error("vq_pattern: ALIGN must be at least %0d", LATENCY);
  end

  // active configuration, the fields this unit reads
  typedef struct packed {
    pat_limits_t             limits;
    logic [4:0]              layer_ticks;
    logic [PAT_WINDOW_W-1:0] window;
  } pat_cfg_t;

  function automatic pat_cfg_t pattern_cfg(input vq_cfg_t cfg);
    pat_cfg_t result;
    result.limits.enable = {cfg.class_enable[CLASS_LAYER], cfg.class_enable[CLASS_SPOOF]};
    result.limits.spoof_min = cfg.spoof_min;
    result.limits.spoof_num = cfg.spoof_num;
    result.limits.spoof_den = cfg.spoof_den;
    result.limits.layer_levels = cfg.layer_levels;
    result.limits.layer_min = cfg.layer_min;
    result.layer_ticks = cfg.layer_ticks;
    result.window = cfg.pattern_ns;
    return result;
  endfunction

  // The epoch and load strobes and the pending set are registered before
  // they select the configuration, because the book's epoch output would
  // otherwise fan out to every configuration bit in the slot's first cycle
  // here. The selection is then that of the slot in stage 1.
  logic     epoch_q;
  logic     load_q;
  pat_cfg_t pending_q;
  pat_cfg_t cfg_q;
  pat_cfg_t cfg1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q   <= 1'b0;
      load_q    <= 1'b0;
      pending_q <= '0;
    end else begin
      epoch_q   <= slot_i.epoch;
      load_q    <= cfg_load_i;
      pending_q <= pattern_cfg(cfg_pending_i);
    end
  end

  assign cfg1 = epoch_q ? pending_q : cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (load_q || epoch_q) begin
      cfg_q <= pending_q;
    end
  end

  // initialization sweep of the control words; the totals and fired bits of
  // an episode are written by the trade that opens it before anything reads
  // them, so they are not swept
  logic                 init_q;
  logic [PAT_SET_W-1:0] init_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + PAT_SET_W'(1);
      if (init_set_q == PAT_SET_W'(PAT_SETS - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // slot classes
  logic accepted;
  logic trusted;
  logic trade;
  logic pull;
  logic read_any;
  logic read;
  logic resync;
  logic access;
  logic scrub;

  assign accepted = (slot_i.kind == SLOT_EVENT) && (slot_i.cause == CAUSE_NONE) &&
                    !slot_i.op.second;
  assign trusted = !slot_i.suspect && !slot_i.quarantined;
  assign trade = accepted && trusted && (slot_i.msg.msg_type == MSG_EXECUTE);
  assign pull = accepted && trusted && ((slot_i.msg.msg_type == MSG_CANCEL) ||
                                        (slot_i.msg.msg_type == MSG_PARTIAL) ||
                                        (slot_i.msg.msg_type == MSG_REPLACE));
  assign read_any = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_TABLE_READ) &&
                    (slot_i.cmd.table_id == TBL_PATTERN);
  assign read = read_any && (slot_i.cmd.index < 32'(PAT_SETS));
  assign resync = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_SYMBOL_RESYNC) &&
                  (slot_i.cmd.index < 32'(SYMBOLS));
  assign access = !init_q && (trade || pull || read);
  assign scrub = !init_q && !access;

  // scrubber, one set in every slot that leaves the table alone
  logic [PAT_SET_W-1:0] scrub_set_q;
  logic                 ready_q;
  logic                 pass_started_q;
  logic                 pass_first;
  logic                 pass_last;

  assign pass_first = scrub && (scrub_set_q == '0);
  assign pass_last  = scrub && (scrub_set_q == PAT_SET_W'(PAT_SETS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_set_q    <= '0;
      ready_q        <= 1'b1;
      pass_started_q <= 1'b0;
    end else begin
      if (scrub) begin
        scrub_set_q <= pass_last ? '0 : scrub_set_q + PAT_SET_W'(1);
      end
      // the visit in the resynchronization's own slot does not count, since
      // it still sees the old generation
      if (resync) begin
        ready_q        <= 1'b0;
        pass_started_q <= 1'b0;
      end else if (!ready_q && pass_first) begin
        pass_started_q <= 1'b1;
      end else if (!ready_q && pass_started_q && pass_last) begin
        ready_q        <= 1'b1;
        pass_started_q <= 1'b0;
      end
    end
  end

  assign resync_ready_o = ready_q;

  // stage 0: the fields the tracker reads, registered once classified
  vq_side_e               pull_side;
  logic     [PRICE_W-1:0] best;
  logic                   best_valid;

  assign pull_side = slot_i.msg.side;
  assign best = (pull_side == SIDE_BID) ? slot_i.bbo_before.bid : slot_i.bbo_before.ask;
  assign best_valid = (pull_side == SIDE_BID) ? slot_i.bbo_before.bid_valid :
                                                slot_i.bbo_before.ask_valid;

  typedef struct packed {
    logic                     trade;
    logic                     pull;
    logic                     read;
    logic                     scrub;
    logic                     resync;
    logic [PAT_SET_W-1:0]     scrub_set;
    logic [PAT_SET_W-1:0]     read_set;
    logic [PARTICIPANT_W-1:0] participant;
    logic [SYMBOL_W-1:0]      symbol;
    vq_side_e                 side;
    logic [PAT_WAY_W-1:0]     read_way;
    logic [4:0]               level;
    vq_msg_type_e             msg_type;
    logic [QTY_W-1:0]         qty;
    logic [QTY_W-1:0]         resting;
    logic                     best_valid;
    logic                     best_is_bid;
    logic [PRICE_W-1:0]       best;
    logic [PRICE_W-1:0]       old_price;
    logic [PRICE_W-1:0]       new_price;
    logic [TIME_W-1:0]        stream_time;
  } stage1_t;

  stage1_t stage1;
  stage1_t stage1_q;

  always_comb begin
    stage1 = '0;
    stage1.trade = trade && !init_q;
    stage1.pull = pull && !init_q;
    stage1.read = read && !init_q;
    stage1.scrub = scrub;
    stage1.resync = resync;
    stage1.scrub_set = scrub_set_q;
    stage1.read_set = slot_i.cmd.index[PAT_SET_W-1:0];
    stage1.participant = slot_i.msg.participant[PARTICIPANT_W-1:0];
    stage1.symbol = resync ? slot_i.cmd.index[SYMBOL_W-1:0] : slot_i.msg.symbol[SYMBOL_W-1:0];
    if (read_any) begin
      stage1.side = vq_side_e'(slot_i.cmd.data[8]);
    end else if (trade) begin
      stage1.side = slot_i.msg.side;
    end else begin
      stage1.side = vq_side_e'(!slot_i.msg.side);
    end
    stage1.read_way = slot_i.cmd.data[PAT_WAY_W-1:0];
    stage1.level = slot_i.ot.price[4:0];
    stage1.msg_type = slot_i.msg.msg_type;
    stage1.qty = slot_i.msg.qty;
    stage1.resting = slot_i.ot.qty_before;
    stage1.best_valid = best_valid;
    stage1.best_is_bid = (pull_side == SIDE_BID);
    stage1.best = best;
    stage1.old_price = slot_i.ot.price;
    stage1.new_price = slot_i.msg.price;
    stage1.stream_time = slot_i.stream_time;
  end

  // stages 1 and 2 carry their slot without a reset, so their flags count
  // only once a slot has arrived after reset
  logic [2:1] arrived_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= {arrived_q[1], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    stage1_q <= stage1;
  end

  // stage 1: set hash products, withdrawn-quantity sums and the stream-time
  // difference. The hash is (k x 0xCC9E2D51) mod 2^32 with k = (p << 16) | s,
  // of which only the upper half is needed, so k is split at bit 16 and the
  // constant into halves.
  localparam logic [15:0] HASH_LOW = 16'h2D51;
  localparam logic [15:0] HASH_HIGH = 16'hCC9E;

  typedef struct packed {
    logic                     trade;
    logic                     pull;
    logic                     read;
    logic                     scrub;
    logic                     resync;
    logic [PAT_SET_W-1:0]     scrub_set;
    logic [PAT_SET_W-1:0]     read_set;
    logic [PARTICIPANT_W-1:0] participant;
    logic [SYMBOL_W-1:0]      symbol;
    vq_side_e                 side;
    logic [PAT_WAY_W-1:0]     read_way;
    logic [4:0]               level;
    vq_msg_type_e             msg_type;
    logic [QTY_W-1:0]         qty;
    logic [QTY_W-1:0]         resting;
    logic                     best_valid;
    logic                     best_is_bid;
    logic [PRICE_W:0]         best;
    logic [PRICE_W:0]         best_plus;
    logic [PRICE_W:0]         old_price;
    logic [PRICE_W:0]         old_plus;
    logic [PRICE_W:0]         new_price;
    logic [PRICE_W:0]         new_plus;
    logic [QTY_W:0]           remainder;
    logic [PAT_WINDOW_W-1:0]  window;
    logic [31:0]              hash_symbol_low;
    logic [15:0]              hash_symbol_high;
    logic [15:0]              hash_participant;
    logic [32:0]              time_low;
    logic                     time_high_same;
    logic                     time_high_next;
  } stage2_t;

  stage2_t              stage2;
  stage2_t              stage2_q;
  logic    [TIME_W-1:0] last_time_q;
  logic    [ PRICE_W:0] ticks;

  assign ticks = (PRICE_W + 1)'(cfg1.layer_ticks);

  always_comb begin
    stage2.trade = arrived_q[1] && stage1_q.trade;
    stage2.pull = arrived_q[1] && stage1_q.pull;
    stage2.read = arrived_q[1] && stage1_q.read;
    stage2.scrub = arrived_q[1] && stage1_q.scrub;
    stage2.resync = arrived_q[1] && stage1_q.resync;
    stage2.scrub_set = stage1_q.scrub_set;
    stage2.read_set = stage1_q.read_set;
    stage2.participant = stage1_q.participant;
    stage2.symbol = stage1_q.symbol;
    stage2.side = stage1_q.side;
    stage2.read_way = stage1_q.read_way;
    stage2.level = stage1_q.level;
    stage2.msg_type = stage1_q.msg_type;
    stage2.qty = stage1_q.qty;
    stage2.resting = stage1_q.resting;
    stage2.best_valid = stage1_q.best_valid;
    stage2.best_is_bid = stage1_q.best_is_bid;
    // bid: x + ticks >= b, ask: x <= b + ticks
    stage2.best = {1'b0, stage1_q.best};
    stage2.best_plus = {1'b0, stage1_q.best} + ticks;
    stage2.old_price = {1'b0, stage1_q.old_price};
    stage2.old_plus = {1'b0, stage1_q.old_price} + ticks;
    stage2.new_price = {1'b0, stage1_q.new_price};
    stage2.new_plus = {1'b0, stage1_q.new_price} + ticks;
    stage2.remainder = {1'b0, stage1_q.resting} - {1'b0, stage1_q.qty};
    stage2.window = cfg1.window;
    stage2.hash_symbol_low = 32'(stage1_q.symbol) * 32'(HASH_LOW);
    stage2.hash_symbol_high = 16'(stage1_q.symbol * HASH_HIGH);
    stage2.hash_participant = 16'(stage1_q.participant * HASH_LOW);
    stage2.time_low = {1'b0, stage1_q.stream_time[31:0]} - {1'b0, last_time_q[31:0]};
    stage2.time_high_same = stage1_q.stream_time[TIME_W-1:32] == last_time_q[TIME_W-1:32];
    stage2.time_high_next = stage1_q.stream_time[TIME_W-1:32] == last_time_q[TIME_W-1:32] + 32'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_time_q <= '0;
    end else if (arrived_q[1]) begin
      last_time_q <= stage1_q.stream_time;
    end
  end

  always_ff @(posedge clk_i) begin
    stage2_q <= stage2;
  end

  // stage 2: set, withdrawn quantity and clock step
  logic                       req3;
  logic       [PAT_SET_W-1:0] set3;
  pat_event_t                 event3;
  logic       [   SPAN_W-1:0] step3;
  logic                       within_old;
  logic                       within_new;
  logic       [         15:0] hash_upper;
  logic                       step_big;

  assign within_old = stage2_q.best_valid && (stage2_q.best_is_bid ?
      (stage2_q.old_plus >= stage2_q.best) : (stage2_q.old_price <= stage2_q.best_plus));
  assign within_new = stage2_q.best_valid && (stage2_q.best_is_bid ?
      (stage2_q.new_plus >= stage2_q.best) : (stage2_q.new_price <= stage2_q.best_plus));
  assign hash_upper = stage2_q.hash_symbol_low[31:16] + stage2_q.hash_symbol_high +
                      stage2_q.hash_participant;
  assign step_big = (stage2_q.time_low[32] ? !stage2_q.time_high_next : !stage2_q.time_high_same) ||
                    (stage2_q.time_low[31:30] != 2'b00);

  always_comb begin
    logic [QTY_W-1:0] withdrawn;
    withdrawn = '0;
    if (within_old) begin
      unique case (stage2_q.msg_type)
        MSG_CANCEL: withdrawn = stage2_q.resting;
        MSG_PARTIAL: withdrawn = stage2_q.qty;
        MSG_REPLACE: begin
          if (!within_new) begin
            withdrawn = stage2_q.resting;
          end else if (!stage2_q.remainder[QTY_W]) begin
            withdrawn = stage2_q.remainder[QTY_W-1:0];
          end
        end
        default: ;
      endcase
    end
    req3 = arrived_q[2] && (stage2_q.trade || stage2_q.pull || stage2_q.read || stage2_q.scrub);
    if (stage2_q.trade || stage2_q.pull) begin
      set3 = hash_upper[15-:PAT_SET_W];
    end else if (stage2_q.read) begin
      set3 = stage2_q.read_set;
    end else begin
      set3 = stage2_q.scrub_set;
    end
    event3 = '0;
    event3.trade = arrived_q[2] && stage2_q.trade;
    event3.pull = arrived_q[2] && stage2_q.pull;
    event3.read = arrived_q[2] && stage2_q.read;
    event3.scrub = arrived_q[2] && stage2_q.scrub;
    event3.resync = arrived_q[2] && stage2_q.resync;
    event3.participant = stage2_q.participant;
    event3.symbol = stage2_q.symbol;
    event3.side = stage2_q.side;
    event3.read_way = stage2_q.read_way;
    event3.level = stage2_q.level;
    event3.qty = stage2_q.pull ? withdrawn : stage2_q.qty;
    event3.window = stage2_q.window;
    if (!arrived_q[2]) begin
      step3 = '0;
    end else begin
      step3 = step_big ? STEP_MAX : SPAN_W'(stage2_q.time_low[29:0]);
    end
  end

  logic                       req3_q;
  logic       [PAT_SET_W-1:0] set3_q;
  pat_event_t                 event3_q;
  logic       [   SPAN_W-1:0] step3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req3_q   <= 1'b0;
      event3_q <= '0;
    end else begin
      req3_q   <= req3;
      event3_q <= event3;
    end
  end

  always_ff @(posedge clk_i) begin
    set3_q  <= set3;
    step3_q <= step3;
  end

  // control word of the pair table
  pat_access_t access8;
  logic        eviction;

  vq_pattern_pairs u_pairs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .init_i    (init_q),
      .init_set_i(init_set_q),
      .req_i     (req3_q),
      .set_i     (set3_q),
      .event_i   (event3_q),
      .step_i    (step3_q),
      .access_o  (access8),
      .eviction_o(eviction)
  );

  assign eviction_o = eviction;

  // class settings travel with the slot to the totals
  pat_limits_t [TOTALS_AT:2] limits_q;

  always_ff @(posedge clk_i) begin
    limits_q <= {limits_q[TOTALS_AT-1:2], cfg1.limits};
  end

  // totals, class tests and fired bits
  logic        [PATTERN_CLASSES-1:0] raised;
  vq_side_e                          trade_side;
  pat_totals_t                       totals;
  logic        [       LEVELS_W-1:0] levels;
  logic        [               31:0] since_trade;
  logic        [     TBL_DATA_W-1:0] read_data;

  vq_pattern_totals u_totals (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .access_i     (access8),
      .limits_i     (limits_q[TOTALS_AT]),
      .raised_o     (raised),
      .trade_side_o (trade_side),
      .totals_o     (totals),
      .levels_o     (levels),
      .since_trade_o(since_trade),
      .read_data_o  (read_data)
  );

  // slot identity and table reads, at the tracker's own latency
  typedef struct packed {
    vq_slot_kind_e kind;
    logic          port;
    logic [31:0]   index;
  } tag_t;

  tag_t             slot_tag;
  tag_t [LATENCY:1] tag_q;
  logic [LATENCY:1] read_q;

  assign slot_tag = {slot_i.kind, slot_i.port, slot_i.index};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q  <= '0;
      read_q <= '0;
    end else begin
      tag_q  <= {tag_q[LATENCY-1:1], slot_tag};
      read_q <= {read_q[LATENCY-1:1], read_any};
    end
  end

  vq_pat_result_t                         result;
  vq_tbl_resp_t                           resp;

  // the slot line is full once LATENCY cycles have passed since reset
  logic           [$clog2(LATENCY+1)-1:0] fill_q;
  logic                                   settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q    <= '0;
      settled_q <= 1'b0;
    end else if (!settled_q) begin
      fill_q    <= fill_q + 1'b1;
      settled_q <= (fill_q == ($clog2(LATENCY+1))'(LATENCY - 1));
    end
  end

  always_comb begin
    result             = '0;
    result.kind        = tag_q[LATENCY].kind;
    result.port        = tag_q[LATENCY].port;
    result.index       = tag_q[LATENCY].index;
    result.raised      = raised;
    result.trade_side  = trade_side;
    result.traded      = totals.traded;
    result.pulled      = totals.pulled;
    result.orders      = totals.orders;
    result.levels      = levels;
    result.level_map   = totals.level_map;
    result.since_trade = since_trade;
    resp               = '0;
    resp.valid         = read_q[LATENCY];
    resp.data          = read_q[LATENCY] ? read_data : '0;
  end

  // delay to the alignment asked for
  if (ALIGN == LATENCY) begin : g_aligned
    assign result_o   = result;
    assign tbl_resp_o = resp;
  end else begin : g_delay
    localparam int unsigned DELAY = ALIGN - LATENCY;
    vq_pat_result_t [DELAY-1:0] result_line_q;
    vq_tbl_resp_t   [DELAY-1:0] resp_line_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_line_q <= '0;
        resp_line_q   <= '0;
      end else begin
        result_line_q <= {result_line_q[DELAY-2:0], result};
        resp_line_q   <= {resp_line_q[DELAY-2:0], resp};
      end
    end

    assign result_o   = result_line_q[DELAY-1];
    assign tbl_resp_o = resp_line_q[DELAY-1];
  end

  `VQ_ASSERT_KNOWN(a_pattern_slot_known, clk_i, rst_ni, {slot_i.kind, slot_i.epoch})
  `VQ_ASSERT_KNOWN(a_pattern_outputs_known, clk_i, rst_ni, {
                   result_o, tbl_resp_o.valid, init_done_o, resync_ready_o, eviction_o})
  `VQ_ASSERT_NEVER(a_pattern_event_in_init, clk_i, rst_ni, init_q && (trade || pull))
  `VQ_ASSERT_NEVER(a_pattern_time_back, clk_i, rst_ni,
                   arrived_q[1] && (stage1_q.stream_time < last_time_q))
  `VQ_ASSERT(a_pattern_result_aligned, clk_i, rst_ni,
             settled_q |-> ({result.kind, result.port, result.index} == $past(slot_tag, LATENCY)))
  `VQ_ASSERT(a_pattern_raised_with_event, clk_i, rst_ni,
             (result.raised != '0) |-> (result.kind == SLOT_EVENT))
  `VQ_ASSERT(a_pattern_read_answered, clk_i, rst_ni, (resp.data != '0) |-> resp.valid)

endmodule
