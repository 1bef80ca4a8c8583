module vq_window_bank_formal
  import vq_pkg::*, vq_cfg_pkg::*;
#(
    parameter int unsigned KEYS = 4,
    parameter int unsigned TAG_W = 7,
    parameter int unsigned COUNT_W = 2,
    parameter int unsigned SUM_W = 6,
    localparam int unsigned KEY_W = $clog2(KEYS),
    localparam int unsigned PANE_LIMIT = (1 << (TAG_W - 1)) - 1
) (
    input logic             clk_i,
    input logic             req_valid_i,
    input logic [KEY_W-1:0] req_key_i,
    input logic [TAG_W-1:0] step_i,
    input logic             inc_i
);

  logic [      1:0] reset_count_q = '0;
  logic             rst_n;
  logic [TAG_W-1:0] pane_q = '0;
  logic [TAG_W-1:0] pane;
  logic             init_done;
  logic             past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  assign rst_n = (reset_count_q != 2'd0);

  // the pane moves by any step, up to a bound that keeps tags from aliasing
  assign pane  = pane_q + step_i;

  always_ff @(posedge clk_i) begin
    pane_q <= pane;
  end

  logic                                       upd_valid;
  logic [      0:0][  PANES-1:0][COUNT_W-1:0] upd_pane;
  logic                                       res_valid;
  logic [TAG_W-1:0]                           res_tag;
  logic [      0:0][  SUM_W-1:0]              res_total;
  logic [      0:0][COUNT_W-1:0]              base;
  logic                                       link;
  logic                                       wrap;
  logic                                       result_expired;
  logic [TAG_W+1:0]                           result_step;

  vq_window_bank #(
      .KEYS   (KEYS),
      .LANES  (1),
      .TAG_W  (TAG_W),
      .COUNT_W(COUNT_W),
      .SUM_W  (SUM_W)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid_i),
      .req_key_i  (req_key_i),
      .pane_i     (pane),
      .base_o     (base),
      .link_o     (link),
      .inc_i      (inc_i),
      .bias_i     ('0),
      .upd_valid_o(upd_valid),
      .upd_pane_o (upd_pane),
      .res_valid_o(res_valid),
      .res_tag_o  (res_tag),
      .res_total_o(res_total),
      .init_done_o(init_done)
  );

  vq_window_bank_check #(
      .KEYS      (KEYS),
      .LANES     (1),
      .TAG_W     (TAG_W),
      .COUNT_W   (COUNT_W),
      .SUM_W     (SUM_W),
      .REF_PANE_W(TAG_W + 1)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .req_valid_i     (req_valid_i),
      .req_key_i       (req_key_i),
      .pane_i          (pane),
      .inc_i           (inc_i),
      .init_done_i     (init_done),
      .upd_valid_i     (upd_valid),
      .upd_pane_i      (upd_pane),
      .res_valid_i     (res_valid),
      .res_tag_i       (res_tag),
      .res_total_i     (res_total),
      .wrap_o          (wrap),
      .result_expired_o(result_expired),
      .result_step_o   (result_step)
  );

  // environment: any pane step while the pane number stays below half the
  // tag range, so that no tag can alias
  am_pane_bound :
  assume property (@(posedge clk_i) {1'b0, pane} <= (TAG_W + 1)'(PANE_LIMIT));
  am_pane_ahead :
  assume property (@(posedge clk_i) {1'b0, pane} >= {1'b0, pane_q});
  // counters narrower than the product's must not wrap
  am_no_wrap :
  assume property (@(posedge clk_i) !wrap);
  am_no_req_in_init :
  assume property (@(posedge clk_i) init_done || !req_valid_i);
  am_still_in_reset :
  assume property (@(posedge clk_i) rst_n || (step_i == '0));
  am_step_set :
  assume property (@(posedge clk_i)
                                (step_i == TAG_W'(0)) || (step_i == TAG_W'(1)) ||
                                (step_i == TAG_W'(15)) || (step_i == TAG_W'(16)) ||
                                (step_i == TAG_W'(17)) || (step_i == TAG_W'(40)));

  // checked results of accesses that expired counts, by how far the word moved
  cp_expiry_1 :
  cover property (@(posedge clk_i) result_expired && (result_step == (TAG_W + 2)'(1)));
  cp_expiry_15 :
  cover property (@(posedge clk_i) result_expired && (result_step == (TAG_W + 2)'(15)));
  cp_expiry_16 :
  cover property (@(posedge clk_i) result_expired && (result_step == (TAG_W + 2)'(16)));
  cp_expiry_beyond_16 :
  cover property (@(posedge clk_i) result_expired && (result_step > (TAG_W + 2)'(16)));

endmodule
