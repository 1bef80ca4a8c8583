package vq_pattern_pkg;

  import vq_cfg_pkg::*;
  import vq_pkg::*;

  localparam int unsigned PAT_WAY_W = $clog2(PAT_WAYS);
  localparam int unsigned PAT_EPISODES = PAT_SETS * PAT_WAYS * 2;
  localparam int unsigned PAT_EPISODE_W = $clog2(PAT_EPISODES);
  localparam int unsigned CLOCK_W = 48;
  localparam int unsigned CLOCK_LOW_W = 32;
  localparam int unsigned CLOCK_HIGH_W = CLOCK_W - CLOCK_LOW_W;
  // differences of the tracker clock within an episode are below 2^31
  localparam int unsigned SPAN_W = 31;
  localparam int unsigned OFFSET_W = PAT_WINDOW_W;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned LEVELS_W = 6;
  localparam int unsigned PAIRS = PAT_WAYS * (PAT_WAYS - 1) / 2;

  // the largest clock step of one slot
  localparam logic [SPAN_W-1:0] STEP_MAX = SPAN_W'(1) << 30;

  // stored episode control; the clock values are S, L - S and D
  typedef struct packed {
    logic                opened;
    logic [GEN_W-1:0]    gen;
    logic [CLOCK_W-1:0]  start;
    logic [OFFSET_W-1:0] last;
    logic [CLOCK_W-1:0]  deadline;
  } pat_episode_t;

  // one way, episodes indexed by trade side
  typedef struct packed {
    logic [PARTICIPANT_W-1:0] participant;
    logic [SYMBOL_W-1:0]      symbol;
    pat_episode_t [1:0]       episode;
  } pat_way_t;

  typedef pat_way_t [PAT_WAYS-1:0] pat_set_t;


  // an episode seen from one slot: open, D - C and C - S at that slot's clock
  typedef struct packed {
    logic              open;
    logic [SPAN_W-1:0] remaining;
    logic [SPAN_W-1:0] age;
  } pat_view_t;

  // remaining is the later open deadline, match the way holds the key of the
  // slot that will use the view
  typedef struct packed {
    pat_view_t [1:0]   episode;
    logic [SPAN_W-1:0] remaining;
    logic              match;
  } pat_way_view_t;

  // earlier[k] for the k-th pair (i, j), i < j, in the order of pair_index:
  // way i goes before way j when its deadline is not later
  typedef struct packed {
    pat_way_view_t [PAT_WAYS-1:0] way;
    logic [PAIRS-1:0]             earlier;
  } pat_set_view_t;

  typedef struct packed {
    pat_set_t      data;
    pat_set_view_t view;
  } pat_word_t;

  // episode totals, kept apart from the control word
  typedef struct packed {
    logic [QTY_W-1:0]   traded;
    logic [QTY_W-1:0]   pulled;
    logic [COUNT_W-1:0] orders;
    logic [31:0]        level_map;
  } pat_totals_t;

  localparam int unsigned PAT_TOTALS_BITS = $bits(pat_totals_t);

  // what a slot does to its episode, decided with the control word
  typedef enum logic [2:0] {
    ACT_NONE    = 3'd0,
    ACT_RESTART = 3'd1,
    ACT_EXTEND  = 3'd2,
    ACT_COUNT   = 3'd3,
    ACT_READ    = 3'd4
  } pat_action_e;

  // slot fields the tracker keeps once the slot has been classified for one
  // table: an opening event opens or extends the episode of its side, and a
  // counted event counts into the episode of its side
  typedef struct packed {
    logic                     opening;
    logic                     counted;
    logic                     read;
    logic                     scrub;
    logic                     resync;
    logic [PARTICIPANT_W-1:0] participant;
    logic [SYMBOL_W-1:0]      symbol;
    vq_side_e                 side;
    logic [PAT_WAY_W-1:0]     read_way;
    logic [4:0]               level;
    logic [QTY_W-1:0]         qty;
    logic [PAT_WINDOW_W-1:0]  window;
  } pat_event_t;

  // one access of the pair table, handed from the control word to the totals
  typedef struct packed {
    pat_action_e              action;
    logic [PAT_SET_W-1:0]     set;
    logic [PAT_WAY_W-1:0]     way;
    vq_side_e                 side;
    logic                     open;
    logic [GEN_W-1:0]         gen;
    logic [PARTICIPANT_W-1:0] participant;
    logic [SYMBOL_W-1:0]      symbol;
    logic [SPAN_W-1:0]        age;
    logic [SPAN_W-1:0]        remaining;
    logic [OFFSET_W-1:0]      last;
    logic [QTY_W-1:0]         qty;
    logic [4:0]               level;
  } pat_access_t;

  // spoof and layer, the classes of the spoofing table
  localparam int unsigned SPOOF_CLASSES = 2;

  // class settings of one slot
  typedef struct packed {
    logic [SPOOF_CLASSES-1:0] enable;
    logic [31:0]              spoof_min;
    logic [15:0]              spoof_num;
    logic [15:0]              spoof_den;
    logic [LEVELS_W-1:0]      layer_levels;
    logic [31:0]              layer_min;
  } pat_limits_t;

  // spoof test Q x DEN - X x NUM, signed, in a sum and a carry word
  localparam int unsigned MARGIN_W = 50;
  localparam int unsigned MARGIN_ROWS = 33;

  typedef logic [1:0][MARGIN_W-1:0] pat_margin_t;

  localparam int unsigned HALF_W = MARGIN_W / 2;

  // momentum episode totals
  typedef struct packed {
    logic [PRICE_W-1:0] drive_reference;
    logic [PRICE_W-1:0] exit_reference;
    logic               exit_valid;
    logic [PRICE_W-1:0] peak;
    logic [COUNT_W-1:0] drives;
    logic [QTY_W-1:0]   exited;
  } momentum_totals_t;

  localparam int unsigned MOMENTUM_TOTALS_BITS = $bits(momentum_totals_t);

  // Prices of a momentum event for its totals. For a drive, price is the
  // drive price. For an exit it is the exit limit, P - IGN_TICKS up and
  // P + IGN_TICKS down, with a top bit that marks a limit out of range.
  typedef struct packed {
    logic [PRICE_W:0]   price;
    logic [PRICE_W-1:0] drive_reference;
    logic [PRICE_W-1:0] exit_reference;
    logic               exit_valid;
  } momentum_event_t;

  // a slot in stage 2, before its events of each table are formed
  typedef struct packed {
    logic                     trade;
    logic                     pull;
    logic                     drive;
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
    logic [PRICE_W:0]         best;
    logic [PRICE_W:0]         best_plus;
    logic [PRICE_W:0]         old_price;
    logic [PRICE_W:0]         old_plus;
    logic [PRICE_W:0]         new_price;
    logic [PRICE_W:0]         new_plus;
    logic [QTY_W:0]           remainder;
    logic [PAT_WINDOW_W-1:0]  window;
    logic [PAT_WINDOW_W-1:0]  ignition;
    momentum_event_t          momentum;
    logic [31:0]              hash_symbol_low;
    logic [15:0]              hash_symbol_high;
    logic [15:0]              hash_participant;
    logic [32:0]              time_low;
    logic                     time_high_same;
    logic                     time_high_next;
  } pat_slot_t;

  typedef struct packed {
    logic        enable;
    logic [15:0] ticks;
    logic [15:0] drives;
    logic [31:0] exited;
  } momentum_limits_t;

  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    int unsigned index = 0;
    for (int unsigned a = 0; a < PAT_WAYS; a++) begin
      for (int unsigned b = a + 1; b < PAT_WAYS; b++) begin
        if (a == i && b == j) begin
          return index;
        end
        index++;
      end
    end
    return 0;
  endfunction

  // way i is taken before way j for eviction
  function automatic logic goes_before(input logic [PAIRS-1:0] earlier, input int unsigned i,
                                       input int unsigned j);
    if (i < j) begin
      return earlier[pair_index(i, j)];
    end
    return !earlier[pair_index(j, i)];
  endfunction

  // a + b + carry in, with the carry out on top. The upper half is formed for
  // either carry of the lower half, which then only selects, because a plain
  // add or subtract is built as one ripple chain across the whole width.
  localparam int unsigned SPLIT_W = CLOCK_LOW_W / 2;

  function automatic logic [CLOCK_LOW_W:0] split_sum(
      input logic [CLOCK_LOW_W-1:0] a, input logic [CLOCK_LOW_W-1:0] b, input logic carry);
    logic [SPLIT_W:0] low;
    logic [SPLIT_W:0] high;
    logic [SPLIT_W:0] high_carried;
    low = {1'b0, a[SPLIT_W-1:0]} + {1'b0, b[SPLIT_W-1:0]} + (SPLIT_W + 1)'(carry);
    high = {1'b0, a[CLOCK_LOW_W-1:SPLIT_W]} + {1'b0, b[CLOCK_LOW_W-1:SPLIT_W]};
    high_carried = {1'b0, a[CLOCK_LOW_W-1:SPLIT_W]} + {1'b0, b[CLOCK_LOW_W-1:SPLIT_W]} +
                   (SPLIT_W + 1)'(1);
    return {low[SPLIT_W] ? high_carried : high, low[SPLIT_W-1:0]};
  endfunction

  // a - b with the borrow on top, in the width of the clock's lower part
  function automatic logic [CLOCK_LOW_W:0] split_difference(input logic [CLOCK_LOW_W-1:0] a,
                                                            input logic [CLOCK_LOW_W-1:0] b);
    logic [CLOCK_LOW_W:0] sum;
    sum = split_sum(a, ~b, 1'b1);
    return {!sum[CLOCK_LOW_W], sum[CLOCK_LOW_W-1:0]};
  endfunction

  // the view one slot later: the clock moves by step, and a symbol
  // resynchronization in between closes both episodes of its ways
  function automatic pat_word_t advance(input pat_word_t word, input logic [SPAN_W-1:0] step,
                                        input logic kill, input logic [SYMBOL_W-1:0] kill_symbol);
    pat_word_t            result;
    logic      [SPAN_W:0] left;
    logic                 killed;
    result = word;
    for (int w = 0; w < PAT_WAYS; w++) begin
      killed = kill && (word.data[w].symbol == kill_symbol);
      for (int e = 0; e < 2; e++) begin
        left = (SPAN_W + 1)'(split_difference(CLOCK_LOW_W'(word.view.way[w].episode[e].remaining),
                                              CLOCK_LOW_W'(step)));
        result.view.way[w].episode[e].open = word.view.way[w].episode[e].open && !left[SPAN_W] &&
                                             !killed;
        result.view.way[w].episode[e].remaining = left[SPAN_W-1:0];
        result.view.way[w].episode[e].age = SPAN_W
            '(split_sum(CLOCK_LOW_W'(word.view.way[w].episode[e].age), CLOCK_LOW_W'(step), 1'b0));
      end
      result.view.way[w].remaining =
          SPAN_W'(split_difference(CLOCK_LOW_W'(word.view.way[w].remaining), CLOCK_LOW_W'(step)));
    end
    return result;
  endfunction

endpackage
