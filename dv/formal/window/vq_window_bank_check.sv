module vq_window_bank_check
  import vq_pkg::*, vq_cfg_pkg::*;
#(
    parameter int unsigned KEYS = 4,
    parameter int unsigned LANES = 1,
    parameter int unsigned TAG_W = PANE_TAG_W,
    parameter int unsigned COUNT_W = PANE_COUNT_W,
    parameter int unsigned SUM_W = TOTAL_W,
    parameter int unsigned REF_PANE_W = 32,
    localparam int unsigned KEY_W = $clog2(KEYS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             req_valid_i,
    input logic [KEY_W-1:0] req_key_i,
    input logic [TAG_W-1:0] pane_i,
    input logic [LANES-1:0] inc_i,
    input logic             init_done_i,

    input logic                                     upd_valid_i,
    input logic [LANES-1:0][PANES-1:0][COUNT_W-1:0] upd_pane_i,
    input logic                                     res_valid_i,
    input logic [TAG_W-1:0]                         res_tag_i,
    input logic [LANES-1:0][SUM_W-1:0]              res_total_i,

    output logic                wrap_o,
    output logic                result_expired_o,
    output logic [REF_PANE_W:0] result_step_o
);

  localparam int unsigned DELAY = 4;

  typedef logic [LANES-1:0][PANES-1:0][COUNT_W-1:0] panes_t;
  typedef logic [LANES-1:0][SUM_W-1:0] totals_t;

  // pane numbers are widened to REF_PANE_W bits, so that a tag that aliases
  // in the bank shows up as a mismatch
  logic [     TAG_W-1:0] last_pane_q;
  logic [REF_PANE_W-1:0] wide_pane_q;
  logic [REF_PANE_W-1:0] wide_pane;

  assign wide_pane = wide_pane_q + REF_PANE_W'(TAG_W'(pane_i - last_pane_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pane_q <= '0;
      wide_pane_q <= '0;
    end else begin
      last_pane_q <= pane_i;
      wide_pane_q <= wide_pane;
    end
  end

  // requests, delayed to the cycle that carries their increments; the
  // reference applies them in order there
  logic [DELAY-1:0]                 line_valid_q;
  logic [DELAY-1:0][     KEY_W-1:0] line_key_q;
  logic [DELAY-1:0][REF_PANE_W-1:0] line_pane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_key_q   <= '0;
      line_pane_q  <= '0;
    end else begin
      line_valid_q <= {line_valid_q[DELAY-2:0], req_valid_i && init_done_i};
      line_key_q   <= {line_key_q[DELAY-2:0], req_key_i};
      line_pane_q  <= {line_pane_q[DELAY-2:0], wide_pane};
    end
  end

  logic                  apply_valid;
  logic [     KEY_W-1:0] apply_key;
  logic [REF_PANE_W-1:0] apply_pane;

  assign apply_valid = line_valid_q[DELAY-1];
  assign apply_key   = line_key_q[DELAY-1];
  assign apply_pane  = line_pane_q[DELAY-1];

  // reference words
  logic    [REF_PANE_W-1:0] ref_tag_q  [KEYS];
  panes_t                   ref_pane_q [KEYS];

  logic    [  REF_PANE_W:0] step;
  logic                     expired;
  logic    [PANE_IDX_W-1:0] age;
  panes_t                   next_pane;
  totals_t                  next_total;

  // slot j holds pane tag - age, where age is (tag - j) mod PANES, and that
  // pane has left the window once step + age reaches PANES
  always_comb begin
    step = {1'b0, apply_pane - ref_tag_q[apply_key]};
    expired = 1'b0;
    next_pane = ref_pane_q[apply_key];
    for (int j = 0; j < PANES; j++) begin
      age = PANE_IDX_W'(ref_tag_q[apply_key] - REF_PANE_W'(j));
      if (step + (REF_PANE_W + 1)'(age) >= (REF_PANE_W + 1)'(PANES)) begin
        for (int l = 0; l < LANES; l++) begin
          if (next_pane[l][j] != '0) expired = 1'b1;
          next_pane[l][j] = '0;
        end
      end
    end
    wrap_o = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (apply_valid && inc_i[l] && (next_pane[l][PANE_IDX_W'(apply_pane)] == '1)) begin
        wrap_o = 1'b1;
      end
      next_pane[l][PANE_IDX_W'(apply_pane)] =
          next_pane[l][PANE_IDX_W'(apply_pane)] + COUNT_W'(inc_i[l]);
      next_total[l] = '0;
      for (int j = 0; j < PANES; j++) begin
        next_total[l] = next_total[l] + SUM_W'(next_pane[l][j]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < KEYS; k++) begin
        ref_tag_q[k]  <= '0;
        ref_pane_q[k] <= '0;
      end
    end else if (apply_valid) begin
      ref_tag_q[apply_key]  <= apply_pane;
      ref_pane_q[apply_key] <= next_pane;
    end
  end

  // expected results, one and two cycles after the update
  logic                     exp_upd_valid_q;
  panes_t                   exp_upd_pane_q;
  logic                     exp_res_valid_q;
  logic                     exp_upd_expired_q;
  logic                     exp_res_expired_q;
  logic    [  REF_PANE_W:0] exp_upd_step_q;
  logic    [  REF_PANE_W:0] exp_res_step_q;
  totals_t                  exp_upd_total_q;
  totals_t                  exp_res_total_q;
  logic    [REF_PANE_W-1:0] exp_upd_tag_q;
  logic    [REF_PANE_W-1:0] exp_res_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_upd_valid_q <= 1'b0;
      exp_res_valid_q <= 1'b0;
    end else begin
      exp_upd_valid_q <= apply_valid;
      exp_res_valid_q <= exp_upd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    exp_upd_pane_q  <= next_pane;
    exp_upd_total_q <= next_total;
    exp_upd_tag_q   <= apply_pane;
    exp_upd_expired_q <= expired;
    exp_upd_step_q    <= step;
    exp_res_expired_q <= exp_upd_expired_q;
    exp_res_step_q    <= exp_upd_step_q;
    exp_res_total_q <= exp_upd_total_q;
    exp_res_tag_q   <= exp_upd_tag_q;
  end

  assign result_expired_o = res_valid_i && exp_res_expired_q;
  assign result_step_o    = exp_res_step_q;

  logic upd_ok;
  logic res_ok;

  assign upd_ok = (upd_valid_i == exp_upd_valid_q) && (!upd_valid_i || (upd_pane_i == exp_upd_pane_q));
  assign res_ok = (res_valid_i == exp_res_valid_q) &&
                  (!res_valid_i || ((res_total_i == exp_res_total_q) &&
                                    (res_tag_i == TAG_W'(exp_res_tag_q))));

`ifdef FORMAL
  ap_update :
  assert property (@(posedge clk_i) !rst_ni || upd_ok);
  ap_result :
  assert property (@(posedge clk_i) !rst_ni || res_ok);
`else
  ap_update_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i == exp_upd_valid_q)
  else $error("%m: update stage out of step with the reference");
  ap_update_panes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    upd_valid_i |-> upd_pane_i == exp_upd_pane_q)
  else $error("%m: pane counters differ from the reference");
  ap_result_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i == exp_res_valid_q)
  else $error("%m: result stage out of step with the reference");
  ap_result_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    res_valid_i |-> res_total_i == exp_res_total_q)
  else $error("%m: running total differs from the reference");
  ap_result_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  res_valid_i |-> res_tag_i == TAG_W'(exp_res_tag_q))
  else $error("%m: pane tag differs from the reference");
`endif

endmodule
