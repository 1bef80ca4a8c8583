package vq_book_pkg;

  import vq_pkg::*;
  import vq_cfg_pkg::*;

  // storage shape
  localparam int unsigned SIDE_ROWS = 2 * SYMBOLS;
  localparam int unsigned ROW_W = SYMBOL_W + 1;
  localparam int unsigned LEVELS = SIDE_ROWS * WINDOW_TICKS;
  localparam int unsigned PAGE_W = PRICE_W - TICK_W;
  localparam int unsigned RESP_W = 128;

  // window placement
  localparam int unsigned GUARD_TICKS = 64;
  localparam int unsigned HYST_TICKS = 32;
  localparam logic [PRICE_W-1:0] MAX_ANCHOR = {{PAGE_W{1'b1}}, {TICK_W{1'b0}}};
  localparam logic [PRICE_W-1:0] BID_OFFSET = PRICE_W'(WINDOW_TICKS - 1 - GUARD_TICKS);
  localparam logic [PRICE_W-1:0] ASK_OFFSET = PRICE_W'(GUARD_TICKS);

  // best-price search groups
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = WINDOW_TICKS / GROUP_W;
  localparam int unsigned GROUP_IDX_W = $clog2(GROUP_W);
  localparam int unsigned GROUP_SEL_W = $clog2(GROUPS);

  // re-centering requests, scanned one group a cycle
  localparam int unsigned FLAG_GROUP_W = 32;
  localparam int unsigned FLAG_GROUPS = SIDE_ROWS / FLAG_GROUP_W;
  localparam int unsigned FLAG_SEL_W = (FLAG_GROUPS > 1) ? $clog2(FLAG_GROUPS) : 1;
  localparam int unsigned FLAG_IDX_W = $clog2(FLAG_GROUP_W);
  localparam int unsigned BURST_W = 4;

  // suspect flags, written in groups
  localparam int unsigned SUSPECT_GROUP_W = 32;
  localparam int unsigned SUSPECT_GROUPS = SYMBOLS / SUSPECT_GROUP_W;
  localparam int unsigned SUSPECT_IDX_W = $clog2(SUSPECT_GROUP_W);

  // slot_i to slot_o
  localparam int unsigned LATENCY = 6;

  typedef struct packed {
    logic               valid;
    logic [PRICE_W-1:0] price;
    logic [AGG_W-1:0]   agg;
  } vq_ovf_level_t;

  // one overflow ram word, the side's anchor and its far levels best first
  typedef struct packed {
    logic [PRICE_W-1:0]                  anchor;
    vq_ovf_level_t [OVERFLOW_LEVELS-1:0] level;
  } vq_side_row_t;

  typedef struct packed {
    logic              valid;
    logic [TIME_W-1:0] since;
  } vq_cross_t;

  // one header ram word per symbol
  typedef struct packed {
    vq_bbo_t   bbo;
    vq_cross_t crossing;
  } vq_header_t;

  typedef struct packed {
    logic               valid;
    logic [PRICE_W-1:0] price;
  } vq_best_t;

  typedef enum logic [2:0] {
    SOP_NONE       = 3'd0,
    SOP_ADD        = 3'd1,
    SOP_SUB        = 3'd2,
    SOP_STEP       = 3'd3,
    SOP_PROBE      = 3'd4,
    SOP_CLEAR      = 3'd5,
    SOP_LEVEL_READ = 3'd6,
    SOP_OVF_READ   = 3'd7
  } vq_side_kind_e;

  typedef enum logic [1:0] {
    EDIT_NONE = 2'd0,
    EDIT_ADD  = 2'd1,
    EDIT_SUB  = 2'd2,
    EDIT_MOVE = 2'd3
  } vq_edit_e;

  typedef enum logic [1:0] {
    HDR_NONE  = 2'd0,
    HDR_READ  = 2'd1,
    HDR_OP    = 2'd2,
    HDR_CLEAR = 2'd3
  } vq_hdr_kind_e;

  typedef enum logic [1:0] {
    ENGINE_FREE   = 2'd0,
    ENGINE_HOLD   = 2'd1,
    ENGINE_FLIGHT = 2'd2
  } vq_engine_e;

  // re-centering step, exact when planned on the state it will meet
  typedef struct packed {
    logic               up;
    logic               exact;
    logic [PRICE_W-1:0] anchor_from;
    logic [PRICE_W-1:0] anchor_to;
  } vq_step_t;

  // operation on one side's window, overflow and level
  typedef struct packed {
    vq_side_kind_e         kind;
    logic                  engine;
    logic [SYMBOL_W-1:0]   symbol;
    vq_side_e              side;
    logic [TICK_W-1:0]     tick;
    logic [PRICE_W-1:0]    price;
    logic [QTY_W-1:0]      qty;
    logic [OVERFLOW_W-1:0] entry;
    vq_step_t              step;
  } vq_side_op_t;

  typedef struct packed {
    vq_side_kind_e       kind;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
  } vq_side_tag_t;

  // side state after an operation, as written and forwarded
  typedef struct packed {
    vq_side_kind_e           kind;
    logic                    engine;
    logic [SYMBOL_W-1:0]     symbol;
    vq_side_e                side;
    logic [TICK_W-1:0]       tick;
    logic                    row_we;
    logic                    level_we;
    vq_side_row_t            row;
    logic [WINDOW_TICKS-1:0] occ;
    logic [AGG_W-1:0]        level;
  } vq_side_res_t;

  // execute-stage tests of one candidate side state against the operation
  typedef struct packed {
    logic [OVERFLOW_LEVELS-1:0] equal;
    logic [OVERFLOW_LEVELS-1:0] ahead;
    logic [OVERFLOW_LEVELS-1:0] drains;
    logic [OVERFLOW_LEVELS-1:0] carry;
    logic                       occupied;
    logic                       in_window;
  } vq_row_test_t;

  // execute-stage source of the side state: the latest result, the older forwarded one
  // or the ram bank of the side
  typedef struct packed {
    logic     young;
    logic     older;
    vq_side_e side;
  } vq_side_sel_t;

  // execute-stage copy of the operation for one far level, with the quantity already
  // inverted for a subtract. An aggregate above the bound overflows on an add and is
  // left non-zero by a subtract.
  typedef struct packed {
    logic               add;
    logic [QTY_W-1:0]   bound;
    logic [QTY_W-1:0]   addend;
    logic [PRICE_W-1:0] match_price;
    logic [PRICE_W-1:0] order_price;
  } vq_side_lane_t;

  typedef struct packed {
    vq_hdr_kind_e        kind;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
    logic                replace_first;
    logic                reject;
    logic                report;
    logic                symbol_read;
    logic [TIME_W-1:0]   time_ns;
  } vq_hdr_op_t;

  // search pipeline, after the group scan
  typedef struct packed {
    vq_side_kind_e                      kind;
    logic                               engine;
    logic [SYMBOL_W-1:0]                symbol;
    vq_side_e                           side;
    logic [PRICE_W-1:0]                 anchor;
    logic [PAGE_W-1:0]                  next_page;
    logic [GROUPS-1:0]                  upper_any;
    logic [GROUPS-1:0][GROUP_IDX_W-1:0] upper_msb;
    logic [GROUPS-1:0][GROUP_IDX_W-1:0] upper_lsb;
    logic [GROUPS-1:0]                  lower_any;
    logic [GROUPS-1:0][GROUP_IDX_W-1:0] lower_msb;
    logic [GROUPS-1:0][GROUP_IDX_W-1:0] lower_lsb;
    vq_best_t                           top;
    logic                               top_above;
    vq_best_t                           next_up;
    vq_best_t                           next_down;
    logic                               full;
  } vq_scan_t;

  // search pipeline, after the best price
  typedef struct packed {
    vq_side_kind_e       kind;
    logic                engine;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
    logic [PRICE_W-1:0]  anchor;
    vq_best_t            best;
    logic                occupied;
    logic [PRICE_W-1:0]  low;
    logic [PRICE_W-1:0]  high;
    vq_best_t            next_up;
    vq_best_t            next_down;
    logic                full;
  } vq_span_t;

  // search pipeline, target and the bounds of one step each way
  typedef struct packed {
    vq_side_kind_e       kind;
    logic                engine;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
    logic [PRICE_W-1:0]  anchor;
    logic                best_valid;
    logic [PRICE_W-1:0]  target;
    logic [PRICE_W:0]    anchor_plus;
    logic [PRICE_W:0]    anchor_minus;
    logic [PRICE_W:0]    up_occ;
    logic [PRICE_W:0]    up_far;
    logic                down_occ_valid;
    logic [PRICE_W-1:0]  down_occ;
    logic                down_far_valid;
    logic [PRICE_W-1:0]  down_far;
    logic [PRICE_W-1:0]  up_creep;
    logic                up_stuck;
    logic [PRICE_W-1:0]  down_creep;
    logic                down_stuck;
    logic [PRICE_W-1:0]  anchor_inc;
    logic [PRICE_W-1:0]  anchor_dec;
    logic                full;
  } vq_limit_t;

  // search pipeline, what bounds the step in the chosen direction
  typedef struct packed {
    logic                valid;
    logic                engine;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
    logic                need;
    logic                up;
    logic [PRICE_W-1:0]  anchor;
    logic [PRICE_W-1:0]  target;
    logic                leaves;
    logic                enters;
    logic [PRICE_W-1:0]  occ_bound;
    logic [PRICE_W-1:0]  far_bound;
    logic [PRICE_W-1:0]  creep;
    logic                stuck;
    logic [PRICE_W-1:0]  anchor_one;
    logic                full;
  } vq_reach_t;

  // re-centering plan handed to the engine
  typedef struct packed {
    logic                valid;
    logic                engine;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
    logic                need;
    logic                blocked;
    logic                up;
    logic [PRICE_W-1:0]  anchor;
    logic [PRICE_W-1:0]  anchor_multi;
    logic [PRICE_W-1:0]  anchor_one;
    logic [TICK_W-1:0]   tick_multi;
    logic [TICK_W-1:0]   tick_one;
  } vq_plan_t;

  typedef struct packed {
    logic                probe;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
    logic                stale;
    logic                up;
    logic [PRICE_W-1:0]  anchor;
    logic [PRICE_W-1:0]  anchor_multi;
    logic [PRICE_W-1:0]  anchor_one;
    logic [TICK_W-1:0]   tick_multi;
    logic [TICK_W-1:0]   tick_one;
  } vq_hold_t;

  // Wide sums are written as 8-bit pieces, each formed for both carries in and chosen
  // by the piece below. Synthesis otherwise builds them as ripple chains of full adders,
  // about 57 ps a bit at the slow corner, which no stage of this unit has room for.
  localparam int unsigned PIECE_W = 8;

  // {carry out, a + b + carry in}
  function automatic logic [32:0] add32(input logic [31:0] a, input logic [31:0] b,
                                        input logic carry_in);
    logic [32:0] result;
    logic carry;
    logic [PIECE_W:0] with0;
    logic [PIECE_W:0] with1;
    carry = carry_in;
    for (int k = 0; k < 32 / PIECE_W; k++) begin
      with0 = {1'b0, a[PIECE_W*k+:PIECE_W]} + {1'b0, b[PIECE_W*k+:PIECE_W]};
      with1 = {1'b0, a[PIECE_W*k+:PIECE_W]} + {1'b0, b[PIECE_W*k+:PIECE_W]} + (PIECE_W + 1)'(1);
      result[PIECE_W*k+:PIECE_W] = carry ? with1[PIECE_W-1:0] : with0[PIECE_W-1:0];
      carry = carry ? with1[PIECE_W] : with0[PIECE_W];
    end
    result[32] = carry;
    return result;
  endfunction

  // {borrow, a - b}, the same as a 33-bit difference of the zero-extended words
  function automatic logic [32:0] sub32(input logic [31:0] a, input logic [31:0] b);
    logic [32:0] sum;
    sum = add32(a, ~b, 1'b1);
    return {~sum[32], sum[31:0]};
  endfunction

  // {borrow, a - b} on 64 bits, the upper half formed for both borrows of the lower
  function automatic logic [64:0] sub64(input logic [63:0] a, input logic [63:0] b);
    logic [32:0] low;
    logic [32:0] high0;
    logic [32:0] high1;
    low   = add32(a[31:0], ~b[31:0], 1'b1);
    high0 = add32(a[63:32], ~b[63:32], 1'b0);
    high1 = add32(a[63:32], ~b[63:32], 1'b1);
    return low[32] ? {~high1[32], high1[31:0], low[31:0]} : {~high0[32], high0[31:0], low[31:0]};
  endfunction

  // a > b, from 8-bit pieces combined from the top
  function automatic logic gt32(input logic [31:0] a, input logic [31:0] b);
    logic greater;
    greater = 1'b0;
    for (int k = 0; k < 32 / PIECE_W; k++) begin
      logic [PIECE_W-1:0] piece_a;
      logic [PIECE_W-1:0] piece_b;
      piece_a = a[PIECE_W*k+:PIECE_W];
      piece_b = b[PIECE_W*k+:PIECE_W];
      greater = (piece_a > piece_b) || ((piece_a == piece_b) && greater);
    end
    return greater;
  endfunction

  function automatic logic row_hit(input vq_side_tag_t tag, input logic [SYMBOL_W-1:0] symbol,
                                   input vq_side_e side);
    return (tag.kind != SOP_NONE) && (tag.symbol == symbol) &&
        ((tag.kind == SOP_CLEAR) || (tag.side == side));
  endfunction

  function automatic logic has_level(input vq_side_kind_e kind);
    return (kind == SOP_ADD) || (kind == SOP_SUB) || (kind == SOP_STEP) || (kind == SOP_LEVEL_READ);
  endfunction

endpackage
