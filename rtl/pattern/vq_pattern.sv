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
    output logic           eviction_o,
    output logic           momentum_eviction_o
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
    momentum_limits_t        momentum;
    logic [PAT_WINDOW_W-1:0] ignition;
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
    result.momentum.enable = cfg.class_enable[CLASS_MOMENTUM];
    result.momentum.ticks = cfg.ign_ticks;
    result.momentum.drives = cfg.ign_drives;
    result.momentum.exited = cfg.ign_min;
    result.ignition = cfg.ign_ns;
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

  // initialization sweep of both control RAMs; the totals and fired bits of
  // an episode are written by the event that opens it before anything reads
  // them, so they are not swept
  logic                 init_q;
  logic                 init_done_q;
  logic [PAT_SET_W-1:0] init_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_done_q <= 1'b0;
      init_set_q  <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + PAT_SET_W'(1);
      if (init_set_q == PAT_SET_W'(PAT_SETS - 1)) begin
        init_q      <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // slot classes; an execute is a trade and an exit, a replace a pull and
  // perhaps a drive, whose price test waits for stage 1
  logic accepted;
  logic trusted;
  logic trade;
  logic pull;
  logic drive_candidate;
  logic table_read;
  logic read_any;
  logic read;
  logic momentum_read;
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
  assign drive_candidate = accepted && trusted && ((slot_i.msg.msg_type == MSG_ADD) ||
                                                   (slot_i.msg.msg_type == MSG_REPLACE));
  assign table_read = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_TABLE_READ);
  assign read_any = table_read && ((slot_i.cmd.table_id == TBL_PATTERN) ||
                                   (slot_i.cmd.table_id == TBL_MOMENTUM));
  assign read = table_read && (slot_i.cmd.table_id == TBL_PATTERN) &&
                (slot_i.cmd.index < 32'(PAT_SETS));
  assign momentum_read = table_read && (slot_i.cmd.table_id == TBL_MOMENTUM) &&
                         (slot_i.cmd.index < 32'(PAT_SETS));
  assign resync = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_SYMBOL_RESYNC) &&
                  (slot_i.cmd.index < 32'(SYMBOLS));
  assign access = !init_q && (trade || pull || drive_candidate || read || momentum_read);
  assign scrub = !init_q && !access;

  // scrubber, one set of both tables in every slot that leaves them alone.
  // The ready output has a register of its own beside the one that the
  // scrubber reads.
  logic [PAT_SET_W-1:0] scrub_set_q;
  logic                 ready;
  logic                 ready_q;
  logic                 ready_out_q;
  logic                 pass_started_q;
  logic                 pass_first;
  logic                 pass_last;

  assign pass_first = scrub && (scrub_set_q == '0);
  assign pass_last  = scrub && (scrub_set_q == PAT_SET_W'(PAT_SETS - 1));

  // the visit in the resynchronization's own slot does not count, since it
  // still sees the old generation
  always_comb begin
    ready = ready_q;
    if (resync) begin
      ready = 1'b0;
    end else if (!ready_q && !pass_first && pass_started_q && pass_last) begin
      ready = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_set_q    <= '0;
      ready_q        <= 1'b1;
      ready_out_q    <= 1'b1;
      pass_started_q <= 1'b0;
    end else begin
      if (scrub) begin
        scrub_set_q <= pass_last ? '0 : scrub_set_q + PAT_SET_W'(1);
      end
      ready_q     <= ready;
      ready_out_q <= ready;
      if (resync) begin
        pass_started_q <= 1'b0;
      end else if (!ready_q && pass_first) begin
        pass_started_q <= 1'b1;
      end else if (!ready_q && pass_started_q && pass_last) begin
        pass_started_q <= 1'b0;
      end
    end
  end

  assign resync_ready_o = ready_out_q;

  // idle slots of the pass in progress, for the bound on a pass
  logic               idle;
  logic [PAT_SET_W:0] pass_idle_q;
  logic [PAT_SET_W:0] pass_idle;

  assign idle = !init_q && !read_any &&
                !(accepted && (slot_i.msg.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_PARTIAL,
                                                           MSG_REPLACE, MSG_EXECUTE}));
  assign pass_idle = (pass_first ? '0 : pass_idle_q) + (PAT_SET_W + 1)'(idle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_idle_q <= '0;
    end else begin
      pass_idle_q <= pass_last ? '0 : pass_idle;
    end
  end

  // stage 0: the fields the tracker reads, registered once classified. The
  // best of the message's side serves a pull and a drive, the other side's
  // best is the exit reference.
  vq_side_e               pull_side;
  logic     [PRICE_W-1:0] best;
  logic                   best_valid;
  logic     [PRICE_W-1:0] other_best;
  logic                   other_valid;

  assign pull_side = slot_i.msg.side;
  assign best = (pull_side == SIDE_BID) ? slot_i.bbo_before.bid : slot_i.bbo_before.ask;
  assign best_valid = (pull_side == SIDE_BID) ? slot_i.bbo_before.bid_valid :
                                                slot_i.bbo_before.ask_valid;
  assign other_best = (pull_side == SIDE_BID) ? slot_i.bbo_before.ask : slot_i.bbo_before.bid;
  assign other_valid = (pull_side == SIDE_BID) ? slot_i.bbo_before.ask_valid :
                                                 slot_i.bbo_before.bid_valid;

  typedef struct packed {
    logic                     trade;
    logic                     pull;
    logic                     drive_candidate;
    logic                     read;
    logic                     momentum_read;
    logic                     scrub;
    logic                     resync;
    logic [PAT_SET_W-1:0]     scrub_set;
    logic [PAT_SET_W-1:0]     read_set;
    logic [PARTICIPANT_W-1:0] participant;
    logic [SYMBOL_W-1:0]      symbol;
    vq_side_e                 side;
    vq_side_e                 momentum_side;
    logic [PAT_WAY_W-1:0]     read_way;
    logic [4:0]               level;
    vq_msg_type_e             msg_type;
    logic [QTY_W-1:0]         qty;
    logic [QTY_W-1:0]         resting;
    logic                     best_valid;
    logic                     best_is_bid;
    logic [PRICE_W-1:0]       best;
    logic                     other_valid;
    logic [PRICE_W-1:0]       other_best;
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
    stage1.drive_candidate = drive_candidate && !init_q;
    stage1.read = read && !init_q;
    stage1.momentum_read = momentum_read && !init_q;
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
    if (read_any) begin
      stage1.momentum_side = vq_side_e'(slot_i.cmd.data[8]);
    end else if (trade) begin
      stage1.momentum_side = vq_side_e'(!slot_i.msg.side);
    end else begin
      stage1.momentum_side = slot_i.msg.side;
    end
    stage1.read_way = slot_i.cmd.data[PAT_WAY_W-1:0];
    stage1.level = slot_i.ot.price[4:0];
    stage1.msg_type = slot_i.msg.msg_type;
    stage1.qty = slot_i.msg.qty;
    stage1.resting = slot_i.ot.qty_before;
    stage1.best_valid = best_valid;
    stage1.best_is_bid = (pull_side == SIDE_BID);
    stage1.best = best;
    stage1.other_valid = other_valid;
    stage1.other_best = other_best;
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

  pat_slot_t              stage2;
  pat_slot_t              stage2_q;
  logic      [TIME_W-1:0] last_time_q;
  logic      [ PRICE_W:0] ticks;
  logic      [ PRICE_W:0] ignition_ticks;
  logic                   improves;
  logic                   suspect_behind;

  // A replace is judged with the suspect flag after its second book
  // operation, which rides the empty slot behind it, now on slot_i.
  assign suspect_behind = slot_i.op.second && slot_i.suspect;

  assign ticks = (PRICE_W + 1)'(cfg1.layer_ticks);
  assign ignition_ticks = (PRICE_W + 1)'(cfg1.momentum.ticks);
  assign improves = stage1_q.best_is_bid ? (stage1_q.new_price > stage1_q.best) :
                                           (stage1_q.new_price < stage1_q.best);

  always_comb begin
    stage2.trade = arrived_q[1] && stage1_q.trade;
    stage2.pull = arrived_q[1] && stage1_q.pull && !suspect_behind;
    stage2.drive = arrived_q[1] && stage1_q.drive_candidate && stage1_q.best_valid && improves &&
                   !suspect_behind;
    stage2.read = arrived_q[1] && stage1_q.read;
    stage2.momentum_read = arrived_q[1] && stage1_q.momentum_read;
    stage2.scrub = arrived_q[1] && stage1_q.scrub;
    stage2.resync = arrived_q[1] && stage1_q.resync;
    stage2.scrub_set = stage1_q.scrub_set;
    stage2.read_set = stage1_q.read_set;
    stage2.participant = stage1_q.participant;
    stage2.symbol = stage1_q.symbol;
    stage2.side = stage1_q.side;
    stage2.momentum_side = stage1_q.momentum_side;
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
    stage2.ignition = cfg1.ignition;
    // an exit on the ask ends an up episode and must reach Rx + IGN_TICKS, one
    // on the bid ends a down episode and must reach down to Rx - IGN_TICKS
    if (stage1_q.trade) begin
      stage2.momentum.price = stage1_q.best_is_bid ?
          {1'b0, stage1_q.old_price} + ignition_ticks : {1'b0, stage1_q.old_price} - ignition_ticks;
    end else begin
      stage2.momentum.price = {1'b0, stage1_q.new_price};
    end
    stage2.momentum.drive_reference = stage1_q.best;
    stage2.momentum.exit_reference = stage1_q.other_best;
    stage2.momentum.exit_valid = stage1_q.other_valid;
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

  // stage 2: the events of both tables, registered for stage 3
  logic                       req3;
  logic       [PAT_SET_W-1:0] set3;
  pat_event_t                 event3;
  logic                       momentum_req3;
  logic       [PAT_SET_W-1:0] momentum_set3;
  pat_event_t                 momentum_event3;
  logic       [   SPAN_W-1:0] step3;

  vq_pattern_events u_events (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .arrived_i       (arrived_q[2]),
      .slot_i          (stage2_q),
      .req_o           (req3),
      .set_o           (set3),
      .event_o         (event3),
      .momentum_req_o  (momentum_req3),
      .momentum_set_o  (momentum_set3),
      .momentum_event_o(momentum_event3),
      .step_o          (step3)
  );

  // symbol generations, advanced at stage 5 so that every lookup there sees
  // the resynchronizations of the slots ahead of it
  logic [        5:4]               resync_q;
  logic [        5:4][SYMBOL_W-1:0] resync_symbol_q;
  logic [SYMBOLS-1:0][   GEN_W-1:0] gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_q        <= '0;
      resync_symbol_q <= '0;
      gen_q           <= '0;
    end else begin
      resync_q        <= {resync_q[4], event3.resync};
      resync_symbol_q <= {resync_symbol_q[4], event3.symbol};
      if (resync_q[5]) begin
        gen_q[resync_symbol_q[5]] <= gen_q[resync_symbol_q[5]] + GEN_W'(1);
      end
    end
  end

  // control words of the two pair tables
  pat_access_t access8;
  pat_access_t momentum_access8;
  logic        eviction;
  logic        momentum_eviction;

  vq_pattern_pairs #(
      .LATE_RESTART(1'b1),
      .KEEP_LAST   (1'b1)
  ) u_pairs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .gen_i     (gen_q),
      .init_i    (init_q),
      .init_set_i(init_set_q),
      .req_i     (req3),
      .set_i     (set3),
      .event_i   (event3),
      .step_i    (step3),
      .access_o  (access8),
      .eviction_o(eviction)
  );

  vq_pattern_pairs #(
      .LATE_RESTART(1'b0),
      .KEEP_LAST   (1'b0)
  ) u_momentum_pairs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .gen_i     (gen_q),
      .init_i    (init_q),
      .init_set_i(init_set_q),
      .req_i     (momentum_req3),
      .set_i     (momentum_set3),
      .event_i   (momentum_event3),
      .step_i    (step3),
      .access_o  (momentum_access8),
      .eviction_o(momentum_eviction)
  );

  assign eviction_o          = eviction;
  assign momentum_eviction_o = momentum_eviction;

  // class settings and the drive's prices travel with the slot to the totals
  pat_limits_t      [TOTALS_AT:2] limits_q;
  momentum_limits_t [TOTALS_AT:2] momentum_limits_q;
  momentum_event_t  [TOTALS_AT:3] momentum_q;

  always_ff @(posedge clk_i) begin
    limits_q          <= {limits_q[TOTALS_AT-1:2], cfg1.limits};
    momentum_limits_q <= {momentum_limits_q[TOTALS_AT-1:2], cfg1.momentum};
    momentum_q        <= {momentum_q[TOTALS_AT-1:3], stage2_q.momentum};
  end

  // totals, class tests and fired bits of each table
  logic [ SPOOF_CLASSES-1:0]       spoof_raised;
  logic [EVIDENCE_BEATS-1:0][63:0] spoof_evidence;
  logic [    TBL_DATA_W-1:0]       spoof_read_data;
  logic                            momentum_raised;
  logic [EVIDENCE_BEATS-1:0][63:0] momentum_evidence;
  logic [    TBL_DATA_W-1:0]       momentum_read_data;

  vq_pattern_totals u_totals (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .access_i   (access8),
      .limits_i   (limits_q[TOTALS_AT]),
      .raised_o   (spoof_raised),
      .evidence_o (spoof_evidence),
      .read_data_o(spoof_read_data)
  );

  vq_pattern_momentum u_momentum_totals (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .access_i   (momentum_access8),
      .event_i    (momentum_q[TOTALS_AT]),
      .limits_i   (momentum_limits_q[TOTALS_AT]),
      .raised_o   (momentum_raised),
      .evidence_o (momentum_evidence),
      .read_data_o(momentum_read_data)
  );

  // slot identity and table reads, registered once more with the outcome
  typedef struct packed {
    vq_slot_kind_e kind;
    logic          port;
    logic [31:0]   index;
  } tag_t;

  localparam int unsigned OUTCOME = LATENCY - 1;

  tag_t             slot_tag;
  tag_t [OUTCOME:1] tag_q;
  logic [OUTCOME:1] read_q;

  assign slot_tag = {slot_i.kind, slot_i.port, slot_i.index};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q  <= '0;
      read_q <= '0;
    end else begin
      tag_q  <= {tag_q[OUTCOME-1:1], slot_tag};
      read_q <= {read_q[OUTCOME-1:1], read_any};
    end
  end

  // Only one kind can raise at one event, so the evidence of both tables is
  // merged by OR ahead of the output register.
  vq_pat_result_t result_q;
  vq_tbl_resp_t   resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      resp_q   <= '0;
    end else begin
      result_q.kind     <= tag_q[OUTCOME].kind;
      result_q.port     <= tag_q[OUTCOME].port;
      result_q.index    <= tag_q[OUTCOME].index;
      result_q.raised   <= {momentum_raised, spoof_raised};
      result_q.evidence <= spoof_evidence | momentum_evidence;
      resp_q.valid      <= read_q[OUTCOME];
      resp_q.data       <= spoof_read_data | momentum_read_data;
    end
  end

  // the slot line is full once LATENCY cycles have passed since reset
  logic [$clog2(LATENCY+1)-1:0] fill_q;
  logic                         settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q    <= '0;
      settled_q <= 1'b0;
    end else if (!settled_q) begin
      fill_q    <= fill_q + 1'b1;
      settled_q <= (fill_q == ($clog2(LATENCY+1))'(LATENCY - 1));
    end
  end

  // delay to the alignment asked for
  if (ALIGN == LATENCY) begin : g_aligned
    assign result_o   = result_q;
    assign tbl_resp_o = resp_q;
  end else begin : g_delay
    localparam int unsigned DELAY = ALIGN - LATENCY;
    vq_pat_result_t [DELAY-1:0] result_line_q;
    vq_tbl_resp_t   [DELAY-1:0] resp_line_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_line_q <= '0;
        resp_line_q   <= '0;
      end else begin
        result_line_q <= {result_line_q[DELAY-2:0], result_q};
        resp_line_q   <= {resp_line_q[DELAY-2:0], resp_q};
      end
    end

    assign result_o   = result_line_q[DELAY-1];
    assign tbl_resp_o = resp_line_q[DELAY-1];
  end

  `VQ_ASSERT_KNOWN(a_pattern_slot_known, clk_i, rst_ni, {slot_i.kind, slot_i.epoch})
  `VQ_ASSERT_KNOWN(a_pattern_outputs_known, clk_i, rst_ni, {result_o, tbl_resp_o.valid,
                                                            init_done_o, resync_ready_o,
                                                            eviction_o, momentum_eviction_o})
  `VQ_ASSERT_NEVER(a_pattern_event_in_init, clk_i, rst_ni,
                   init_q && (trade || pull || drive_candidate))
  `VQ_ASSERT_NEVER(a_pattern_time_back, clk_i, rst_ni,
                   arrived_q[1] && (stage1_q.stream_time < last_time_q))
  `VQ_ASSERT(a_pattern_result_aligned, clk_i, rst_ni,
             settled_q |-> ({result_q.kind, result_q.port, result_q.index} == $past(slot_tag,
                                                                                    LATENCY)))
  `VQ_ASSERT(a_pattern_raised_with_event, clk_i, rst_ni,
             (result_q.raised != '0) |-> (result_q.kind == SLOT_EVENT))
  `VQ_ASSERT_NEVER(a_pattern_one_kind, clk_i, rst_ni,
                   result_q.raised[SPOOF_CLASSES] && (result_q.raised[SPOOF_CLASSES-1:0] != '0))
  `VQ_ASSERT(a_pattern_read_answered, clk_i, rst_ni, (resp_q.data != '0) |-> resp_q.valid)
  `VQ_ASSERT_NEVER(a_pattern_idle_unscrubbed, clk_i, rst_ni, idle && !scrub)
  `VQ_ASSERT_NEVER(a_pattern_scrub_bound, clk_i, rst_ni, pass_idle > (PAT_SET_W + 1)'(PAT_SETS))

endmodule
