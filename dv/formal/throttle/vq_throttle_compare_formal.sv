// the controller's compare trees against word-level compares
module vq_throttle_compare_formal
  import vq_pkg::*, vq_throttle_pkg::*;
(
    input logic                          clk_i,
    input logic [TIME_W-1:0]             time_i,
    input logic [TIME_W-1:0]             end_i,
    input logic [     FWD:1][TIME_W-1:0] end_ahead_i,
    input logic [     FWD:1][TIME_W-1:0] hold_ahead_i,
    input logic [TIME_W-1:0]             ram_end_i,
    input logic [TIME_W-1:0]             ram_hold_i
);

  logic       rst_n;
  logic [1:0] count_q = '0;

  always_ff @(posedge clk_i) begin
    if (count_q != 2'd3) begin
      count_q <= count_q + 2'd1;
    end
  end

  assign rst_n = count_q != '0;

  vq_thr_tag_t end_reached;
  vq_thr_tag_t hold_reached;
  vq_thr_tag_t end_below;

  vq_throttle_compare u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .time_i        (time_i),
      .end_i         (end_i),
      .end_ahead_i   (end_ahead_i),
      .hold_ahead_i  (hold_ahead_i),
      .ram_end_i     (ram_end_i),
      .ram_hold_i    (ram_hold_i),
      .end_reached_o (end_reached),
      .hold_reached_o(hold_reached),
      .end_below_o   (end_below)
  );

  vq_thr_tag_t end_reached_q [1:2];
  vq_thr_tag_t hold_reached_q[1:2];
  vq_thr_tag_t end_below_q   [1:2];

  always_ff @(posedge clk_i) begin
    end_reached_q[1] <= '0;
    hold_reached_q[1] <= '0;
    end_below_q[1] <= '0;
    for (int d = 1; d <= FWD; d++) begin
      end_reached_q[1][d]  <= end_ahead_i[d] <= time_i;
      hold_reached_q[1][d] <= hold_ahead_i[d] <= time_i;
      end_below_q[1][d]    <= end_ahead_i[d] < end_i;
    end
    end_reached_q[1][TAG_RAM] <= ram_end_i <= time_i;
    hold_reached_q[1][TAG_RAM] <= ram_hold_i <= time_i;
    end_below_q[1][TAG_RAM] <= ram_end_i < end_i;
    end_reached_q[2] <= end_reached_q[1];
    hold_reached_q[2] <= hold_reached_q[1];
    end_below_q[2] <= end_below_q[1];
  end

  logic compare_ok;

  assign compare_ok = count_q < 2'd2 || (end_reached == end_reached_q[2] &&
      hold_reached == hold_reached_q[2] && end_below == end_below_q[2]);

  ap_compare :
  assert property (@(posedge clk_i) compare_ok);

endmodule
