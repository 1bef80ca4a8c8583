package vq_alert_pkg;

  import vq_cfg_pkg::*;
  import vq_pkg::*;

  // pipeline stages, counted from the cycle a slot is on slot_i; slot_i is
  // registered first, so the rams are read in stage 1
  localparam int unsigned STAGE_READ = 1;
  localparam int unsigned STAGE_GATHER = 6;
  localparam int unsigned STAGE_DECIDE = 7;
  localparam int unsigned STAGE_QUEUE = 8;
  localparam int unsigned STAGE_STATE_WRITE = 9;
  localparam int unsigned ALERT_LATENCY = 9;

  // forwarding distances, write stage minus read stage of each ram
  localparam int unsigned STATE_FWD = STAGE_STATE_WRITE - STAGE_READ;
  localparam int unsigned PAIR_FWD = STAGE_QUEUE - STAGE_READ;

  // Rate-limit arithmetic. A lag is at most TOKEN_DEPTH x TOKEN_NS, below
  // 2^40 - 2^32, so a distance saturated at 2^40 - 1 still empties any lag,
  // and every signed sum of a lag, a distance and TOKEN_NS fits 42 bits.
  localparam int unsigned LAG_W = 40;
  localparam int unsigned DELTA_W = 40;
  localparam int unsigned RATE_W = 42;
  localparam int unsigned TAU_W = 40;

  typedef logic signed [RATE_W-1:0] vq_rate_t;

  // Digit products of the class tests and the rate-limit tolerance. An 8 x 8
  // product is written as a sum of shifted rows, so that it builds as a small
  // adder tree without digit recoding, well inside a cycle.
  localparam int unsigned DIGIT_W = 8;

  function automatic logic [2*DIGIT_W-1:0] digit_product(input logic [DIGIT_W-1:0] a,
                                                         input logic [DIGIT_W-1:0] b);
    logic [2*DIGIT_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < DIGIT_W; k++) begin
      sum = sum + ((b[k] ? (2 * DIGIT_W)'(a) : '0) << k);
    end
    return sum;
  endfunction

  // participant state word; of the rate classes all but the pair class,
  // which keeps its bit per sketch key
  localparam int unsigned STATE_BITS = RATE_CLASSES - 1;
  localparam int unsigned STATE_WORD_W = STATE_BITS + TIME_W;

  // pair-class bits, one per sketch key, packed into rows
  localparam int unsigned PAIR_ROW_BITS = (SYMBOLS >= 128) ? 128 : SYMBOLS;
  localparam int unsigned PAIR_INDEX_W = PARTICIPANT_W + SYMBOL_W;
  localparam int unsigned PAIR_BIT_W = $clog2(PAIR_ROW_BITS);
  localparam int unsigned PAIR_ROW_W = PAIR_INDEX_W - PAIR_BIT_W;
  localparam int unsigned PAIR_ROWS = 1 << PAIR_ROW_W;
  localparam int unsigned PAIR_TAG_W = 12;
  localparam int unsigned PAIR_WORD_W = PAIR_TAG_W + PAIR_ROW_BITS;

  typedef struct packed {
    logic [PAIR_ROW_W-1:0] row;
    logic [PAIR_BIT_W-1:0] offset;
  } vq_pair_index_t;

  // output fifos
  localparam int unsigned ALERT_DEPTH = 8;
  localparam int unsigned STATS_DEPTH = 16;

  // pane statistics
  localparam int unsigned PANE_SUM_LEVELS = $clog2(PANES);

  typedef struct packed {
    logic [TAU_W-1:0] tau;
    logic [31:0]      token_ns;
    logic             depth_zero;
  } vq_rate_cfg_t;

  // beats 9 to 11 of an alert record, formed by the tracker
  typedef logic [EVIDENCE_BEATS-1:0][63:0] vq_evidence_t;

  // one alert record as queued, without its evidence; beats are formed on
  // the way out
  typedef struct packed {
    logic [CLASSES-1:0] mask;
    logic [15:0]        participant;
    logic [15:0]        symbol;
    logic [7:0]         session;
    vq_msg_type_e       msg_type;
    logic [31:0]        seq;
    logic [31:0]        order_id;
    logic [PANE_W-1:0]  pane;
    logic [TIME_W-1:0]  timestamp;
    logic [TIME_W-1:0]  detect_time;
    vq_pd_counts_t      counts;
    logic [TOTAL_W-1:0] pair_estimate;
  } vq_alert_rec_t;

  typedef struct packed {
    logic [PANE_W-1:0]  pane;
    logic [TIME_W-1:0]  stream_time;
    logic [TOTAL_W-1:0] window_total;
    logic [31:0]        accepted;
    logic [31:0]        rejected;
  } vq_pane_rec_t;

  localparam int unsigned PANE_REC_W = $bits(vq_pane_rec_t);
  localparam int unsigned HH_REC_W = $bits(vq_hh_rec_t);

  typedef struct packed {
    logic [PANE_REC_W-HH_REC_W-1:0] pad;
    vq_hh_rec_t                     rec;
  } vq_heavy_entry_t;

  typedef union packed {
    vq_pane_rec_t    pane;
    vq_heavy_entry_t heavy;
  } vq_stats_payload_t;

  typedef struct packed {
    logic              heavy;
    vq_stats_payload_t payload;
  } vq_stats_entry_t;

  // outcome of one evaluated event, at the queue stage
  typedef struct packed {
    logic               queued;
    logic               suppressed_symbol;
    logic               suppressed_rate;
    logic               dropped;
    logic [CLASSES-1:0] mask;
  } vq_alert_decision_t;

endpackage
