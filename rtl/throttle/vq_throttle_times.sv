`include "vq_assert.svh"

// t + 1000 x for the new end and hold-off of a slot
module vq_throttle_times
  import vq_pkg::*;
  import vq_throttle_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    // stage 1
    input  logic [TIME_W-1:0] time_i,
    input  logic [  US_W-1:0] end_us_i,
    input  logic [  US_W-1:0] hold_us_i,
    // stage 5
    output logic [TIME_W-1:0] time_o,
    output logic [TIME_W-1:0] end_o,
    output logic [TIME_W-1:0] hold_o
);

  localparam int unsigned LANES = 2;
  localparam int unsigned X24_W = US_W + 4;

  logic [TIME_W-1:0] time_q[STAGE_SCALE:STAGE_DATA];

  always_ff @(posedge clk_i) begin
    time_q[STAGE_SCALE] <= time_i;
    for (int k = STAGE_SCALE + 1; k <= STAGE_DATA; k++) begin
      time_q[k] <= time_q[k-1];
    end
  end

  assign time_o = time_q[STAGE_DATA];

  logic [LANES-1:0][  US_W-1:0] us;
  logic [LANES-1:0][TIME_W-1:0] sum;

  assign us = {hold_us_i, end_us_i};

  // the carries out of 24 x, 1000 x and the high half are zero or dropped
  // verilator lint_off PINCONNECTEMPTY
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // stage 1: 24 x
    logic [X24_W-1:0] x24;
    logic [ US_W-1:0] us_q;
    logic [X24_W-1:0] x24_q;

    vq_prefix_adder #(
        .WIDTH(X24_W)
    ) u_x24 (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .left_i ({us[lane], 4'b0}),
        .right_i({1'b0, us[lane], 3'b0}),
        .carry_i(1'b0),
        .sum_o  (x24),
        .carry_o()
    );

    always_ff @(posedge clk_i) begin
      us_q  <= us[lane];
      x24_q <= x24;
    end

    // stage 2: 1000 x = 1024 x - 24 x
    logic [NS_W-1:0] ns;
    logic [NS_W-1:0] ns_q;

    vq_prefix_adder #(
        .WIDTH(NS_W)
    ) u_ns (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .left_i ({us_q, 10'b0}),
        .right_i(~NS_W'(x24_q)),
        .carry_i(1'b1),
        .sum_o  (ns),
        .carry_o()
    );

    always_ff @(posedge clk_i) begin
      ns_q <= ns;
    end

    // stage 3: low half of t + ns
    logic [HALF_W-1:0] low;
    logic low_carry;
    logic [HALF_W-1:0] low_q[STAGE_HIGH:STAGE_HIGH];
    logic low_carry_q;
    logic [NS_W-HALF_W-1:0] ns_high_q;

    vq_prefix_adder #(
        .WIDTH(HALF_W)
    ) u_low (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .left_i (time_q[STAGE_READ][HALF_W-1:0]),
        .right_i(ns_q[HALF_W-1:0]),
        .carry_i(1'b0),
        .sum_o  (low),
        .carry_o(low_carry)
    );

    always_ff @(posedge clk_i) begin
      low_q[STAGE_HIGH] <= low;
      low_carry_q <= low_carry;
      ns_high_q <= ns_q[NS_W-1:HALF_W];
    end

    // stage 4: high half. A time never wraps, so the carry out is dropped.
    logic [HALF_W-1:0] high;
    logic [TIME_W-1:0] sum_q;

    vq_prefix_adder #(
        .WIDTH(HALF_W)
    ) u_high (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .left_i (time_q[STAGE_HIGH][TIME_W-1:HALF_W]),
        .right_i(HALF_W'(ns_high_q)),
        .carry_i(low_carry_q),
        .sum_o  (high),
        .carry_o()
    );

    always_ff @(posedge clk_i) begin
      sum_q <= {high, low_q[STAGE_HIGH]};
    end

    assign sum[lane] = sum_q;
  end
  // verilator lint_on PINCONNECTEMPTY

  assign end_o  = sum[0];
  assign hold_o = sum[1];

`ifndef SYNTHESIS
  logic [TIME_W-1:0] time_in_q[STAGE_SCALE:STAGE_DATA];
  logic [LANES-1:0][US_W-1:0] us_in_q[STAGE_SCALE:STAGE_DATA];
  logic [STAGE_DATA-STAGE_SCALE:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[STAGE_DATA-STAGE_SCALE-1:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    time_in_q[STAGE_SCALE] <= time_i;
    us_in_q[STAGE_SCALE]   <= us;
    for (int k = STAGE_SCALE + 1; k <= STAGE_DATA; k++) begin
      time_in_q[k] <= time_in_q[k-1];
      us_in_q[k]   <= us_in_q[k-1];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    logic known;

    assign known = live_q[STAGE_DATA-STAGE_SCALE] && !$isunknown(
        {time_in_q[STAGE_DATA], us_in_q[STAGE_DATA][lane]}
    );

    `VQ_ASSERT(a_times_sum, clk_i, rst_ni,
               !known || sum[lane] == time_in_q[STAGE_DATA] +
               TIME_W'(us_in_q[STAGE_DATA][lane]) * TIME_W'(1000))
  end
`endif

endmodule
