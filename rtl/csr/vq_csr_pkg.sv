package vq_csr_pkg;

  import vq_cfg_pkg::*;
  import vq_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h5651_5344;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0300;

  // cycles from a commit to the load or epoch request, so that units can
  // derive values from the pending set before they load it
  localparam int unsigned CFG_SETTLE = 4;

  // cycles from a command slot at the end of the pipeline to its completion,
  // for the heavy-hitter tracker beside the pipeline; the command also waits
  // for the throttle controller's done pulse
  localparam int unsigned CMD_TAIL = 8;

  typedef enum logic [2:0] {
    ACCESS_NONE = 3'd0,
    ACCESS_RO   = 3'd1,
    ACCESS_RW   = 3'd2,
    ACCESS_WO   = 3'd3,
    ACCESS_W1C  = 3'd4
  } vq_access_e;

  // register map
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_COMMIT = 12'h010;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h014;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] ADDR_COUNTER_CLEAR = 12'h01C;
  localparam logic [11:0] ADDR_PORT0 = 12'h040;
  localparam logic [11:0] ADDR_PORT1 = 12'h050;
  localparam logic [11:0] ADDR_SHADOW = 12'h100;
  localparam logic [11:0] ADDR_ACTIVE = 12'h200;
  localparam logic [11:0] ADDR_TBL_CTRL = 12'h300;
  localparam logic [11:0] ADDR_TBL_INDEX = 12'h304;
  localparam logic [11:0] ADDR_TBL_WDATA = 12'h310;
  localparam logic [11:0] ADDR_TBL_STATUS = 12'h320;
  localparam logic [11:0] ADDR_TBL_RDATA = 12'h340;
  localparam logic [11:0] ADDR_MSG_COUNTERS = 12'h400;
  localparam logic [11:0] ADDR_EVENT_COUNTERS = 12'h480;
  localparam logic [11:0] ADDR_PORT0_COUNTERS = 12'h500;
  localparam logic [11:0] ADDR_PORT1_COUNTERS = 12'h540;

  // port register offsets
  localparam logic [3:0] PORT_MAC_HI = 4'h0;
  localparam logic [3:0] PORT_MAC_LO = 4'h4;
  localparam logic [3:0] PORT_IP = 4'h8;
  localparam logic [3:0] PORT_UDP = 4'hC;

  // configuration register offsets, shadow and active alike
  localparam logic [7:0] CFG_PANE_NS = 8'h00;
  localparam logic [7:0] CFG_SKEW_NS = 8'h04;
  localparam logic [7:0] CFG_FLEETING_NS = 8'h08;
  localparam logic [7:0] CFG_AWAY_TICKS = 8'h0C;
  localparam logic [7:0] CFG_CROSS_GRACE_NS = 8'h10;
  localparam logic [7:0] CFG_CLASS_ENABLE = 8'h14;
  localparam logic [7:0] CFG_KEY_MODE = 8'h18;
  localparam logic [7:0] CFG_SEED = 8'h20;
  localparam logic [7:0] CFG_RATE_ON = 8'h30;
  localparam logic [7:0] CFG_RATE_OFF = 8'h34;
  localparam logic [7:0] CFG_CANCEL_NUM = 8'h38;
  localparam logic [7:0] CFG_CANCEL_DEN = 8'h3C;
  localparam logic [7:0] CFG_CANCEL_MIN = 8'h40;
  localparam logic [7:0] CFG_ORDER_NUM = 8'h44;
  localparam logic [7:0] CFG_ORDER_DEN = 8'h48;
  localparam logic [7:0] CFG_ORDER_MIN = 8'h4C;
  localparam logic [7:0] CFG_FLEET_ON = 8'h50;
  localparam logic [7:0] CFG_FLEET_OFF = 8'h54;
  localparam logic [7:0] CFG_PAIR_ON = 8'h58;
  localparam logic [7:0] CFG_PAIR_OFF = 8'h5C;
  localparam logic [7:0] CFG_TOKEN_NS = 8'h60;
  localparam logic [7:0] CFG_TOKEN_DEPTH = 8'h64;
  localparam logic [7:0] CFG_SPOOF_MIN = 8'h68;
  localparam logic [7:0] CFG_SPOOF_NUM = 8'h6C;
  localparam logic [7:0] CFG_SPOOF_DEN = 8'h70;
  localparam logic [7:0] CFG_LAYER_LEVELS = 8'h74;
  localparam logic [7:0] CFG_LAYER_MIN = 8'h78;
  localparam logic [7:0] CFG_LAYER_TICKS = 8'h7C;
  localparam logic [7:0] CFG_PATTERN_NS = 8'h80;
  localparam logic [7:0] CFG_IGN_NS = 8'h84;
  localparam logic [7:0] CFG_IGN_TICKS = 8'h88;
  localparam logic [7:0] CFG_IGN_DRIVES = 8'h8C;
  localparam logic [7:0] CFG_IGN_MIN = 8'h90;
  localparam logic [7:0] CFG_THR_CTRL = 8'h94;
  localparam logic [7:0] CFG_THR_CLASS = 8'h98;
  localparam logic [7:0] CFG_THR_DURATION = 8'h9C;
  localparam logic [7:0] CFG_THR_HOLD = 8'hA0;
  localparam logic [7:0] CFG_THR_CAP = 8'hA4;

  // words from the first configuration register to the last
  localparam logic [7:0] CFG_LAST = CFG_THR_CAP + 8'(4 * (THR_LEVELS - 1));

  // THR_CTRL fields
  localparam int unsigned THR_CTRL_ENABLE = 0;
  localparam int unsigned THR_CTRL_LEVEL = 4;
  localparam int unsigned CFG_SPAN = int'(CFG_LAST) / 4 + 1;

  // CTRL bits
  localparam int unsigned CTRL_PORT0_ENABLE = 0;
  localparam int unsigned CTRL_PORT1_ENABLE = 1;
  localparam int unsigned CTRL_PANE_STATS = 2;
  localparam int unsigned CTRL_HEAVY_STATS = 3;
  localparam int unsigned CTRL_PAUSE = 4;
  localparam int unsigned CTRL_W = 5;

  // event counters, in register order
  typedef enum logic [4:0] {
    EVENT_GAPS               = 5'd0,
    EVENT_ALERTS             = 5'd1,
    EVENT_SUPPRESSED_SYMBOL  = 5'd2,
    EVENT_SUPPRESSED_RATE    = 5'd3,
    EVENT_ALERT_DROPPED      = 5'd4,
    EVENT_STATS_DROPPED      = 5'd5,
    EVENT_OVERFLOW_FULL      = 5'd6,
    EVENT_AGG_OVERFLOW       = 5'd7,
    EVENT_CROSSED            = 5'd8,
    EVENT_SUSPECT_SYMBOLS    = 5'd9,
    EVENT_RELOCATIONS        = 5'd10,
    EVENT_PATTERN_EVICTIONS  = 5'd11,
    EVENT_MOMENTUM_EVICTIONS = 5'd12,
    EVENT_THR_RAISES         = 5'd13,
    EVENT_THR_RELEASES       = 5'd14,
    EVENT_THR_SOFTWARE       = 5'd15,
    EVENT_THR_DEFERRED       = 5'd16,
    EVENT_THR_TAKEN          = 5'd17
  } vq_event_count_e;

  localparam int unsigned EVENT_COUNTS = 18;

  // interrupt status bits
  typedef enum logic [2:0] {
    IRQ_SUSPECT        = 3'd0,
    IRQ_GAP            = 3'd1,
    IRQ_RECORD_DROPPED = 3'd2,
    IRQ_STASH_FULL     = 3'd3,
    IRQ_FIFO_OVERFLOW  = 3'd4,
    IRQ_INIT_DONE      = 3'd5,
    IRQ_CMD_DONE       = 3'd6,
    IRQ_THR_DEFERRED   = 3'd7
  } vq_irq_e;

  localparam int unsigned IRQS = 8;

  // write strobes, decoded in the setup phase
  typedef struct packed {
    logic ctrl;
    logic irq_status;
    logic irq_enable;
    logic commit;
    logic counter_clear;
    logic port;
    logic shadow;
    logic table_block;
  } vq_csr_write_t;

  // words of each read block
  localparam int unsigned CFG_WORDS = 64;
  localparam int unsigned TABLE_WORDS = 32;
  localparam int unsigned COUNTER_WORDS = 128;

  function automatic logic in_range(input logic [11:0] addr, input logic [11:0] base,
                                    input int unsigned words);
    return addr >= base && addr < base + 12'(4 * words);
  endfunction

  function automatic logic cfg_mapped(input logic [7:0] offset);
    return offset <= CFG_LAST && offset != 8'h1C;
  endfunction

  function automatic vq_access_e access_of(input logic [11:0] addr);
    vq_access_e access;
    access = ACCESS_NONE;
    if (addr[1:0] == 2'b00) begin
      if (addr == ADDR_ID || addr == ADDR_VERSION || addr == ADDR_STATUS ||
          addr == ADDR_TBL_STATUS) begin
        access = ACCESS_RO;
      end else if (addr == ADDR_CTRL || addr == ADDR_IRQ_ENABLE || addr == ADDR_TBL_CTRL ||
                   addr == ADDR_TBL_INDEX) begin
        access = ACCESS_RW;
      end else if (addr == ADDR_COMMIT || addr == ADDR_COUNTER_CLEAR) begin
        access = ACCESS_WO;
      end else if (addr == ADDR_IRQ_STATUS) begin
        access = ACCESS_W1C;
      end else if (in_range(addr, ADDR_PORT0, 8) || in_range(addr, ADDR_TBL_WDATA, 4)) begin
        access = ACCESS_RW;
      end else if (in_range(addr, ADDR_SHADOW, CFG_SPAN) && cfg_mapped(addr[7:0])) begin
        access = ACCESS_RW;
      end else if (in_range(addr, ADDR_ACTIVE, CFG_SPAN) && cfg_mapped(addr[7:0])) begin
        access = ACCESS_RO;
      end else if (in_range(
              addr, ADDR_TBL_RDATA, 8
          ) || in_range(
              addr, ADDR_MSG_COUNTERS, CAUSES
          ) || in_range(
              addr, ADDR_EVENT_COUNTERS, EVENT_COUNTS
          ) || in_range(
              addr, ADDR_PORT0_COUNTERS, 2 * PORT_COUNTS
          )) begin
        access = ACCESS_RO;
      end
    end
    return access;
  endfunction

  function automatic vq_cfg_t cfg_reset();
    vq_cfg_t cfg;
    cfg = '0;
    cfg.pane_ns = 32'd6_250_000;
    cfg.skew_ns = 32'd1_000_000;
    cfg.rate_on = '1;
    cfg.rate_off = '1;
    cfg.cancel_on_num = '1;
    cfg.cancel_off_num = '1;
    cfg.cancel_den = 16'd1;
    cfg.cancel_min = '1;
    cfg.order_on_num = '1;
    cfg.order_off_num = '1;
    cfg.order_den = 16'd1;
    cfg.order_min = '1;
    cfg.fleeting_on = '1;
    cfg.fleeting_off = '1;
    cfg.pair_on = '1;
    cfg.pair_off = '1;
    cfg.token_ns = 32'd1000;
    cfg.token_depth = 8'd4;
    cfg.seed[0] = 32'h2545_F491;
    cfg.seed[1] = 32'h9E37_79B9;
    cfg.seed[2] = 32'h7FEB_352D;
    cfg.seed[3] = 32'h846C_A68B;
    cfg.spoof_min = '1;
    cfg.spoof_num = '1;
    cfg.spoof_den = 16'd1;
    cfg.layer_levels = 6'd63;
    cfg.layer_min = '1;
    cfg.pattern_ns = PAT_WINDOW_W'(1_000_000);
    cfg.ign_ns = PAT_WINDOW_W'(1_000_000);
    cfg.ign_ticks = '1;
    cfg.ign_drives = '1;
    cfg.ign_min = '1;
    cfg.thr_enable = 1'b0;
    cfg.thr_max_level = THR_LEVEL_W'(THR_LEVELS);
    cfg.thr_duration_us = 32'd60_000_000;
    cfg.thr_hold_us = 32'd1_000_000;
    cfg.thr_cap[0] = THR_CAP_W'(1_000);
    cfg.thr_cap[1] = THR_CAP_W'(200);
    cfg.thr_cap[2] = THR_CAP_W'(50);
    return cfg;
  endfunction

  function automatic logic [31:0] cfg_read(input vq_cfg_t cfg, input logic [7:0] offset);
    logic [31:0] data;
    data = '0;
    unique case (offset)
      CFG_PANE_NS: data = cfg.pane_ns;
      CFG_SKEW_NS: data = cfg.skew_ns;
      CFG_FLEETING_NS: data = cfg.fleeting_ns;
      CFG_AWAY_TICKS: data = cfg.away_ticks;
      CFG_CROSS_GRACE_NS: data = cfg.cross_grace_ns;
      CFG_CLASS_ENABLE: data[CLASSES-1:0] = cfg.class_enable;
      CFG_KEY_MODE: data[0] = cfg.key_mode;
      CFG_SEED + 8'h0: data = cfg.seed[0];
      CFG_SEED + 8'h4: data = cfg.seed[1];
      CFG_SEED + 8'h8: data = cfg.seed[2];
      CFG_SEED + 8'hC: data = cfg.seed[3];
      CFG_RATE_ON: data = cfg.rate_on;
      CFG_RATE_OFF: data = cfg.rate_off;
      CFG_CANCEL_NUM: data = {cfg.cancel_off_num, cfg.cancel_on_num};
      CFG_CANCEL_DEN: data[15:0] = cfg.cancel_den;
      CFG_CANCEL_MIN: data = cfg.cancel_min;
      CFG_ORDER_NUM: data = {cfg.order_off_num, cfg.order_on_num};
      CFG_ORDER_DEN: data[15:0] = cfg.order_den;
      CFG_ORDER_MIN: data = cfg.order_min;
      CFG_FLEET_ON: data = cfg.fleeting_on;
      CFG_FLEET_OFF: data = cfg.fleeting_off;
      CFG_PAIR_ON: data = cfg.pair_on;
      CFG_PAIR_OFF: data = cfg.pair_off;
      CFG_TOKEN_NS: data = cfg.token_ns;
      CFG_TOKEN_DEPTH: data[7:0] = cfg.token_depth;
      CFG_SPOOF_MIN: data = cfg.spoof_min;
      CFG_SPOOF_NUM: data[15:0] = cfg.spoof_num;
      CFG_SPOOF_DEN: data[15:0] = cfg.spoof_den;
      CFG_LAYER_LEVELS: data[5:0] = cfg.layer_levels;
      CFG_LAYER_MIN: data = cfg.layer_min;
      CFG_LAYER_TICKS: data[4:0] = cfg.layer_ticks;
      CFG_PATTERN_NS: data[PAT_WINDOW_W-1:0] = cfg.pattern_ns;
      CFG_IGN_NS: data[PAT_WINDOW_W-1:0] = cfg.ign_ns;
      CFG_IGN_TICKS: data[15:0] = cfg.ign_ticks;
      CFG_IGN_DRIVES: data[15:0] = cfg.ign_drives;
      CFG_IGN_MIN: data = cfg.ign_min;
      CFG_THR_CTRL: begin
        data[THR_CTRL_ENABLE] = cfg.thr_enable;
        data[THR_CTRL_LEVEL+:THR_LEVEL_W] = cfg.thr_max_level;
      end
      CFG_THR_CLASS: data[CLASSES-1:0] = cfg.thr_class;
      CFG_THR_DURATION: data = cfg.thr_duration_us;
      CFG_THR_HOLD: data = cfg.thr_hold_us;
      CFG_THR_CAP + 8'h0: data[THR_CAP_W-1:0] = cfg.thr_cap[0];
      CFG_THR_CAP + 8'h4: data[THR_CAP_W-1:0] = cfg.thr_cap[1];
      CFG_THR_CAP + 8'h8: data[THR_CAP_W-1:0] = cfg.thr_cap[2];
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic logic [CFG_WORDS-1:0][31:0] cfg_words(input vq_cfg_t cfg);
    logic [CFG_WORDS-1:0][31:0] words;
    for (int i = 0; i < CFG_WORDS; i++) begin
      words[i] = cfg_read(cfg, 8'(4 * i));
    end
    return words;
  endfunction

  function automatic vq_csr_write_t write_select(input logic [11:0] addr);
    vq_csr_write_t select;
    select.ctrl = addr == ADDR_CTRL;
    select.irq_status = addr == ADDR_IRQ_STATUS;
    select.irq_enable = addr == ADDR_IRQ_ENABLE;
    select.commit = addr == ADDR_COMMIT;
    select.counter_clear = addr == ADDR_COUNTER_CLEAR;
    select.port = in_range(addr, ADDR_PORT0, 8);
    select.shadow = in_range(addr, ADDR_SHADOW, CFG_SPAN);
    select.table_block = in_range(addr, ADDR_TBL_CTRL, 8);
    return select;
  endfunction

  function automatic vq_cfg_t cfg_write(input vq_cfg_t cfg, input logic [7:0] offset,
                                        input logic [31:0] data);
    vq_cfg_t next;
    next = cfg;
    unique case (offset)
      CFG_PANE_NS: next.pane_ns = data;
      CFG_SKEW_NS: next.skew_ns = data;
      CFG_FLEETING_NS: next.fleeting_ns = data;
      CFG_AWAY_TICKS: next.away_ticks = data;
      CFG_CROSS_GRACE_NS: next.cross_grace_ns = data;
      CFG_CLASS_ENABLE: next.class_enable = data[CLASSES-1:0];
      CFG_KEY_MODE: next.key_mode = vq_key_mode_e'(data[0]);
      CFG_SEED + 8'h0: next.seed[0] = data;
      CFG_SEED + 8'h4: next.seed[1] = data;
      CFG_SEED + 8'h8: next.seed[2] = data;
      CFG_SEED + 8'hC: next.seed[3] = data;
      CFG_RATE_ON: next.rate_on = data;
      CFG_RATE_OFF: next.rate_off = data;
      CFG_CANCEL_NUM: {next.cancel_off_num, next.cancel_on_num} = data;
      CFG_CANCEL_DEN: next.cancel_den = data[15:0];
      CFG_CANCEL_MIN: next.cancel_min = data;
      CFG_ORDER_NUM: {next.order_off_num, next.order_on_num} = data;
      CFG_ORDER_DEN: next.order_den = data[15:0];
      CFG_ORDER_MIN: next.order_min = data;
      CFG_FLEET_ON: next.fleeting_on = data;
      CFG_FLEET_OFF: next.fleeting_off = data;
      CFG_PAIR_ON: next.pair_on = data;
      CFG_PAIR_OFF: next.pair_off = data;
      CFG_TOKEN_NS: next.token_ns = data;
      CFG_TOKEN_DEPTH: next.token_depth = data[7:0];
      CFG_SPOOF_MIN: next.spoof_min = data;
      CFG_SPOOF_NUM: next.spoof_num = data[15:0];
      CFG_SPOOF_DEN: next.spoof_den = data[15:0];
      CFG_LAYER_LEVELS: next.layer_levels = data[5:0];
      CFG_LAYER_MIN: next.layer_min = data;
      CFG_LAYER_TICKS: next.layer_ticks = data[4:0];
      CFG_PATTERN_NS: next.pattern_ns = data[PAT_WINDOW_W-1:0];
      CFG_IGN_NS: next.ign_ns = data[PAT_WINDOW_W-1:0];
      CFG_IGN_TICKS: next.ign_ticks = data[15:0];
      CFG_IGN_DRIVES: next.ign_drives = data[15:0];
      CFG_IGN_MIN: next.ign_min = data;
      CFG_THR_CTRL: begin
        next.thr_enable = data[THR_CTRL_ENABLE];
        next.thr_max_level = data[THR_CTRL_LEVEL+:THR_LEVEL_W];
      end
      CFG_THR_CLASS: next.thr_class = data[CLASSES-1:0];
      CFG_THR_DURATION: next.thr_duration_us = data;
      CFG_THR_HOLD: next.thr_hold_us = data;
      CFG_THR_CAP + 8'h0: next.thr_cap[0] = data[THR_CAP_W-1:0];
      CFG_THR_CAP + 8'h4: next.thr_cap[1] = data[THR_CAP_W-1:0];
      CFG_THR_CAP + 8'h8: next.thr_cap[2] = data[THR_CAP_W-1:0];
      default: next = cfg;
    endcase
    return next;
  endfunction

endpackage
