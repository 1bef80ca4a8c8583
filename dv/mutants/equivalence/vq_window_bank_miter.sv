module vq_window_bank_miter
  import vq_pkg::*, vq_cfg_pkg::*, vq_window_pkg::*;
#(
    parameter int unsigned KEYS = 4,
    parameter int unsigned LANES = 1,
    parameter bit QUALIFY = 1,
    parameter int unsigned TAG_W = 6,
    parameter int unsigned COUNT_W = 4,
    localparam int unsigned KEY_W = $clog2(KEYS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    input logic [KEY_W-1:0] req_key_i,
    input logic [TAG_W-1:0] pane_i,
    input logic [LANES-1:0] inc_i,
    input logic [TOTAL_W-1:0] bias_i
);
  logic [LANES-1:0][COUNT_W-1:0] base_gold, base_gate;
  logic link_gold, link_gate;
  logic upd_valid_gold, upd_valid_gate;
  logic [LANES-1:0][PANES-1:0][COUNT_W-1:0] upd_pane_gold, upd_pane_gate;
  logic res_valid_gold, res_valid_gate;
  logic [TAG_W-1:0] res_tag_gold, res_tag_gate;
  logic [LANES-1:0][TOTAL_W-1:0] res_total_gold, res_total_gate;
  logic init_done_gold, init_done_gate;

  vq_window_bank #(.KEYS(KEYS), .LANES(LANES), .TAG_W(TAG_W), .COUNT_W(COUNT_W)) u_gold (
      .clk_i(clk_i), .rst_ni(rst_ni), .req_valid_i(req_valid_i), .req_key_i(req_key_i),
      .pane_i(pane_i), .base_o(base_gold), .link_o(link_gold), .inc_i(inc_i), .bias_i(bias_i),
      .upd_valid_o(upd_valid_gold), .upd_pane_o(upd_pane_gold), .res_valid_o(res_valid_gold),
      .res_tag_o(res_tag_gold), .res_total_o(res_total_gold), .init_done_o(init_done_gold));

  vq_window_bank_gate #(.KEYS(KEYS), .LANES(LANES), .TAG_W(TAG_W), .COUNT_W(COUNT_W)) u_gate (
      .clk_i(clk_i), .rst_ni(rst_ni), .req_valid_i(req_valid_i), .req_key_i(req_key_i),
      .pane_i(pane_i), .base_o(base_gate), .link_o(link_gate), .inc_i(inc_i), .bias_i(bias_i),
      .upd_valid_o(upd_valid_gate), .upd_pane_o(upd_pane_gate), .res_valid_o(res_valid_gate),
      .res_tag_o(res_tag_gate), .res_total_o(res_total_gate), .init_done_o(init_done_gate));

  // an access is in cycle 3 of the pipeline
  logic [2:0] access_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) access_q <= '0;
    else access_q <= {access_q[1:0], req_valid_i};
  end

  // the first step is in reset, and reset is free after it
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    // the specification's rules for the user
    assume (!req_valid_i || init_done_gold);
    assume ((bias_i >> (COUNT_W + PANE_IDX_W)) == '0);
  end

  always_comb begin
    if (!first_q) begin
      assert (init_done_gold == init_done_gate);
      assert (upd_valid_gold == upd_valid_gate);
      assert (res_valid_gold == res_valid_gate);
      if (!QUALIFY || upd_valid_gold) assert (upd_pane_gold == upd_pane_gate);
      if (!QUALIFY || res_valid_gold) begin
        assert (res_tag_gold == res_tag_gate);
        assert (res_total_gold == res_total_gate);
      end
      if (!QUALIFY || access_q[2]) begin
        assert (base_gold == base_gate);
        assert (link_gold == link_gate);
      end
    end
  end
endmodule
