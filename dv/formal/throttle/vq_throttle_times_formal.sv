// the scaled sums of the new times against the product
module vq_throttle_times_formal
  import vq_pkg::*, vq_throttle_pkg::*;
(
    input logic              clk_i,
    input logic [TIME_W-1:0] time_i,
    input logic [  US_W-1:0] end_us_i,
    input logic [  US_W-1:0] hold_us_i
);

  localparam int unsigned LATENCY = STAGE_DATA - STAGE_IN;

  logic       rst_n;
  logic [2:0] count_q = '0;

  always_ff @(posedge clk_i) begin
    if (count_q != 3'd7) begin
      count_q <= count_q + 3'd1;
    end
  end

  assign rst_n = count_q != '0;

  logic [TIME_W-1:0] time_out;
  logic [TIME_W-1:0] end_out;
  logic [TIME_W-1:0] hold_out;

  vq_throttle_times u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .time_i   (time_i),
      .end_us_i (end_us_i),
      .hold_us_i(hold_us_i),
      .time_o   (time_out),
      .end_o    (end_out),
      .hold_o   (hold_out)
  );

  logic [TIME_W-1:0] time_q[1:LATENCY];
  logic [TIME_W-1:0] end_q [1:LATENCY];
  logic [TIME_W-1:0] hold_q[1:LATENCY];

  always_ff @(posedge clk_i) begin
    time_q[1] <= time_i;
    end_q[1]  <= time_i + TIME_W'(end_us_i) * TIME_W'(1000);
    hold_q[1] <= time_i + TIME_W'(hold_us_i) * TIME_W'(1000);
    for (int k = 2; k <= LATENCY; k++) begin
      time_q[k] <= time_q[k-1];
      end_q[k]  <= end_q[k-1];
      hold_q[k] <= hold_q[k-1];
    end
  end

  // the scaled figures two cycles in, as a step towards the sums
  logic [US_W-1:0] end_us_q [1:2];
  logic [US_W-1:0] hold_us_q[1:2];

  always_ff @(posedge clk_i) begin
    end_us_q[1]  <= end_us_i;
    hold_us_q[1] <= hold_us_i;
    end_us_q[2]  <= end_us_q[1];
    hold_us_q[2] <= hold_us_q[1];
  end

  logic scale_ok;

  assign scale_ok = count_q < 3'd2 ||
      (u_dut.g_lane[0].ns_q == NS_W'(end_us_q[2]) * NS_W'(1000) &&
       u_dut.g_lane[1].ns_q == NS_W'(hold_us_q[2]) * NS_W'(1000));

  ap_scale :
  assert property (@(posedge clk_i) scale_ok);

  logic sums_ok;

  assign sums_ok = count_q < 3'(LATENCY) ||
      (time_out == time_q[LATENCY] && end_out == end_q[LATENCY] && hold_out == hold_q[LATENCY]);

  ap_sums :
  assert property (@(posedge clk_i) sums_ok);

endmodule
