module vq_alert_fifo_miter #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic write_i,
    input logic [WIDTH-1:0] data_i,
    input logic pop_i
);
  logic valid_gold, valid_gate;
  logic [WIDTH-1:0] head_gold, head_gate;
  logic [COUNT_W-1:0] count_gold, count_gate;

  vq_alert_fifo #(.T(logic [WIDTH-1:0]), .DEPTH(DEPTH)) u_gold (
      .clk_i(clk_i), .rst_ni(rst_ni), .write_i(write_i), .data_i(data_i), .pop_i(pop_i),
      .valid_o(valid_gold), .head_o(head_gold), .count_o(count_gold));

  vq_alert_fifo_gate #(.T(logic [WIDTH-1:0]), .DEPTH(DEPTH)) u_gate (
      .clk_i(clk_i), .rst_ni(rst_ni), .write_i(write_i), .data_i(data_i), .pop_i(pop_i),
      .valid_o(valid_gate), .head_o(head_gate), .count_o(count_gate));

  // the first step is in reset, and reset is free after it
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // pops a cycle apart at least, as records of four beats or more give them
  logic popped_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) popped_q <= 1'b0;
    else popped_q <= pop_i;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (!pop_i || count_gold != '0);
    assume (!write_i || pop_i || count_gold != COUNT_W'(DEPTH));
    assume (!pop_i || !popped_q);
  end

  always_comb begin
    if (!first_q) begin
      assert (valid_gold == valid_gate);
      assert (count_gold == count_gate);
      if (valid_gold) assert (head_gold == head_gate);
    end
  end
endmodule
