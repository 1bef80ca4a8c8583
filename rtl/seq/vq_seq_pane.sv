`include "vq_assert.svh"

module vq_seq_pane
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_seq_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  vq_cfg_t              cfg_pending_i,
    input  logic                 cfg_load_i,
    input  logic                 commit_pending_i,
    output logic    [      31:0] skew_ns_o,
    output logic                 version_o,
    input  logic    [TIME_W-1:0] early_time_i,
    input  logic    [TIME_W-1:0] earlier_time_i,
    input  logic                 accepted_i,
    output logic    [PANE_W-1:0] pane_o,
    output logic    [STEP_W-1:0] pane_step_o,
    output logic    [TIME_W-1:0] stream_time_o,
    output logic                 epoch_o,
    output logic                 restart_all_o,
    output logic                 restart_sketch_o,
    output logic                 accepted_any_o
);

  // active configuration; the version toggles at every load so that a slot
  // can tell whether a load came between two of its stages
  logic         [           31:0]             pane_ns_q;
  logic         [           31:0]             skew_ns_q;
  logic         [SKETCH_ROWS-1:0][      31:0] seed_q;
  vq_key_mode_e                               key_mode_q;
  logic                                       version_q;
  logic         [      MULTS-1:0][MULT_W-1:0] mult_q;
  logic         [      MULTS-1:0][MULT_W-1:0] pending_mult_q;
  logic                                       epoch_done_q;
  logic                                       load;
  logic                                       epoch;

  // multiples of the pending width, four cycles behind the pending set,
  // which the register block holds for four cycles before it loads it or
  // raises commit pending. Each multiple is i mod 8 times the width plus the
  // rest, added over two stages at SPLIT bits; the parts stay in their
  // registers for the second stage, since the pending set does not change.
  localparam int unsigned HIGH_PARTS = (MULTS + 7) / 8;
  localparam int unsigned SPLIT = MULT_W / 2;

  logic [          31:0]             pending_ns_q;
  logic [           7:0][MULT_W-1:0] low_part_q;
  logic [HIGH_PARTS-1:0][MULT_W-1:0] high_part_q;
  logic [     MULTS-1:0][   SPLIT:0] low_sum_q;
  logic                              pane_change_q;
  logic                              sketch_change_q;
  logic                              commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_ns_q    <= '0;
      low_part_q      <= '0;
      high_part_q     <= '0;
      low_sum_q       <= '0;
      pending_mult_q  <= '0;
      pane_change_q   <= 1'b0;
      sketch_change_q <= 1'b0;
      commit_q        <= 1'b0;
    end else begin
      pending_ns_q <= cfg_pending_i.pane_ns;
      for (int i = 0; i < 8; i++) begin
        low_part_q[i] <= MULT_W'(pending_ns_q) * MULT_W'(i);
      end
      for (int i = 0; i < HIGH_PARTS; i++) begin
        high_part_q[i] <= MULT_W'(pending_ns_q) * MULT_W'(8 * i);
      end
      for (int i = 0; i < MULTS; i++) begin
        low_sum_q[i] <= {1'b0, low_part_q[i%8][SPLIT-1:0]} + {1'b0, high_part_q[i/8][SPLIT-1:0]};
        pending_mult_q[i] <= {
          low_part_q[i%8][MULT_W-1:SPLIT] + high_part_q[i/8][MULT_W-1:SPLIT]
              + (MULT_W - SPLIT)'(low_sum_q[i][SPLIT]),
          low_sum_q[i][SPLIT-1:0]
        };
      end
      pane_change_q <= cfg_pending_i.pane_ns != pane_ns_q;
      sketch_change_q <= cfg_pending_i.seed != seed_q || cfg_pending_i.key_mode != key_mode_q;
      commit_q <= commit_pending_i;
    end
  end

  assign load = epoch || cfg_load_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pane_ns_q    <= '0;
      skew_ns_q    <= '0;
      seed_q       <= '0;
      key_mode_q   <= KEY_SYMBOL;
      version_q    <= 1'b0;
      mult_q       <= '0;
      epoch_done_q <= 1'b0;
    end else begin
      if (load) begin
        pane_ns_q  <= cfg_pending_i.pane_ns;
        skew_ns_q  <= cfg_pending_i.skew_ns;
        seed_q     <= cfg_pending_i.seed;
        key_mode_q <= cfg_pending_i.key_mode;
        version_q  <= !version_q;
        mult_q     <= pending_mult_q;
      end
      if (epoch) begin
        epoch_done_q <= 1'b1;
      end else if (!commit_q) begin
        epoch_done_q <= 1'b0;
      end
    end
  end

  assign skew_ns_o = skew_ns_q;
  assign version_o = version_q;

  // pane state: pane end, pane number, stream time, and the step and source
  // of the previous slot's pane end
  logic         [      END_W-1:0] end_q;
  logic         [     PANE_W-1:0] pane_q;
  logic         [     TIME_W-1:0] stream_q;
  logic                           phased_q;
  logic         [LAST_STEP_W-1:0] last_step_q;
  logic                           last_from_time_q;
  logic                           accepted_any_q;

  // stage 1: difference to the timestamp of the slot ahead, which needs no
  // state and so is taken a cycle early
  vq_seq_diff_t                   ahead_early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_early_q <= '0;
    end else begin
      ahead_early_q <= seq_diff(END_W'(earlier_time_i), END_W'(early_time_i));
    end
  end

  // stage 2: differences against the pane end of two slots back and against
  // the timestamp of the slot ahead, and the pane end a rephase would set
  logic         [TIME_W-1:0] time_q;
  vq_seq_diff_t              from_end_q;
  vq_seq_diff_t              from_ahead_q;
  logic         [ END_W-1:0] rephase_active_q;
  logic         [ END_W-1:0] rephase_pending_q;
  logic                      version_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q            <= '0;
      from_end_q        <= '0;
      from_ahead_q      <= '0;
      rephase_active_q  <= '0;
      rephase_pending_q <= '0;
      version_late_q    <= 1'b0;
    end else begin
      time_q            <= early_time_i;
      from_end_q        <= seq_diff(END_W'(early_time_i), end_q);
      from_ahead_q      <= ahead_early_q;
      rephase_active_q  <= END_W'(early_time_i) + END_W'(pane_ns_q);
      rephase_pending_q <= END_W'(early_time_i) + END_W'(pending_ns_q);
      version_late_q    <= version_q;
    end
  end

  // stage 3: boundaries crossed; the flags of either difference are set from
  // the first multiple up, so the count is the position of the last flag set
  logic [ MULTS-1:0]            past_end;
  logic [ PANES-1:0]            window;
  logic [ PANES-1:0]            past_ahead;
  logic [ PANES-1:0]            flags;
  logic [ PANES-2:0]            last_flag;
  logic [STEP_W-1:0]            steps;
  logic [ END_W-1:0]            rephase_end;
  logic [ PANES-1:0][END_W-1:0] advanced_end;
  logic [ END_W-1:0]            advanced;

  always_comb begin
    for (int i = 0; i < MULTS; i++) begin
      past_end[i] = diff_at_least(from_end_q, mult_q[i]);
    end
    for (int i = 0; i < PANES; i++) begin
      past_ahead[i] = diff_at_least(from_ahead_q, mult_q[i+1]);
    end
    window = PANES'(past_end >> last_step_q);
    flags  = last_from_time_q ? past_ahead : window;
    for (int i = 0; i < PANES - 1; i++) begin
      last_flag[i] = flags[i] && !flags[i+1];
    end
    steps = flags[PANES-1] ? STEP_W'(PANES) : '0;
    for (int i = 0; i < PANES - 1; i++) begin
      steps = steps | (last_flag[i] ? STEP_W'(i + 1) : '0);
    end

    // the advanced pane end is picked by the flag, not by the count
    for (int i = 0; i < PANES; i++) begin
      advanced_end[i] = end_q + END_W'(mult_q[i]);
    end
    advanced = '0;
    for (int i = 1; i < PANES; i++) begin
      advanced = advanced | (advanced_end[i] & {END_W{last_flag[i-1]}});
    end
  end

  // the pane number plus a step: the low bits are added, and the carry picks
  // the high bits or their increment
  logic [PANE_W-1:STEP_W] pane_high_next;
  logic [       STEP_W:0] pane_low_sum;
  logic [     PANE_W-1:0] pane_plus_steps;

  assign pane_high_next = pane_q[PANE_W-1:STEP_W] + 1'b1;
  assign pane_low_sum = {1'b0, pane_q[STEP_W-1:0]} + {1'b0, steps};
  assign pane_plus_steps = {
    pane_low_sum[STEP_W] ? pane_high_next : pane_q[PANE_W-1:STEP_W], pane_low_sum[STEP_W-1:0]
  };

  assign rephase_end = (version_late_q != version_q) ? rephase_pending_q : rephase_active_q;

  // epoch: the next advancing slot while a commit is pending
  logic advance;
  logic pane_change;
  logic sketch_change;
  logic restart;

  assign advance = accepted_i && phased_q && steps != '0;
  assign epoch = advance && commit_q && !epoch_done_q;
  assign pane_change = pane_change_q;
  assign sketch_change = sketch_change_q;
  assign restart = epoch && pane_change;

  logic [      END_W-1:0] end_d;
  logic [     PANE_W-1:0] pane_d;
  logic [     TIME_W-1:0] stream_d;
  logic                   phased_d;
  logic [LAST_STEP_W-1:0] last_step_d;
  logic                   last_from_time_d;
  logic [     STEP_W-1:0] step_out;

  always_comb begin
    end_d = end_q;
    pane_d = pane_q;
    phased_d = phased_q;
    last_step_d = '0;
    last_from_time_d = 1'b0;
    step_out = '0;
    if (accepted_i) begin
      if (!phased_q) begin
        end_d = rephase_end;
        phased_d = 1'b1;
        last_from_time_d = 1'b1;
      end else if (restart) begin
        end_d = rephase_pending_q;
        pane_d = pane_q + PANE_W'(PANES);
        last_from_time_d = 1'b1;
        step_out = STEP_W'(PANES);
      end else if (32'(steps) == PANES) begin
        end_d = rephase_end;
        pane_d = pane_q + PANE_W'(PANES);
        last_from_time_d = 1'b1;
        step_out = STEP_W'(PANES);
      end else if (steps != '0) begin
        end_d = advanced;
        pane_d = pane_plus_steps;
        last_step_d = steps[LAST_STEP_W-1:0];
        step_out = steps;
      end
    end
    stream_d = (accepted_i && time_q > stream_q) ? time_q : stream_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q            <= '0;
      pane_q           <= '0;
      stream_q         <= '0;
      phased_q         <= 1'b0;
      last_step_q      <= '0;
      last_from_time_q <= 1'b0;
      accepted_any_q   <= 1'b0;
    end else begin
      end_q            <= end_d;
      pane_q           <= pane_d;
      stream_q         <= stream_d;
      phased_q         <= phased_d;
      last_step_q      <= last_step_d;
      last_from_time_q <= last_from_time_d;
      accepted_any_q   <= accepted_any_q || accepted_i;
    end
  end

  assign pane_o = pane_d;
  assign pane_step_o = step_out;
  assign stream_time_o = stream_d;
  assign epoch_o = epoch;
  assign restart_all_o = restart;
  assign restart_sketch_o = epoch && sketch_change;
  assign accepted_any_o = accepted_any_q;

  // boundary flags are set from the first multiple up, so a count is a position
  `VQ_ASSERT(a_pane_thermometer, clk_i, rst_ni, (past_end & (past_end + 1'b1)) == '0)
  `VQ_ASSERT(a_pane_step_range, clk_i, rst_ni, 32'(pane_step_o) <= PANES)
  `VQ_ASSERT(a_pane_epoch_once, clk_i, rst_ni, epoch |=> !epoch)
  `VQ_ASSERT(a_pane_stream_monotone, clk_i, rst_ni, stream_d >= stream_q)
  `VQ_ASSERT(a_pane_end_ahead, clk_i, rst_ni, phased_q |-> end_q >= END_W'(stream_q))
  `VQ_ASSERT(a_pane_load_settled, clk_i, rst_ni, load |-> cfg_pending_i == $past(cfg_pending_i, 1)
                                                 && cfg_pending_i == $past(cfg_pending_i, 2)
                                                 && cfg_pending_i == $past(cfg_pending_i, 3)
                                                 && cfg_pending_i == $past(cfg_pending_i, 4))
  `VQ_ASSERT_KNOWN(a_pane_known, clk_i, rst_ni, {epoch_o, pane_o, stream_time_o})

endmodule
