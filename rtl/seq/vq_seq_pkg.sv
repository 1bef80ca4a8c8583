package vq_seq_pkg;

  import vq_pkg::*;
  import vq_cfg_pkg::*;

  // session record
  typedef enum logic [1:0] {
    SESS_UNSYNC = 2'd0,
    SESS_IN_SEQ = 2'd1,
    SESS_GAP    = 2'd2
  } vq_sess_state_e;

  typedef struct packed {
    vq_sess_state_e state;
    logic [31:0]    expected;
  } vq_sess_rec_t;

  // data of a session resync, low bits of the command data
  typedef struct packed {
    logic        start;
    logic [31:0] number;
  } vq_resync_t;

  localparam int unsigned RESYNC_W = $bits(vq_resync_t);

  // pane arithmetic: multiples 0 to 2 x PANES - 2 of the pane width, and
  // pane ends one bit wider than a timestamp
  localparam int unsigned MULTS = 2 * PANES - 1;
  localparam int unsigned MULT_W = 32 + $clog2(MULTS);
  localparam int unsigned END_W = TIME_W + 1;
  localparam int unsigned STEP_W = $clog2(PANES + 1);
  localparam int unsigned LAST_STEP_W = $clog2(PANES);

  // a signed difference told apart as negative, at least 2^MULT_W, or its
  // low bits
  typedef struct packed {
    logic              neg;
    logic              big;
    logic [MULT_W-1:0] low;
  } vq_seq_diff_t;

  // sum or difference of two words as a carry select: every chunk is added
  // with and without a carry in, and the carries then only pick, so no carry
  // ripples through the whole word
  localparam int unsigned WORD_W = END_W + 1;
  localparam int unsigned CHUNK_W = 10;
  localparam int unsigned CHUNKS = (WORD_W + CHUNK_W - 1) / CHUNK_W;

  function automatic logic [WORD_W-1:0] carry_select(
      input logic [WORD_W-1:0] a, input logic [WORD_W-1:0] b, input logic subtract);
    logic [WORD_W-1:0] operand;
    logic [WORD_W-1:0] result;
    logic              carry;
    operand = subtract ? ~b : b;
    carry   = subtract;
    result  = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      logic        [CHUNK_W-1:0] a_chunk;
      logic        [CHUNK_W-1:0] b_chunk;
      logic        [  CHUNK_W:0] plain;
      logic        [  CHUNK_W:0] carried;
      int unsigned               width;
      width   = (WORD_W - c * CHUNK_W < CHUNK_W) ? WORD_W - c * CHUNK_W : CHUNK_W;
      a_chunk = '0;
      b_chunk = '0;
      for (int i = 0; i < CHUNK_W; i++) begin
        if (i < width) begin
          a_chunk[i] = a[c*CHUNK_W+i];
          b_chunk[i] = operand[c*CHUNK_W+i];
        end
      end
      plain   = {1'b0, a_chunk} + {1'b0, b_chunk};
      carried = {1'b0, a_chunk} + {1'b0, b_chunk} + 1'b1;
      for (int i = 0; i < CHUNK_W; i++) begin
        if (i < width) begin
          result[c*CHUNK_W+i] = carry ? carried[i] : plain[i];
        end
      end
      carry = carry ? carried[width] : plain[width];
    end
    return result;
  endfunction

  // a - b, both unsigned on END_W bits
  function automatic vq_seq_diff_t seq_diff(input logic [END_W-1:0] a, input logic [END_W-1:0] b);
    logic         [WORD_W-1:0] difference;
    vq_seq_diff_t              diff;
    difference = carry_select({1'b0, a}, {1'b0, b}, 1'b1);
    diff.neg   = difference[WORD_W-1];
    diff.big   = !difference[WORD_W-1] && difference[END_W-1:MULT_W] != '0;
    diff.low   = difference[MULT_W-1:0];
    return diff;
  endfunction

  // a difference at least a multiple
  function automatic logic diff_at_least(input vq_seq_diff_t diff, input logic [MULT_W-1:0] mult);
    return !diff.neg && (diff.big || diff.low >= mult);
  endfunction

  // a 32-bit sum in two 16-bit quarters, the upper one for both carries
  typedef struct packed {
    logic [16:0] lower;
    logic [16:0] upper;
    logic [16:0] upper_carry;
  } vq_split_sum_t;

  function automatic vq_split_sum_t split_add(input logic [31:0] a, input logic [31:0] b);
    vq_split_sum_t sum;
    sum.lower       = {1'b0, a[15:0]} + {1'b0, b[15:0]};
    sum.upper       = {1'b0, a[31:16]} + {1'b0, b[31:16]};
    sum.upper_carry = {1'b0, a[31:16]} + {1'b0, b[31:16]} + 17'd1;
    return sum;
  endfunction

  function automatic logic [32:0] split_join(input vq_split_sum_t sum);
    return {sum.lower[16] ? sum.upper_carry : sum.upper, sum.lower[15:0]};
  endfunction

endpackage
