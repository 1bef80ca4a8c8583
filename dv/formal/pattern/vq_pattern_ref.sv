module vq_pattern_ref
  import vq_pkg::*, vq_cfg_pkg::*, vq_pattern_ref_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  vq_cfg_t        cfg_pending_i,
    input  logic           cfg_load_i,
    input  vq_slot_t       slot_i,
    // the symbol is suspect after the event's last book operation
    input  logic           suspect_after_i,
    output vq_pat_result_t result_o,
    output vq_tbl_resp_t   tbl_resp_o,
    output logic           eviction_o,
    output logic           momentum_eviction_o,
    output logic           trade_o,
    output logic           withdrawn_o,
    output logic           exit_o,
    output ref_state_t     state_o
);

  localparam int unsigned CLOCK_W = REF_CLOCK_W;
  localparam logic [CLOCK_W-1:0] STEP_LIMIT = CLOCK_W'(64'd1 << 30);

  function automatic logic [PAT_SET_W-1:0] set_of(input logic [15:0] participant,
                                                  input logic [15:0] symbol);
    logic [31:0] product;
    product = {participant, symbol} * 32'hCC9E_2D51;
    return product[31-:PAT_SET_W];
  endfunction

  function automatic logic [5:0] bits_set(input logic [31:0] map);
    logic [5:0] count;
    count = '0;
    for (int i = 0; i < 32; i++) count += 6'(map[i]);
    return count;
  endfunction

  function automatic logic [QTY_W-1:0] add_sat(input logic [QTY_W-1:0] a,
                                               input logic [QTY_W-1:0] b);
    logic [QTY_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[QTY_W] ? '1 : sum[QTY_W-1:0];
  endfunction

  // active configuration
  typedef struct packed {
    logic [1:0]              enable;
    logic [31:0]             spoof_min;
    logic [15:0]             spoof_num;
    logic [15:0]             spoof_den;
    logic [5:0]              layer_levels;
    logic [31:0]             layer_min;
    logic [4:0]              layer_ticks;
    logic [PAT_WINDOW_W-1:0] pattern_ns;
    logic                    momentum_enable;
    logic [PAT_WINDOW_W-1:0] ign_ns;
    logic [15:0]             ign_ticks;
    logic [15:0]             ign_drives;
    logic [31:0]             ign_min;
  } settings_t;

  function automatic settings_t settings_of(input vq_cfg_t cfg);
    settings_t s;
    s.enable          = cfg.class_enable[CLASS_LAYER:CLASS_SPOOF];
    s.spoof_min       = cfg.spoof_min;
    s.spoof_num       = cfg.spoof_num;
    s.spoof_den       = cfg.spoof_den;
    s.layer_levels    = cfg.layer_levels;
    s.layer_min       = cfg.layer_min;
    s.layer_ticks     = cfg.layer_ticks;
    s.pattern_ns      = cfg.pattern_ns;
    s.momentum_enable = cfg.class_enable[CLASS_MOMENTUM];
    s.ign_ns          = cfg.ign_ns;
    s.ign_ticks       = cfg.ign_ticks;
    s.ign_drives      = cfg.ign_drives;
    s.ign_min         = cfg.ign_min;
    return s;
  endfunction

  settings_t active_q;
  settings_t settings;

  assign settings = slot_i.epoch ? settings_of(cfg_pending_i) : active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (cfg_load_i || slot_i.epoch) begin
      active_q <= settings_of(cfg_pending_i);
    end
  end

  // tracker clock
  logic [ TIME_W-1:0] stream_q;
  logic [CLOCK_W-1:0] clock_q;
  logic [ TIME_W-1:0] stream_step;
  logic [CLOCK_W-1:0] now;

  assign stream_step = slot_i.stream_time - stream_q;
  assign now = (slot_i.stream_time <= stream_q) ? clock_q :
      (stream_step >= TIME_W'(STEP_LIMIT)) ? clock_q + STEP_LIMIT : clock_q + CLOCK_W'(stream_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      clock_q  <= '0;
    end else if (slot_i.stream_time > stream_q) begin
      stream_q <= slot_i.stream_time;
      clock_q  <= now;
    end
  end

  // slot classes
  logic tracked;
  logic trade;
  logic pull;
  logic table_read;
  logic resync;

  assign tracked = (slot_i.kind == SLOT_EVENT) && (slot_i.cause == CAUSE_NONE) &&
                   (slot_i.msg.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE,
                                                MSG_EXECUTE}) &&
                   !slot_i.suspect && !suspect_after_i && !slot_i.quarantined;
  assign trade = tracked && (slot_i.msg.msg_type == MSG_EXECUTE);
  assign pull = tracked && (slot_i.msg.msg_type inside {MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE});
  assign table_read = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_TABLE_READ) &&
                      (slot_i.cmd.table_id inside {TBL_PATTERN, TBL_MOMENTUM});
  assign resync = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_SYMBOL_RESYNC) &&
                  (slot_i.cmd.index < SYMBOLS);

  // pair table and symbol generations
  ref_set_t                 table_q     [PAT_SETS];
  logic     [    GEN_W-1:0] generation_q[ SYMBOLS];

  logic     [PAT_SET_W-1:0] set_index;
  ref_set_t                 set_read;
  ref_set_t                 set_next;
  logic                     set_write;

  assign set_index = set_of(slot_i.msg.participant, slot_i.msg.symbol);
  assign set_read  = table_q[set_index];

  vq_pat_result_t spoof_result;

  // one event at a time
  always_comb begin
    ref_choice_t                choice;
    int unsigned                way;
    logic                       trade_side;
    ref_episode_t               e;
    logic                       best_valid;
    logic         [PRICE_W-1:0] best;
    logic                       old_within;
    logic                       new_within;
    logic         [  QTY_W-1:0] withdrawn;
    logic         [       47:0] pulled_scaled;
    logic         [       47:0] traded_scaled;
    logic         [        1:0] pass;
    logic         [PRICE_W+1:0] reach;

    set_next = set_read;
    set_write = 1'b0;
    eviction_o = 1'b0;
    withdrawn_o = 1'b0;
    spoof_result = '0;
    spoof_result.kind = slot_i.kind;
    spoof_result.port = slot_i.port;
    spoof_result.index = slot_i.index;

    choice = choose_way(spoof_control(set_read), slot_i.msg.participant, slot_i.msg.symbol, now);
    way = choice.way;

    // trade
    if (trade) begin
      trade_side = slot_i.msg.side;
      if (!choice.found) begin
        eviction_o = choice.evict;
        set_next[way] = '0;
        set_next[way].participant = slot_i.msg.participant;
        set_next[way].symbol = slot_i.msg.symbol;
      end
      e = set_next[way].episode[trade_side];
      if (episode_open(e, now) && ((now - e.start) <= CLOCK_W'(settings.pattern_ns))) begin
        e.traded = add_sat(e.traded, slot_i.msg.qty);
        e.last = now;
        e.deadline = now + CLOCK_W'(settings.pattern_ns);
      end else begin
        e = '0;
        e.opened = 1'b1;
        e.start = now;
        e.last = now;
        e.deadline = now + CLOCK_W'(settings.pattern_ns);
        e.generation = generation_q[slot_i.msg.symbol[SYMBOL_W-1:0]];
        e.traded = slot_i.msg.qty;
      end
      set_next[way].episode[trade_side] = e;
      set_write = 1'b1;
    end

    // pull against the episode of the other side
    if (pull && choice.found) begin
      trade_side = !slot_i.msg.side;
      e = set_read[way].episode[trade_side];
      if (episode_open(e, now)) begin
        best_valid = (slot_i.msg.side == SIDE_BID) ? slot_i.bbo_before.bid_valid :
            slot_i.bbo_before.ask_valid;
        best = (slot_i.msg.side == SIDE_BID) ? slot_i.bbo_before.bid : slot_i.bbo_before.ask;
        if (slot_i.msg.side == SIDE_BID) begin
          reach = {2'b00, slot_i.ot.price} + (PRICE_W + 2)'(settings.layer_ticks);
          old_within = best_valid && (reach >= {2'b00, best});
          reach = {2'b00, slot_i.msg.price} + (PRICE_W + 2)'(settings.layer_ticks);
          new_within = best_valid && (reach >= {2'b00, best});
        end else begin
          reach = {2'b00, best} + (PRICE_W + 2)'(settings.layer_ticks);
          old_within = best_valid && ({2'b00, slot_i.ot.price} <= reach);
          new_within = best_valid && ({2'b00, slot_i.msg.price} <= reach);
        end
        withdrawn = '0;
        if (old_within) begin
          case (slot_i.msg.msg_type)
            MSG_CANCEL:  withdrawn = slot_i.ot.qty_before;
            MSG_PARTIAL: withdrawn = slot_i.msg.qty;
            default: begin
              if (!new_within) begin
                withdrawn = slot_i.ot.qty_before;
              end else if (slot_i.ot.qty_before > slot_i.msg.qty) begin
                withdrawn = slot_i.ot.qty_before - slot_i.msg.qty;
              end
            end
          endcase
        end
        if (withdrawn != '0) begin
          withdrawn_o = 1'b1;
          e.pulled = add_sat(e.pulled, withdrawn);
          e.orders = (e.orders == 16'hFFFF) ? e.orders : e.orders + 16'd1;
          e.level_map[slot_i.ot.price[4:0]] = 1'b1;
          pulled_scaled = 48'(e.pulled) * 48'(settings.spoof_den);
          traded_scaled = 48'(e.traded) * 48'(settings.spoof_num);
          pass[0] = settings.enable[0] && !e.fired[0] && (e.pulled >= settings.spoof_min) &&
                    (pulled_scaled > traded_scaled);
          pass[1] = settings.enable[1] && !e.fired[1] &&
              (bits_set(e.level_map) >= settings.layer_levels) && (e.pulled >= settings.layer_min);
          e.fired = e.fired | pass;
          set_next[way].episode[trade_side] = e;
          set_write = 1'b1;
          if (pass != '0) begin
            spoof_result.raised[1:0] = pass;
            spoof_result.evidence[0] = {e.traded, e.pulled};
            spoof_result.evidence[1] = {
              e.orders, 7'd0, trade_side, 2'd0, bits_set(e.level_map), e.level_map
            };
            spoof_result.evidence[2] = 64'(now - e.last);
          end
        end
      end
    end
  end

  assign trade_o = trade;

  // momentum table, beside the spoofing one and with its own ways
  ref_momentum_set_t                     momentum_q        [PAT_SETS];
  ref_momentum_set_t                     momentum_read;
  ref_momentum_set_t                     momentum_next;
  logic                                  momentum_write;
  logic                                  drive;
  logic                                  momentum_raised;
  logic              [        2:0][63:0] momentum_evidence;

  logic                                  drive_valid;
  logic              [PRICE_W-1:0]       drive_best;

  assign momentum_read = momentum_q[set_index];
  assign drive_valid = (slot_i.msg.side == SIDE_BID) ? slot_i.bbo_before.bid_valid :
      slot_i.bbo_before.ask_valid;
  assign drive_best = (slot_i.msg.side == SIDE_BID) ? slot_i.bbo_before.bid : slot_i.bbo_before.ask;
  assign drive = tracked && (slot_i.msg.msg_type inside {MSG_ADD, MSG_REPLACE}) && drive_valid &&
                 ((slot_i.msg.side == SIDE_BID) ? (slot_i.msg.price > drive_best) :
                  (slot_i.msg.price < drive_best));

  always_comb begin
    ref_choice_t                 choice;
    int unsigned                 way;
    logic                        direction;
    ref_momentum_t               m;
    logic          [PRICE_W+1:0] limit;
    logic                        counted;
    logic signed   [PRICE_W+1:0] move;

    momentum_next = momentum_read;
    momentum_write = 1'b0;
    momentum_eviction_o = 1'b0;
    momentum_raised = 1'b0;
    momentum_evidence = '0;
    exit_o = 1'b0;

    choice =
        choose_way(momentum_control(momentum_read), slot_i.msg.participant, slot_i.msg.symbol, now);
    way = choice.way;

    // drive, direction up on the bid
    if (drive) begin
      direction = slot_i.msg.side;
      if (!choice.found) begin
        momentum_eviction_o = choice.evict;
        momentum_next[way] = '0;
        momentum_next[way].participant = slot_i.msg.participant;
        momentum_next[way].symbol = slot_i.msg.symbol;
      end
      m = momentum_next[way].episode[direction];
      if (!momentum_open(m, now)) begin
        m = '0;
        m.opened = 1'b1;
        m.start = now;
        m.deadline = now + REF_CLOCK_W'(settings.ign_ns);
        m.generation = generation_q[slot_i.msg.symbol[SYMBOL_W-1:0]];
        m.drive_reference = drive_best;
        if (direction == 1'b0) begin
          m.exit_valid = slot_i.bbo_before.ask_valid;
          m.exit_reference = slot_i.bbo_before.ask_valid ? slot_i.bbo_before.ask : '0;
        end else begin
          m.exit_valid = slot_i.bbo_before.bid_valid;
          m.exit_reference = slot_i.bbo_before.bid_valid ? slot_i.bbo_before.bid : '0;
        end
        m.peak   = slot_i.msg.price;
        m.drives = 16'd1;
      end else if ((now - m.start) <= REF_CLOCK_W'(settings.ign_ns)) begin
        m.drives = (m.drives == 16'hFFFF) ? m.drives : m.drives + 16'd1;
        if ((direction == 1'b0) ? (slot_i.msg.price > m.peak) : (slot_i.msg.price < m.peak)) begin
          m.peak = slot_i.msg.price;
        end
        m.deadline = now + REF_CLOCK_W'(settings.ign_ns);
      end
      momentum_next[way].episode[direction] = m;
      momentum_write = 1'b1;
    end

    // exit on the other side, at the order's stored price
    if (trade && choice.found) begin
      direction = !slot_i.msg.side;
      m = momentum_read[way].episode[direction];
      if (momentum_open(m, now) && m.exit_valid) begin
        if (direction == 1'b0) begin
          limit   = {2'b00, m.exit_reference} + (PRICE_W + 2)'(settings.ign_ticks);
          counted = ({2'b00, slot_i.ot.price} >= limit);
        end else begin
          limit   = {2'b00, slot_i.ot.price} + (PRICE_W + 2)'(settings.ign_ticks);
          counted = (limit <= {2'b00, m.exit_reference});
        end
        if (counted) begin
          exit_o = 1'b1;
          m.exited = add_sat(m.exited, slot_i.msg.qty);
          move = (direction == 1'b0) ? $signed({2'b00, m.peak}) - $signed({2'b00, m.drive_reference}
              ) : $signed({2'b00, m.drive_reference}) - $signed({2'b00, m.peak});
          if (settings.momentum_enable && !m.fired && (m.drives >= settings.ign_drives) &&
              (move >= $signed(
                  (PRICE_W + 2)'(settings.ign_ticks)
              )) && (m.exited >= settings.ign_min)) begin
            m.fired = 1'b1;
            momentum_raised = 1'b1;
            momentum_evidence[0] = {m.drive_reference, m.exit_reference};
            momentum_evidence[1] = {m.peak, m.exited};
            momentum_evidence[2] = {m.drives, 7'd0, direction, 8'd0, 1'b0, 31'(now - m.start)};
          end
          momentum_next[way].episode[direction] = m;
          momentum_write = 1'b1;
        end
      end
    end
  end

  // one event raises classes of one kind at most
  always_comb begin
    result_o = spoof_result;
    if (momentum_raised) begin
      result_o.raised[CLASS_MOMENTUM-CLASS_SPOOF] = 1'b1;
      result_o.evidence = momentum_evidence;
    end
  end


  // state after the slot before, at its clock
  always_comb begin
    state_o.now = clock_q;
    for (int s = 0; s < SYMBOLS; s++) state_o.generation[s] = generation_q[s];
    for (int s = 0; s < PAT_SETS; s++) begin
      state_o.spoof[s] = table_q[s];
      state_o.momentum[s] = momentum_q[s];
    end
  end

  // pattern and momentum table reads
  always_comb begin
    ref_episode_t      e;
    ref_way_t          held_way;
    ref_momentum_t     m;
    ref_momentum_way_t momentum_way;
    tbl_resp_o = '0;
    if (table_read) begin
      tbl_resp_o.valid = 1'b1;
      if (slot_i.cmd.index < PAT_SETS && slot_i.cmd.table_id == TBL_PATTERN) begin
        held_way = table_q[slot_i.cmd.index[PAT_SET_W-1:0]][slot_i.cmd.data[1:0]];
        e = held_way.episode[slot_i.cmd.data[8]];
        if (episode_open(e, now)) begin
          tbl_resp_o.data[0] = 1'b1;
          tbl_resp_o.data[2:1] = e.fired;
          tbl_resp_o.data[7:4] = e.generation;
          tbl_resp_o.data[31:16] = held_way.participant;
          tbl_resp_o.data[47:32] = held_way.symbol;
          tbl_resp_o.data[95:64] = e.traded;
          tbl_resp_o.data[127:96] = e.pulled;
          tbl_resp_o.data[143:128] = e.orders;
          tbl_resp_o.data[191:160] = e.level_map;
          tbl_resp_o.data[223:192] = 32'(now - e.start);
          tbl_resp_o.data[255:224] = 32'(e.deadline - now);
        end
      end
      if (slot_i.cmd.index < PAT_SETS && slot_i.cmd.table_id == TBL_MOMENTUM) begin
        momentum_way = momentum_q[slot_i.cmd.index[PAT_SET_W-1:0]][slot_i.cmd.data[1:0]];
        m = momentum_way.episode[slot_i.cmd.data[8]];
        if (momentum_open(m, now)) begin
          tbl_resp_o.data[0] = 1'b1;
          tbl_resp_o.data[1] = m.fired;
          tbl_resp_o.data[2] = m.exit_valid;
          tbl_resp_o.data[7:4] = m.generation;
          tbl_resp_o.data[31:16] = momentum_way.participant;
          tbl_resp_o.data[47:32] = momentum_way.symbol;
          tbl_resp_o.data[63:48] = m.drives;
          tbl_resp_o.data[95:64] = m.drive_reference;
          tbl_resp_o.data[127:96] = m.exit_valid ? m.exit_reference : '0;
          tbl_resp_o.data[159:128] = m.peak;
          tbl_resp_o.data[191:160] = m.exited;
          tbl_resp_o.data[223:192] = 32'(now - m.start);
          tbl_resp_o.data[255:224] = 32'(m.deadline - now);
        end
      end
    end
  end

  // a symbol resynchronization closes every episode of its symbol
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < PAT_SETS; s++) begin
        table_q[s] <= '0;
        momentum_q[s] <= '0;
      end
      for (int s = 0; s < SYMBOLS; s++) generation_q[s] <= '0;
    end else begin
      if (set_write) table_q[set_index] <= set_next;
      if (momentum_write) momentum_q[set_index] <= momentum_next;
      if (resync) begin
        generation_q[slot_i.cmd.index[SYMBOL_W-1:0]] <=
            generation_q[slot_i.cmd.index[SYMBOL_W-1:0]] + GEN_W'(1);
        for (int s = 0; s < PAT_SETS; s++) begin
          for (int w = 0; w < PAT_WAYS; w++) begin
            if (table_q[s][w].symbol == 16'(slot_i.cmd.index)) begin
              table_q[s][w].episode[0].opened <= 1'b0;
              table_q[s][w].episode[1].opened <= 1'b0;
            end
            if (momentum_q[s][w].symbol == 16'(slot_i.cmd.index)) begin
              momentum_q[s][w].episode[0].opened <= 1'b0;
              momentum_q[s][w].episode[1].opened <= 1'b0;
            end
          end
        end
      end
    end
  end

endmodule
