package vq_pkg;

  import vq_cfg_pkg::*;

  // derived widths
  localparam int unsigned SYMBOL_W = $clog2(SYMBOLS);
  localparam int unsigned PARTICIPANT_W = $clog2(PARTICIPANTS);
  localparam int unsigned SESSION_W = $clog2(SESSIONS);
  localparam int unsigned OT_BUCKET_W = $clog2(OT_BUCKETS);
  localparam int unsigned OT_STASH_W = $clog2(OT_STASH);
  localparam int unsigned SKETCH_W = $clog2(SKETCH_WIDTH);
  localparam int unsigned HH_SLOT_W = $clog2(HH_SLOTS);
  localparam int unsigned PANE_IDX_W = $clog2(PANES);
  localparam int unsigned TICK_W = $clog2(WINDOW_TICKS);
  localparam int unsigned OVERFLOW_W = $clog2(OVERFLOW_LEVELS);
  localparam int unsigned FIFO_PTR_W = $clog2(MSG_FIFO_DEPTH) + 1;
  localparam int unsigned PAT_SET_W = $clog2(PAT_SETS);

  localparam int unsigned MSG_BYTES = 32;
  localparam int unsigned MSG_BITS = MSG_BYTES * 8;
  localparam int unsigned PANE_W = 32;
  localparam int unsigned PANE_TAG_W = 20;
  localparam int unsigned PANE_COUNT_W = 24;
  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned AGG_W = 32;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned PD_LANES = 6;
  localparam int unsigned TBL_DATA_W = 256;
  localparam int unsigned CMD_DATA_W = 128;
  localparam int unsigned MAX_PANE_STEP = PANES;
  localparam int unsigned PAT_WAYS = 4;
  localparam int unsigned PAT_WINDOW_W = 30;

  // slot latencies of the units in series beside the pattern tracker
  localparam int unsigned PDIR_LATENCY = 7;
  localparam int unsigned SKETCH_LATENCY = 8;

  // message type codes, byte 0 bits 7:4
  typedef enum logic [3:0] {
    MSG_NONE      = 4'd0,
    MSG_ADD       = 4'd1,
    MSG_CANCEL    = 4'd2,
    MSG_PARTIAL   = 4'd3,
    MSG_REPLACE   = 4'd4,
    MSG_EXECUTE   = 4'd5,
    MSG_HEARTBEAT = 4'd6
  } vq_msg_type_e;

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } vq_side_e;

  // decoded 32-byte message, fields as carried on the wire
  typedef struct packed {
    vq_msg_type_e msg_type;
    logic         retrans;
    vq_side_e     side;
    logic [7:0]   session;
    logic [15:0]  participant;
    logic [15:0]  symbol;
    logic [31:0]  seq;
    logic [31:0]  order_id;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   qty;
    logic [TIME_W-1:0]  timestamp;
  } vq_msg_t;

  // message fifo entry, port to core; a status entry carries count
  // increments, 16 bits for each port counter, in place of a message
  typedef struct packed {
    logic                is_status;
    logic [31:0]         index;
    logic [MSG_BITS-1:0] data;
  } vq_fifo_entry_t;

  // per-port counters, in register order
  typedef enum logic [3:0] {
    PORT_MESSAGES     = 4'd0,
    PORT_FRAMES       = 4'd1,
    PORT_NOT_IP_UDP   = 4'd2,
    PORT_FILTERED     = 4'd3,
    PORT_FRAGMENT     = 4'd4,
    PORT_OVERSIZE     = 4'd5,
    PORT_IP_CHECKSUM  = 4'd6,
    PORT_RUNT         = 4'd7,
    PORT_NOT_READY    = 4'd8,
    PORT_DISABLED     = 4'd9,
    PORT_UDP_CHECKSUM = 4'd10,
    PORT_FRAME_ERROR  = 4'd11,
    PORT_LENGTH       = 4'd12,
    PORT_PARTIAL      = 4'd13,
    PORT_FIFO_FULL    = 4'd14,
    PORT_RESET        = 4'd15
  } vq_port_count_e;

  localparam int unsigned PORT_COUNTS = 16;

  // message reject causes, one per rejected message
  typedef enum logic [4:0] {
    CAUSE_NONE              = 5'd0,
    CAUSE_CRC               = 5'd1,
    CAUSE_UNKNOWN_TYPE      = 5'd2,
    CAUSE_SESSION_RANGE     = 5'd3,
    CAUSE_SYMBOL_RANGE      = 5'd4,
    CAUSE_PARTICIPANT_RANGE = 5'd5,
    CAUSE_PRICE_RANGE       = 5'd6,
    CAUSE_QTY_RANGE         = 5'd7,
    CAUSE_TIME_SKEW         = 5'd8,
    CAUSE_DUPLICATE         = 5'd9,
    CAUSE_REPLAY            = 5'd10,
    CAUSE_DUP_ORDER         = 5'd11,
    CAUSE_UNKNOWN_ORDER     = 5'd12,
    CAUSE_FIELD_MISMATCH    = 5'd13,
    CAUSE_STALE_ORDER       = 5'd14,
    CAUSE_TABLE_FULL        = 5'd15,
    CAUSE_OVER_RESTING      = 5'd16
  } vq_cause_e;

  localparam int unsigned CAUSES = 17;

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_EVENT   = 2'd1,
    SLOT_COMMAND = 2'd2
  } vq_slot_kind_e;

  typedef enum logic [2:0] {
    CMD_NONE           = 3'd0,
    CMD_SESSION_RESYNC = 3'd1,
    CMD_SYMBOL_RESYNC  = 3'd2,
    CMD_TABLE_READ     = 3'd3,
    CMD_TABLE_WRITE    = 3'd4,
    CMD_THR_SET        = 3'd5,
    CMD_THR_RELEASE    = 3'd6,
    CMD_THR_REFRESH    = 3'd7
  } vq_cmd_op_e;

  typedef enum logic [3:0] {
    TBL_LIMITS      = 4'd0,
    TBL_SESSION     = 4'd1,
    TBL_SYMBOL      = 4'd2,
    TBL_ORDER       = 4'd3,
    TBL_LEVEL       = 4'd4,
    TBL_PARTICIPANT = 4'd5,
    TBL_SKETCH      = 4'd6,
    TBL_HEAVY       = 4'd7,
    TBL_ALERT       = 4'd8,
    TBL_OVERFLOW    = 4'd9,
    TBL_PATTERN     = 4'd10,
    TBL_MOMENTUM    = 4'd11,
    TBL_THROTTLE    = 4'd12
  } vq_table_e;

  typedef struct packed {
    vq_cmd_op_e           op;
    vq_table_e            table_id;
    logic [31:0]          index;
    logic [CMD_DATA_W-1:0] data;
  } vq_cmd_t;

  // one book operation, emitted by the order table
  typedef enum logic [1:0] {
    BOOK_NONE = 2'd0,
    BOOK_ADD  = 2'd1,
    BOOK_SUB  = 2'd2
  } vq_book_kind_e;

  typedef struct packed {
    vq_book_kind_e       kind;
    logic                second;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
    logic [PRICE_W-1:0]  price;
    logic [QTY_W-1:0]    qty;
  } vq_book_op_t;

  // what the order table found for the event's order
  typedef struct packed {
    logic                     found;
    logic [PARTICIPANT_W-1:0] participant;
    logic [31:0]              add_time;
    logic [PRICE_W-1:0]       price;
    logic [QTY_W-1:0]         qty_before;
    logic [QTY_W-1:0]         qty_after;
  } vq_ot_info_t;

  typedef struct packed {
    logic               bid_valid;
    logic [PRICE_W-1:0] bid;
    logic               ask_valid;
    logic [PRICE_W-1:0] ask;
  } vq_bbo_t;

  // participant counter lanes
  typedef enum logic [2:0] {
    LANE_MESSAGES   = 3'd0,
    LANE_ADDS       = 3'd1,
    LANE_CANCELS    = 3'd2,
    LANE_EXECUTIONS = 3'd3,
    LANE_FLEETING   = 3'd4,
    LANE_AWAY       = 3'd5
  } vq_lane_e;

  typedef logic [PD_LANES-1:0][TOTAL_W-1:0] vq_pd_counts_t;

  // one core slot; each unit fills its own fields and passes the rest on
  typedef struct packed {
    vq_slot_kind_e     kind;
    logic              port;
    logic [31:0]       index;
    vq_msg_t           msg;
    vq_cause_e         cause;
    vq_cmd_t           cmd;
    // sequencer
    logic [PANE_W-1:0] pane;
    logic [4:0]        pane_step;
    logic              restart_all;
    logic              restart_sketch;
    logic              epoch;
    logic              gap;
    logic              quarantined;
    logic [TIME_W-1:0] stream_time;
    // order table
    vq_ot_info_t       ot;
    vq_book_op_t       op;
    // book builder
    vq_bbo_t           bbo_before;
    vq_bbo_t           bbo_after;
    logic              suspect;
    // participant directory
    vq_pd_counts_t     counts;
    // sketch engine
    logic [TOTAL_W-1:0] pair_estimate;
  } vq_slot_t;

  // table read response, units or their fields into one word
  typedef struct packed {
    logic                  valid;
    logic [TBL_DATA_W-1:0] data;
  } vq_tbl_resp_t;

  // heavy-hitter statistics record contents
  typedef struct packed {
    logic [HH_SLOT_W-1:0] slot;
    logic [31:0]          key;
    logic [31:0]          count;
    logic [PANE_W-1:0]    pane;
  } vq_hh_rec_t;

  // alert classes
  typedef enum logic [2:0] {
    CLASS_RATE     = 3'd0,
    CLASS_CANCEL   = 3'd1,
    CLASS_ORDER    = 3'd2,
    CLASS_FLEETING = 3'd3,
    CLASS_PAIR     = 3'd4,
    CLASS_SPOOF    = 3'd5,
    CLASS_LAYER    = 3'd6,
    CLASS_MOMENTUM = 3'd7
  } vq_class_e;

  // the first five classes keep on and off state; the pattern classes do not
  localparam int unsigned RATE_CLASSES = 5;
  localparam int unsigned PATTERN_CLASSES = 3;
  localparam int unsigned CLASSES = RATE_CLASSES + PATTERN_CLASSES;

  typedef enum logic {
    KEY_SYMBOL  = 1'b0,
    KEY_SESSION = 1'b1
  } vq_key_mode_e;

  // throttle levels, caps and commands; thr_cap[0] is the cap of level 1
  localparam int unsigned THR_LEVEL_W = 2;
  localparam int unsigned THR_LEVELS = 3;
  localparam int unsigned THR_CAP_W = 14;
  localparam int unsigned THR_SEQ_W = 16;
  localparam int unsigned THR_FIFO_DEPTH = 16;

  typedef enum logic [3:0] {
    THR_KIND_RELEASE_ALL = 4'd0,
    THR_KIND_CAPS        = 4'd1,
    THR_KIND_RAISE       = 4'd2,
    THR_KIND_RELEASE     = 4'd3,
    THR_KIND_SET         = 4'd4,
    THR_KIND_RESEND      = 4'd5
  } vq_thr_kind_e;

  // one beat of the throttle stream
  typedef struct packed {
    vq_thr_kind_e           kind;
    logic [1:0]             zero_high;
    logic [THR_LEVEL_W-1:0] level;
    logic [CLASSES-1:0]     classes;
    logic [15:0]            zero_low;
    logic [15:0]            participant;
    logic [THR_SEQ_W-1:0]   seq;
  } vq_thr_level_beat_t;

  typedef struct packed {
    vq_thr_kind_e                         kind;
    logic [1:0]                           zero_high;
    logic [THR_CAP_W-1:0]                 cap_level1;
    logic [THR_CAP_W-1:0]                 cap_level2;
    logic [THR_CAP_W-1:0]                 cap_level3;
    logic [THR_SEQ_W-1:0]                 seq;
  } vq_thr_caps_beat_t;

  // active configuration, loaded by each unit at an epoch marker
  typedef struct packed {
    logic [31:0]        pane_ns;
    logic [31:0]        skew_ns;
    logic [31:0]        fleeting_ns;
    logic [31:0]        away_ticks;
    logic [31:0]        cross_grace_ns;
    logic [CLASSES-1:0] class_enable;
    vq_key_mode_e       key_mode;
    logic [SKETCH_ROWS-1:0][31:0] seed;
    logic [31:0]        rate_on;
    logic [31:0]        rate_off;
    logic [15:0]        cancel_on_num;
    logic [15:0]        cancel_off_num;
    logic [15:0]        cancel_den;
    logic [31:0]        cancel_min;
    logic [15:0]        order_on_num;
    logic [15:0]        order_off_num;
    logic [15:0]        order_den;
    logic [31:0]        order_min;
    logic [31:0]        fleeting_on;
    logic [31:0]        fleeting_off;
    logic [31:0]        pair_on;
    logic [31:0]        pair_off;
    logic [31:0]        token_ns;
    logic [7:0]         token_depth;
    logic [31:0]        spoof_min;
    logic [15:0]        spoof_num;
    logic [15:0]        spoof_den;
    logic [5:0]         layer_levels;
    logic [31:0]        layer_min;
    logic [4:0]         layer_ticks;
    logic [PAT_WINDOW_W-1:0] pattern_ns;
    logic [PAT_WINDOW_W-1:0] ign_ns;
    logic [15:0]        ign_ticks;
    logic [15:0]        ign_drives;
    logic [31:0]        ign_min;
    logic               thr_enable;
    logic [THR_LEVEL_W-1:0] thr_max_level;
    logic [CLASSES-1:0] thr_class;
    logic [31:0]        thr_duration_us;
    logic [31:0]        thr_hold_us;
    logic [THR_LEVELS-1:0][THR_CAP_W-1:0] thr_cap;
  } vq_cfg_t;

  // pattern tracker result of one slot, handed to the alert engine beside
  // the slot; raised holds spoof, layer and momentum, and the evidence is
  // beats 9 to 11 of the alert record, zero when raised is zero
  localparam int unsigned EVIDENCE_BEATS = 3;
  typedef struct packed {
    vq_slot_kind_e                   kind;
    logic                            port;
    logic [31:0]                     index;
    logic [PATTERN_CLASSES-1:0]      raised;
    logic [EVIDENCE_BEATS-1:0][63:0] evidence;
  } vq_pat_result_t;

  // what the alert engine hands the throttle controller for every slot, from
  // a register at its mask stage; mask is zero unless the slot is a trigger,
  // and a command slot carries its command
  typedef struct packed {
    vq_slot_kind_e            kind;
    logic                     epoch;
    logic [PARTICIPANT_W-1:0] participant;
    logic [TIME_W-1:0]        stream_time;
    logic [CLASSES-1:0]       mask;
    vq_cmd_t                  cmd;
  } vq_thr_req_t;

  // port configuration, changed only while the port is disabled
  typedef struct packed {
    logic        enable;
    logic [47:0] mac_addr;
    logic        mac_filter;
    logic [31:0] ip_addr;
    logic [15:0] udp_port;
  } vq_port_cfg_t;

  // output records
  typedef enum logic [7:0] {
    REC_ALERT = 8'h01,
    REC_PANE  = 8'h02,
    REC_HEAVY = 8'h03
  } vq_record_e;

  localparam int unsigned ALERT_BEATS = 12;
  localparam int unsigned PANE_BEATS = 5;
  localparam int unsigned HEAVY_BEATS = 4;

  function automatic logic [FIFO_PTR_W-1:0] bin2gray(input logic [FIFO_PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [FIFO_PTR_W-1:0] gray2bin(input logic [FIFO_PTR_W-1:0] gray);
    logic [FIFO_PTR_W-1:0] bin;
    bin[FIFO_PTR_W-1] = gray[FIFO_PTR_W-1];
    for (int i = FIFO_PTR_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  // crc-16/ccitt-false, one byte
  function automatic logic [15:0] crc16_byte(input logic [15:0] crc, input logic [7:0] data);
    logic [15:0] c;
    c = crc ^ {data, 8'h00};
    for (int i = 0; i < 8; i++) c = c[15] ? ((c << 1) ^ 16'h1021) : (c << 1);
    return c;
  endfunction

endpackage
