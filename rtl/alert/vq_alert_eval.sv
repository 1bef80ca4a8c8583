`include "vq_assert.svh"

module vq_alert_eval
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  vq_cfg_t                     cfg_i,
    input  logic                        valid_i,
    input  vq_pd_counts_t               counts_i,
    input  logic          [TOTAL_W-1:0] pair_estimate_i,
    output logic          [CLASSES-1:0] on_o,
    output logic          [CLASSES-1:0] off_o
);

  localparam int unsigned PRODUCT_W = TOTAL_W + 16;
  localparam int unsigned HALF_W = PRODUCT_W / 2;
  localparam int unsigned PARTIAL_W = 32;

  // ratio tests, each a pair of products compared as lhs > rhs
  typedef enum logic [1:0] {
    RATIO_CANCEL_ON  = 2'd0,
    RATIO_CANCEL_OFF = 2'd1,
    RATIO_ORDER_ON   = 2'd2,
    RATIO_ORDER_OFF  = 2'd3
  } ratio_e;

  localparam int unsigned RATIOS = 4;

  typedef struct packed {
    logic [PARTIAL_W-1:0] low;
    logic [PARTIAL_W-1:0] high;
  } partial_t;

  logic [TOTAL_W-1:0] messages;
  logic [TOTAL_W-1:0] adds;
  logic [TOTAL_W-1:0] cancels;
  logic [TOTAL_W-1:0] executions;
  logic [TOTAL_W-1:0] fleeting;

  assign messages = counts_i[LANE_MESSAGES];
  assign adds = counts_i[LANE_ADDS];
  assign cancels = counts_i[LANE_CANCELS];
  assign executions = counts_i[LANE_EXECUTIONS];
  assign fleeting = counts_i[LANE_FLEETING];

  // operands of the cross products
  logic [RATIOS-1:0][TOTAL_W-1:0] lhs_count;
  logic [RATIOS-1:0][15:0] lhs_factor;
  logic [RATIOS-1:0][15:0] rhs_factor;

  always_comb begin
    lhs_count[RATIO_CANCEL_ON] = cancels;
    lhs_count[RATIO_CANCEL_OFF] = cancels;
    lhs_count[RATIO_ORDER_ON] = adds;
    lhs_count[RATIO_ORDER_OFF] = adds;
    lhs_factor[RATIO_CANCEL_ON] = cfg_i.cancel_den;
    lhs_factor[RATIO_CANCEL_OFF] = cfg_i.cancel_den;
    lhs_factor[RATIO_ORDER_ON] = cfg_i.order_den;
    lhs_factor[RATIO_ORDER_OFF] = cfg_i.order_den;
    rhs_factor[RATIO_CANCEL_ON] = cfg_i.cancel_on_num;
    rhs_factor[RATIO_CANCEL_OFF] = cfg_i.cancel_off_num;
    rhs_factor[RATIO_ORDER_ON] = cfg_i.order_on_num;
    rhs_factor[RATIO_ORDER_OFF] = cfg_i.order_off_num;
  end

  // stage 1: 16 x 16 partial products and the plain compares
  partial_t [RATIOS-1:0] lhs_partial_q;
  partial_t [RATIOS-1:0] rhs_partial_q;
  logic rate_on_q;
  logic rate_off_q;
  logic fleeting_on_q;
  logic fleeting_off_q;
  logic pair_on_q;
  logic pair_off_q;
  logic cancel_min_q;
  logic order_min_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < RATIOS; r++) begin
      lhs_partial_q[r].low  <= lhs_count[r][15:0] * lhs_factor[r];
      lhs_partial_q[r].high <= lhs_count[r][31:16] * lhs_factor[r];
      rhs_partial_q[r].low  <= executions[15:0] * rhs_factor[r];
      rhs_partial_q[r].high <= executions[31:16] * rhs_factor[r];
    end
    rate_on_q <= messages > cfg_i.rate_on;
    rate_off_q <= messages <= cfg_i.rate_off;
    fleeting_on_q <= fleeting > cfg_i.fleeting_on;
    fleeting_off_q <= fleeting <= cfg_i.fleeting_off;
    pair_on_q <= pair_estimate_i > cfg_i.pair_on;
    pair_off_q <= pair_estimate_i <= cfg_i.pair_off;
    cancel_min_q <= cancels >= cfg_i.cancel_min;
    order_min_q <= adds >= cfg_i.order_min;
  end

  // stage 2: products, upper bits summed
  logic [RATIOS-1:0][PRODUCT_W-1:0] lhs_product_q;
  logic [RATIOS-1:0][PRODUCT_W-1:0] rhs_product_q;
  logic [2:0] plain_on_q;
  logic [2:0] plain_off_q;
  logic [1:0] min_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < RATIOS; r++) begin
      lhs_product_q[r] <= {
        lhs_partial_q[r].high + 32'(lhs_partial_q[r].low[31:16]), lhs_partial_q[r].low[15:0]
      };
      rhs_product_q[r] <= {
        rhs_partial_q[r].high + 32'(rhs_partial_q[r].low[31:16]), rhs_partial_q[r].low[15:0]
      };
    end
    plain_on_q <= {pair_on_q, fleeting_on_q, rate_on_q};
    plain_off_q <= {pair_off_q, fleeting_off_q, rate_off_q};
    min_q <= {order_min_q, cancel_min_q};
  end

  // stage 3: halves compared
  logic [RATIOS-1:0] high_greater_q;
  logic [RATIOS-1:0] high_equal_q;
  logic [RATIOS-1:0] low_greater_q;
  logic [2:0] plain_on_3_q;
  logic [2:0] plain_off_3_q;
  logic [1:0] min_3_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < RATIOS; r++) begin
      high_greater_q[r] <= lhs_product_q[r][PRODUCT_W-1:HALF_W] >
          rhs_product_q[r][PRODUCT_W-1:HALF_W];
      high_equal_q[r] <= lhs_product_q[r][PRODUCT_W-1:HALF_W] ==
          rhs_product_q[r][PRODUCT_W-1:HALF_W];
      low_greater_q[r] <= lhs_product_q[r][HALF_W-1:0] > rhs_product_q[r][HALF_W-1:0];
    end
    plain_on_3_q <= plain_on_q;
    plain_off_3_q <= plain_off_q;
    min_3_q <= min_q;
  end

  // stage 4: class tests
  logic [ RATIOS-1:0] ratio_greater;
  logic [CLASSES-1:0] on_d;
  logic [CLASSES-1:0] off_d;

  always_comb begin
    for (int r = 0; r < RATIOS; r++) begin
      ratio_greater[r] = high_greater_q[r] | (high_equal_q[r] & low_greater_q[r]);
    end
    on_d = '0;
    off_d = '0;
    on_d[CLASS_RATE] = plain_on_3_q[0];
    off_d[CLASS_RATE] = plain_off_3_q[0];
    on_d[CLASS_CANCEL] = ratio_greater[RATIO_CANCEL_ON] & min_3_q[0];
    off_d[CLASS_CANCEL] = !(ratio_greater[RATIO_CANCEL_OFF] & min_3_q[0]);
    on_d[CLASS_ORDER] = ratio_greater[RATIO_ORDER_ON] & min_3_q[1];
    off_d[CLASS_ORDER] = !(ratio_greater[RATIO_ORDER_OFF] & min_3_q[1]);
    on_d[CLASS_FLEETING] = plain_on_3_q[1];
    off_d[CLASS_FLEETING] = plain_off_3_q[1];
    on_d[CLASS_PAIR] = plain_on_3_q[2];
    off_d[CLASS_PAIR] = plain_off_3_q[2];
  end

  always_ff @(posedge clk_i) begin
    on_o  <= on_d;
    off_o <= off_d;
  end

  `VQ_ASSERT_KNOWN(a_eval_counts_known, clk_i, rst_ni, valid_i ? {counts_i, pair_estimate_i} : '0)
  `VQ_ASSERT_KNOWN(a_eval_config_known, clk_i, rst_ni, valid_i ? cfg_i : '0)

endmodule
