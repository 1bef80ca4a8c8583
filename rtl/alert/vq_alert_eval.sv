`include "vq_assert.svh"

module vq_alert_eval
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  vq_cfg_t                          cfg_i,
    input  logic                             valid_i,
    input  vq_pd_counts_t                    counts_i,
    input  logic          [     TOTAL_W-1:0] pair_estimate_i,
    output logic          [RATE_CLASSES-1:0] on_o,
    output logic          [RATE_CLASSES-1:0] off_o
);

  localparam int unsigned COUNT_DIGITS = TOTAL_W / DIGIT_W;
  localparam int unsigned FACTOR_DIGITS = 16 / DIGIT_W;
  localparam int unsigned ROW_W = 16 + DIGIT_W;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned PRODUCT_W = TOTAL_W + 16;

  // cross products; a ratio test is lhs > rhs, and the on and off tests of a
  // class share their lhs
  typedef enum logic [2:0] {
    PRODUCT_CANCEL     = 3'd0,
    PRODUCT_ORDER      = 3'd1,
    PRODUCT_CANCEL_ON  = 3'd2,
    PRODUCT_CANCEL_OFF = 3'd3,
    PRODUCT_ORDER_ON   = 3'd4,
    PRODUCT_ORDER_OFF  = 3'd5
  } product_e;

  localparam int unsigned PRODUCTS = 6;

  // threshold tests, each value > limit
  typedef enum logic [2:0] {
    PLAIN_RATE_ON      = 3'd0,
    PLAIN_RATE_OFF     = 3'd1,
    PLAIN_FLEETING_ON  = 3'd2,
    PLAIN_FLEETING_OFF = 3'd3,
    PLAIN_PAIR_ON      = 3'd4,
    PLAIN_PAIR_OFF     = 3'd5,
    PLAIN_CANCEL_BELOW = 3'd6,
    PLAIN_ORDER_BELOW  = 3'd7
  } plain_e;

  localparam int unsigned PLAINS = 8;

  typedef struct packed {
    logic [TOTAL_W-1:0]              count;
    logic [COUNT_DIGITS/2-1:0][15:0] factor;
  } operand_t;

  typedef struct packed {
    logic [TOTAL_W-1:0] value;
    logic [TOTAL_W-1:0] limit;
  } plain_t;

  logic [TOTAL_W-1:0] cancels;
  logic [TOTAL_W-1:0] adds;
  logic [TOTAL_W-1:0] executions;

  assign cancels = counts_i[LANE_CANCELS];
  assign adds = counts_i[LANE_ADDS];
  assign executions = counts_i[LANE_EXECUTIONS];

  // stage 1: operands, one copy per product and half of the count, so that
  // every register bit drives two multipliers at most
  operand_t [PRODUCTS-1:0] operand;
  plain_t   [  PLAINS-1:0] plain;

  always_comb begin
    operand[PRODUCT_CANCEL] = '{count: cancels, factor: {2{cfg_i.cancel_den}}};
    operand[PRODUCT_ORDER] = '{count: adds, factor: {2{cfg_i.order_den}}};
    operand[PRODUCT_CANCEL_ON] = '{count: executions, factor: {2{cfg_i.cancel_on_num}}};
    operand[PRODUCT_CANCEL_OFF] = '{count: executions, factor: {2{cfg_i.cancel_off_num}}};
    operand[PRODUCT_ORDER_ON] = '{count: executions, factor: {2{cfg_i.order_on_num}}};
    operand[PRODUCT_ORDER_OFF] = '{count: executions, factor: {2{cfg_i.order_off_num}}};
    plain[PLAIN_RATE_ON] = '{value: counts_i[LANE_MESSAGES], limit: cfg_i.rate_on};
    plain[PLAIN_RATE_OFF] = '{value: counts_i[LANE_MESSAGES], limit: cfg_i.rate_off};
    plain[PLAIN_FLEETING_ON] = '{value: counts_i[LANE_FLEETING], limit: cfg_i.fleeting_on};
    plain[PLAIN_FLEETING_OFF] = '{value: counts_i[LANE_FLEETING], limit: cfg_i.fleeting_off};
    plain[PLAIN_PAIR_ON] = '{value: pair_estimate_i, limit: cfg_i.pair_on};
    plain[PLAIN_PAIR_OFF] = '{value: pair_estimate_i, limit: cfg_i.pair_off};
    plain[PLAIN_CANCEL_BELOW] = '{value: cfg_i.cancel_min, limit: cancels};
    plain[PLAIN_ORDER_BELOW] = '{value: cfg_i.order_min, limit: adds};
  end

  // The copies are kept apart, because synthesis merges equal registers.
  (* keep *)
  operand_t [PRODUCTS-1:0] operand_q;
  plain_t   [  PLAINS-1:0] plain_q;

  always_ff @(posedge clk_i) begin
    operand_q <= operand;
    plain_q   <= plain;
  end

  // stage 2: 8 x 8 digit products and the threshold tests
  logic [PRODUCTS-1:0][COUNT_DIGITS-1:0][FACTOR_DIGITS-1:0][2*DIGIT_W-1:0] digit_q;
  logic [PLAINS-1:0] plain_greater_q[3:STAGE_DECIDE-1];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PRODUCTS; p++) begin
      for (int i = 0; i < COUNT_DIGITS; i++) begin
        for (int j = 0; j < FACTOR_DIGITS; j++) begin
          digit_q[p][i][j] <= digit_product(operand_q[p].count[i*DIGIT_W+:DIGIT_W],
                                            operand_q[p].factor[i/2][j*DIGIT_W+:DIGIT_W]);
        end
      end
    end
    for (int t = 0; t < PLAINS; t++) begin
      plain_greater_q[3][t] <= plain_q[t].value > plain_q[t].limit;
    end
    for (int k = 4; k <= STAGE_DECIDE - 1; k++) begin
      plain_greater_q[k] <= plain_greater_q[k-1];
    end
  end

  // stage 3: each count digit times the whole factor
  logic [PRODUCTS-1:0][COUNT_DIGITS-1:0][ROW_W-1:0] row_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PRODUCTS; p++) begin
      for (int i = 0; i < COUNT_DIGITS; i++) begin
        row_q[p][i] <= {
          digit_q[p][i][1] + 16'(digit_q[p][i][0][2*DIGIT_W-1:DIGIT_W]),
          digit_q[p][i][0][DIGIT_W-1:0]
        };
      end
    end
  end

  // stage 4: each half of the count times the factor
  logic [PRODUCTS-1:0][1:0][HALF_W-1:0] half_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PRODUCTS; p++) begin
      for (int k = 0; k < 2; k++) begin
        half_q[p][k] <= {
          row_q[p][2*k+1] + ROW_W'(row_q[p][2*k][ROW_W-1:DIGIT_W]), row_q[p][2*k][DIGIT_W-1:0]
        };
      end
    end
  end

  // stage 5: the low 32 bits of each product and the carry into its upper
  // 16, and for each ratio test the difference of the two upper halves before
  // those carries. A product then never needs a carry chain over 32 bits.
  localparam int unsigned LOW_W = PRODUCT_W - 16;
  localparam int unsigned HIGH_W = PRODUCT_W - LOW_W;

  typedef enum logic [1:0] {
    TEST_CANCEL_ON  = 2'd0,
    TEST_CANCEL_OFF = 2'd1,
    TEST_ORDER_ON   = 2'd2,
    TEST_ORDER_OFF  = 2'd3
  } test_e;

  localparam int unsigned TESTS = 4;

  // count side and threshold side of each test
  function automatic product_e test_left(input int unsigned test);
    return (test < 2) ? PRODUCT_CANCEL : PRODUCT_ORDER;
  endfunction

  function automatic product_e test_right(input int unsigned test);
    return product_e'(test + 2);
  endfunction

  // the upper difference d against 1, 0 and -1
  typedef struct packed {
    logic above_one;
    logic one;
    logic zero;
    logic minus_one;
    logic above_minus_one;
  } high_t;

  logic  [PRODUCTS-1:0][LOW_W-16:0] middle;
  logic  [   TESTS-1:0][  HIGH_W:0] high_diff;
  high_t [   TESTS-1:0]             high;

  logic  [PRODUCTS-1:0][ LOW_W-1:0] low_q;
  logic  [PRODUCTS-1:0]             carry_q;
  high_t [   TESTS-1:0]             high_q;

  always_comb begin
    for (int p = 0; p < PRODUCTS; p++) begin
      middle[p] = {1'b0, half_q[p][1][15:0]} + {1'b0, half_q[p][0][HALF_W-1:16]};
    end
    for (int t = 0; t < TESTS; t++) begin
      high_diff[t] = {1'b0, half_q[test_left(t)][1][HALF_W-1:16]} -
          {1'b0, half_q[test_right(t)][1][HALF_W-1:16]};
      high[t].above_one = !high_diff[t][HIGH_W] && (high_diff[t] > (HIGH_W + 1)'(1));
      high[t].one = high_diff[t] == (HIGH_W + 1)'(1);
      high[t].zero = high_diff[t] == '0;
      high[t].minus_one = high_diff[t] == '1;
      high[t].above_minus_one = !high_diff[t][HIGH_W];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < PRODUCTS; p++) begin
      low_q[p]   <= {middle[p][LOW_W-16-1:0], half_q[p][0][15:0]};
      carry_q[p] <= middle[p][LOW_W-16];
    end
    high_q <= high;
  end

  // stage 6: ratio compares and class tests. With carries a and b into the
  // upper halves, the left product's upper half exceeds the right one's when
  // d > b - a, and equals it when d == b - a.
  logic [       TESTS-1:0] greater;
  logic                    cancel_on;
  logic                    cancel_off;
  logic                    order_on;
  logic                    order_off;
  logic                    cancel_enough;
  logic                    order_enough;
  logic [      PLAINS-1:0] plain_greater;
  logic [RATE_CLASSES-1:0] on_d;
  logic [RATE_CLASSES-1:0] off_d;

  assign plain_greater = plain_greater_q[STAGE_DECIDE-1];

  always_comb begin
    for (int t = 0; t < TESTS; t++) begin
      logic left_carry;
      logic right_carry;
      logic high_above;
      logic high_equal;
      left_carry  = carry_q[test_left(t)];
      right_carry = carry_q[test_right(t)];
      unique case ({
        left_carry, right_carry
      })
        2'b10: begin
          high_above = high_q[t].above_minus_one;
          high_equal = high_q[t].minus_one;
        end
        2'b01: begin
          high_above = high_q[t].above_one;
          high_equal = high_q[t].one;
        end
        default: begin
          high_above = high_q[t].above_minus_one && !high_q[t].zero;
          high_equal = high_q[t].zero;
        end
      endcase
      greater[t] = high_above || (high_equal && (low_q[test_left(t)] > low_q[test_right(t)]));
    end
    cancel_on = greater[TEST_CANCEL_ON];
    cancel_off = greater[TEST_CANCEL_OFF];
    order_on = greater[TEST_ORDER_ON];
    order_off = greater[TEST_ORDER_OFF];
    cancel_enough = !plain_greater[PLAIN_CANCEL_BELOW];
    order_enough = !plain_greater[PLAIN_ORDER_BELOW];
    on_d = '0;
    off_d = '0;
    on_d[CLASS_RATE] = plain_greater[PLAIN_RATE_ON];
    off_d[CLASS_RATE] = !plain_greater[PLAIN_RATE_OFF];
    on_d[CLASS_CANCEL] = cancel_on && cancel_enough;
    off_d[CLASS_CANCEL] = !(cancel_off && cancel_enough);
    on_d[CLASS_ORDER] = order_on && order_enough;
    off_d[CLASS_ORDER] = !(order_off && order_enough);
    on_d[CLASS_FLEETING] = plain_greater[PLAIN_FLEETING_ON];
    off_d[CLASS_FLEETING] = !plain_greater[PLAIN_FLEETING_OFF];
    on_d[CLASS_PAIR] = plain_greater[PLAIN_PAIR_ON];
    off_d[CLASS_PAIR] = !plain_greater[PLAIN_PAIR_OFF];
  end

  always_ff @(posedge clk_i) begin
    on_o  <= on_d;
    off_o <= off_d;
  end

  `VQ_ASSERT_KNOWN(a_eval_counts_known, clk_i, rst_ni, valid_i ? {counts_i, pair_estimate_i} : '0)
  `VQ_ASSERT_KNOWN(a_eval_config_known, clk_i, rst_ni, valid_i ? cfg_i : '0)

endmodule
