`include "vq_assert.svh"

module vq_alert_trigger
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // stage 1
    input  logic                                evaluate_i,
    input  vq_slot_kind_e                       kind_i,
    input  logic          [         PANE_W-1:0] pane_i,
    input  logic                                restart_sketch_i,
    input  logic          [        CLASSES-1:0] limit_i,
    // stage 7
    input  vq_slot_kind_e                       decide_kind_i,
    input  logic                                decide_epoch_i,
    input  logic          [  PARTICIPANT_W-1:0] decide_participant_i,
    input  logic          [         TIME_W-1:0] decide_time_i,
    input  vq_cmd_t                             decide_cmd_i,
    input  logic                                blocked_i,
    input  logic          [   RATE_CLASSES-1:0] on_i,
    input  logic          [PATTERN_CLASSES-1:0] raised_i,
    // stage 8
    output vq_thr_req_t                         req_o
);

  localparam int unsigned LINE_FIRST = STAGE_READ + 1;

  // Pair window, in slot order. The sketch pads the pair estimate from the
  // slot that restarts it alone up to the last slot whose pane number is
  // below the restart slot's plus PANES, and the pair class stays out of the
  // mask for exactly those slots.
  logic              event_slot;
  logic              window_q;
  logic [PANE_W-1:0] window_pane_q;
  logic [PANE_W-1:0] window_distance;
  logic              in_window;
  logic              pair_out;

  assign event_slot = kind_i == SLOT_EVENT;
  assign window_distance = pane_i - window_pane_q;
  assign in_window = window_q && window_distance < PANE_W'(PANES);
  assign pair_out = restart_sketch_i || in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      window_pane_q <= '0;
    end else if (event_slot) begin
      if (restart_sketch_i) begin
        window_q <= 1'b1;
        window_pane_q <= pane_i;
      end else begin
        window_q <= in_window;
      end
    end
  end

  // stage 1 decisions carried to the mask stage
  logic               evaluate_q[LINE_FIRST:STAGE_DECIDE];
  logic               pair_out_q[LINE_FIRST:STAGE_DECIDE];
  logic [CLASSES-1:0] limit_q   [LINE_FIRST:STAGE_DECIDE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = LINE_FIRST; k <= STAGE_DECIDE; k++) begin
        evaluate_q[k] <= 1'b0;
      end
    end else begin
      evaluate_q[LINE_FIRST] <= evaluate_i;
      for (int k = LINE_FIRST + 1; k <= STAGE_DECIDE; k++) begin
        evaluate_q[k] <= evaluate_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_out_q[LINE_FIRST] <= event_slot && pair_out;
    limit_q[LINE_FIRST] <= limit_i;
    for (int k = LINE_FIRST + 1; k <= STAGE_DECIDE; k++) begin
      pair_out_q[k] <= pair_out_q[k-1];
      limit_q[k] <= limit_q[k-1];
    end
  end

  // mask stage: on tests before the hysteresis bits and the raised patterns
  logic [CLASSES-1:0] limit;
  logic [CLASSES-1:0] mask;

  always_comb begin
    limit = limit_q[STAGE_DECIDE];
    mask  = {raised_i, on_i} & limit;
    if (pair_out_q[STAGE_DECIDE]) begin
      mask[CLASS_PAIR] = 1'b0;
    end
    if (!evaluate_q[STAGE_DECIDE] || blocked_i) begin
      mask = '0;
    end
  end

  vq_slot_kind_e                     kind_q;
  logic                              epoch_q;
  logic          [      CLASSES-1:0] mask_q;
  logic          [PARTICIPANT_W-1:0] participant_q;
  logic          [       TIME_W-1:0] time_q;
  vq_cmd_t                           cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q  <= SLOT_EMPTY;
      epoch_q <= 1'b0;
      mask_q  <= '0;
    end else begin
      kind_q  <= decide_kind_i;
      epoch_q <= decide_epoch_i;
      mask_q  <= mask;
    end
  end

  always_ff @(posedge clk_i) begin
    participant_q <= decide_participant_i;
    time_q <= decide_time_i;
    cmd_q <= decide_cmd_i;
  end

  assign req_o = '{
          kind: kind_q,
          epoch: epoch_q,
          participant: participant_q,
          stream_time: time_q,
          mask: mask_q,
          cmd: cmd_q
      };

  `VQ_ASSERT(a_trigger_event_only, clk_i, rst_ni, req_o.mask != '0 |-> req_o.kind == SLOT_EVENT)
  `VQ_ASSERT(a_trigger_evaluated, clk_i, rst_ni,
             evaluate_q[STAGE_DECIDE] |-> decide_kind_i == SLOT_EVENT)
  `VQ_ASSERT_KNOWN(a_trigger_kind_known, clk_i, rst_ni, {req_o.kind, req_o.epoch, req_o.mask})
  `VQ_ASSERT_KNOWN(a_trigger_window_known, clk_i, rst_ni, {window_q, pair_out_q[LINE_FIRST]})

endmodule
