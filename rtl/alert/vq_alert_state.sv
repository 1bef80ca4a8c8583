`include "vq_assert.svh"

module vq_alert_state
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // stage 1
    input  logic                                     event_i,
    input  logic                                     read_i,
    input  logic               [  PARTICIPANT_W-1:0] participant_i,
    input  logic               [         TIME_W-1:0] stream_time_i,
    input  vq_rate_cfg_t                             rate_cfg_i,
    input  logic               [   RATE_CLASSES-1:0] class_enable_i,
    // stage 6
    input  logic               [         PAIR_FWD:1] pair_source_i,
    input  logic                                     pair_bit_i,
    // stage 7
    input  logic               [   RATE_CLASSES-1:0] on_i,
    input  logic               [   RATE_CLASSES-1:0] off_i,
    input  logic               [PATTERN_CLASSES-1:0] raised_i,
    input  logic                                     blocked_i,
    input  logic                                     full_i,
    // stage 8
    output vq_alert_decision_t                       decision_o,
    output logic                                     pair_bit_o,
    output logic               [   RATE_CLASSES-1:0] read_state_o,
    output logic               [         TIME_W-1:0] read_time_o,
    output logic                                     init_done_o
);

  localparam int unsigned STAGE_DATA = STAGE_READ + 2;
  localparam int unsigned STAGE_LAST = STAGE_GATHER + STATE_FWD;
  localparam int unsigned STAGE_SOURCE = STAGE_READ + 1;

  typedef struct packed {
    logic [STATE_BITS-1:0] bits;
    logic [TIME_W-1:0]     time_ns;
  } word_t;

  function automatic vq_rate_t widen(input logic [DELTA_W-1:0] value);
    return vq_rate_t'({{(RATE_W - DELTA_W) {1'b0}}, value});
  endfunction

  // initialization sweep
  logic                     sweep_q;
  logic [PARTICIPANT_W-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == PARTICIPANT_W'(PARTICIPANTS - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweep_q;

  // control lanes
  logic                     event_q      [STAGE_READ+1:STAGE_STATE_WRITE];
  logic                     live_q       [       STAGE_READ+1:STAGE_DATA];
  logic [PARTICIPANT_W-1:0] participant_q[STAGE_READ+1:STAGE_STATE_WRITE];
  logic [      STATE_FWD:1] source_q     [      STAGE_SOURCE:STAGE_QUEUE];

  // stage 1: nearest older event of the same participant
  logic [      STATE_FWD:1] hit;

  always_comb begin
    for (int d = 1; d <= STATE_FWD; d++) begin
      hit[d] = event_q[STAGE_READ+d] && participant_q[STAGE_READ+d] == participant_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = STAGE_READ + 1; k <= STAGE_STATE_WRITE; k++) begin
        event_q[k] <= 1'b0;
        participant_q[k] <= '0;
      end
      for (int k = STAGE_SOURCE; k <= STAGE_QUEUE; k++) begin
        source_q[k] <= '0;
      end
      for (int k = STAGE_READ + 1; k <= STAGE_DATA; k++) begin
        live_q[k] <= 1'b0;
      end
    end else begin
      event_q[STAGE_READ+1] <= event_i;
      participant_q[STAGE_READ+1] <= participant_i;
      source_q[STAGE_SOURCE] <= hit & (~hit + 1'b1);
      live_q[STAGE_READ+1] <= !sweep_q;
      for (int k = STAGE_READ + 2; k <= STAGE_STATE_WRITE; k++) begin
        event_q[k] <= event_q[k-1];
        participant_q[k] <= participant_q[k-1];
      end
      for (int k = STAGE_SOURCE + 1; k <= STAGE_QUEUE; k++) begin
        source_q[k] <= source_q[k-1];
      end
      for (int k = STAGE_READ + 2; k <= STAGE_DATA; k++) begin
        live_q[k] <= live_q[k-1];
      end
    end
  end

  // per-slot values of the rate limit
  logic [      TIME_W-1:0] time_q  [STAGE_SOURCE:STAGE_SOURCE+STATE_FWD];
  logic [            31:0] token_q [STAGE_SOURCE:STAGE_SOURCE+STATE_FWD];
  logic [       TAU_W-1:0] tau_q   [          STAGE_SOURCE:STAGE_GATHER];
  logic                    zero_q  [          STAGE_SOURCE:STAGE_DECIDE];
  logic [RATE_CLASSES-1:0] enable_q[          STAGE_SOURCE:STAGE_DECIDE];

  always_ff @(posedge clk_i) begin
    time_q[STAGE_SOURCE] <= stream_time_i;
    token_q[STAGE_SOURCE] <= rate_cfg_i.token_ns;
    tau_q[STAGE_SOURCE] <= rate_cfg_i.tau;
    zero_q[STAGE_SOURCE] <= rate_cfg_i.depth_zero;
    enable_q[STAGE_SOURCE] <= class_enable_i;
    for (int k = STAGE_SOURCE + 1; k <= STAGE_SOURCE + STATE_FWD; k++) begin
      time_q[k]  <= time_q[k-1];
      token_q[k] <= token_q[k-1];
    end
    for (int k = STAGE_SOURCE + 1; k <= STAGE_GATHER; k++) begin
      tau_q[k] <= tau_q[k-1];
    end
    for (int k = STAGE_SOURCE + 1; k <= STAGE_DECIDE; k++) begin
      zero_q[k]   <= zero_q[k-1];
      enable_q[k] <= enable_q[k-1];
    end
  end

  // stage 2: stream time and TOKEN_NS of the source event, and the lower
  // half of t + TOKEN_NS, whose upper half follows in stage 3
  localparam int unsigned DUE_LOW_W = 32;

  logic [        TIME_W-1:0] source_time;
  logic [              31:0] source_token;
  logic [        TIME_W-1:0] source_time_q;
  logic [              31:0] source_token_q[          3:5];
  logic [       DUE_LOW_W:0] due_low_q;
  logic [TIME_W-1:DUE_LOW_W] due_high_q;
  logic [        TIME_W-1:0] due_q         [4:STAGE_QUEUE];

  always_comb begin
    source_time  = '0;
    source_token = '0;
    for (int d = 1; d <= STATE_FWD; d++) begin
      if (source_q[STAGE_SOURCE][d]) begin
        source_time  = source_time | time_q[STAGE_SOURCE+d];
        source_token = source_token | token_q[STAGE_SOURCE+d];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    source_time_q <= source_time;
    source_token_q[3] <= source_token;
    source_token_q[4] <= source_token_q[3];
    source_token_q[5] <= source_token_q[4];
    due_low_q <= {1'b0, time_q[STAGE_SOURCE][DUE_LOW_W-1:0]} + {1'b0, token_q[STAGE_SOURCE]};
    due_high_q <= time_q[STAGE_SOURCE][TIME_W-1:DUE_LOW_W];
    due_q[4] <= {
      due_high_q + (TIME_W - DUE_LOW_W)'(due_low_q[DUE_LOW_W]), due_low_q[DUE_LOW_W-1:0]
    };
    for (int k = 5; k <= STAGE_QUEUE; k++) begin
      due_q[k] <= due_q[k-1];
    end
  end

  // stage 3: distance to the source event, and tau - TOKEN_NS of the source
  logic     [TIME_W-1:0] delta_full_q;
  vq_rate_t              tau_less_token_q[4:5];

  always_ff @(posedge clk_i) begin
    delta_full_q <= time_q[3] - source_time_q;
    tau_less_token_q[4] <= vq_rate_t'(tau_q[3]) - vq_rate_t'(source_token_q[3]);
    tau_less_token_q[5] <= tau_less_token_q[4];
  end

  // state ram, read in stage 1 and written in stage 9
  logic write;
  logic [PARTICIPANT_W-1:0] write_row;
  word_t write_word;
  word_t read_word;

  vq_ram_1r1w #(
      .WIDTH       (STATE_WORD_W),
      .DEPTH       (PARTICIPANTS),
      .READ_LATENCY(2)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_row),
      .wdata_i(write_word),
      .re_i   (!sweep_q && (event_i || read_i)),
      .raddr_i(participant_i),
      .rdata_o(read_word)
  );

  word_t ram_word_q;

  always_ff @(posedge clk_i) begin
    ram_word_q <= live_q[STAGE_DATA] ? read_word : '0;
  end

  // stage 4: saturated distance, and the stored schedule time less stream
  // time, its upper part formed for both borrows out of the lower LAG_W bits
  logic [     DELTA_W-1:0] delta_q;
  logic [         LAG_W:0] ram_diff_low_q;
  logic [TIME_W-LAG_W-1:0] ram_diff_high_q;
  logic [TIME_W-LAG_W-1:0] ram_diff_borrow_q;
  logic [      TIME_W-1:0] ram_time_q        [ 5:STAGE_QUEUE];
  logic [  STATE_BITS-1:0] ram_bits_q        [5:STAGE_GATHER];

  always_ff @(posedge clk_i) begin
    if (delta_full_q[TIME_W-1:DELTA_W] != '0) begin
      delta_q <= '1;
    end else begin
      delta_q <= delta_full_q[DELTA_W-1:0];
    end
    ram_diff_low_q <= {1'b0, ram_word_q.time_ns[LAG_W-1:0]} - {1'b0, time_q[4][LAG_W-1:0]};
    ram_diff_high_q <= ram_word_q.time_ns[TIME_W-1:LAG_W] - time_q[4][TIME_W-1:LAG_W];
    ram_diff_borrow_q <= ram_word_q.time_ns[TIME_W-1:LAG_W] - time_q[4][TIME_W-1:LAG_W] -
        (TIME_W - LAG_W)'(1);
    ram_time_q[5] <= ram_word_q.time_ns;
    ram_bits_q[5] <= ram_word_q.bits;
    ram_bits_q[STAGE_GATHER] <= ram_bits_q[5];
    for (int k = 6; k <= STAGE_QUEUE; k++) begin
      ram_time_q[k] <= ram_time_q[k-1];
    end
  end

  // stage 5: offset and limits for the two outcomes of the source event, and
  // the lag of the stored schedule time. A source event that took its alert
  // leaves offset TOKEN_NS - delta and limit tau + delta - TOKEN_NS, one that
  // did not leaves -delta and tau + delta.
  vq_rate_t                    offset_taken_q[STAGE_GATHER:STAGE_DECIDE];
  vq_rate_t                    delta_rate_q  [STAGE_GATHER:STAGE_DECIDE];
  vq_rate_t                    limit_taken_q [STAGE_GATHER:STAGE_DECIDE];
  vq_rate_t                    limit_idle_q  [STAGE_GATHER:STAGE_DECIDE];
  logic     [TIME_W-LAG_W-1:0] ram_diff_high;
  logic     [       LAG_W-1:0] ram_lag_q;

  assign ram_diff_high = ram_diff_low_q[LAG_W] ? ram_diff_borrow_q : ram_diff_high_q;

  always_ff @(posedge clk_i) begin
    offset_taken_q[STAGE_GATHER] <= vq_rate_t'(source_token_q[5]) - widen(delta_q);
    delta_rate_q[STAGE_GATHER]   <= widen(delta_q);
    limit_taken_q[STAGE_GATHER]  <= tau_less_token_q[5] + widen(delta_q);
    limit_idle_q[STAGE_GATHER]   <= vq_rate_t'(tau_q[5]) + widen(delta_q);
    offset_taken_q[STAGE_DECIDE] <= offset_taken_q[STAGE_GATHER];
    delta_rate_q[STAGE_DECIDE]   <= delta_rate_q[STAGE_GATHER];
    limit_taken_q[STAGE_DECIDE]  <= limit_taken_q[STAGE_GATHER];
    limit_idle_q[STAGE_DECIDE]   <= limit_idle_q[STAGE_GATHER];
    if (ram_diff_high[TIME_W-LAG_W-1]) begin
      ram_lag_q <= '0;
    end else if (ram_diff_high != '0) begin
      ram_lag_q <= '1;
    end else begin
      ram_lag_q <= ram_diff_low_q[LAG_W-1:0];
    end
  end

  // Results of decided events, kept for forwarding. The lag is held as the
  // signed sum before its floor at zero, so that the floor stays out of the
  // decision loop.
  vq_rate_t                  lag_q        [            STAGE_QUEUE:STAGE_LAST];
  logic                      taken_q      [            STAGE_QUEUE:STAGE_LAST];
  logic     [STATE_BITS-1:0] bits_q       [            STAGE_QUEUE:STAGE_LAST];
  logic                      pair_q       [STAGE_QUEUE:STAGE_QUEUE+PAIR_FWD-2];

  // stage 5: an older event three or more slots ahead, taken a cycle early
  logic     [   STATE_FWD:3] rest;
  vq_rate_t                  rest_lag;
  logic                      rest_taken;
  logic     [STATE_BITS-1:0] rest_bits;
  vq_rate_t                  rest_lag_q;
  logic                      rest_taken_q;
  logic     [STATE_BITS-1:0] rest_bits_q;

  assign rest = source_q[STAGE_GATHER-1][STATE_FWD:3];

  always_comb begin
    rest_lag   = '0;
    rest_taken = 1'b0;
    rest_bits  = '0;
    for (int d = 3; d <= STATE_FWD; d++) begin
      if (rest[d]) begin
        rest_lag   = rest_lag | lag_q[STAGE_GATHER-1+d];
        rest_taken = rest_taken | taken_q[STAGE_GATHER-1+d];
        rest_bits  = rest_bits | bits_q[STAGE_GATHER-1+d];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rest_lag_q   <= rest_lag;
    rest_taken_q <= rest_taken;
    rest_bits_q  <= rest_bits;
  end

  // stage 6: state from an older event two or more slots ahead, or from the
  // ram. The event two ahead and those further ahead are evaluated side by
  // side and selected afterwards, so that the select is not in front of the
  // sums.
  typedef struct packed {
    vq_rate_t lag;
    logic     allowed;
  } outcome_t;

  function automatic outcome_t far_outcome(input vq_rate_t lag, input logic taken,
                                           input vq_rate_t offset_taken, input vq_rate_t delta,
                                           input vq_rate_t limit_taken, input vq_rate_t limit_idle);
    outcome_t outcome;
    if (lag < 0) begin
      outcome.lag = taken ? offset_taken : '0;
      outcome.allowed = !taken || limit_taken >= 0;
    end else begin
      outcome.lag = taken ? lag + offset_taken : lag - delta;
      outcome.allowed = taken ? lag <= limit_taken : lag <= limit_idle;
    end
    return outcome;
  endfunction

  logic                      far;
  logic                      near;
  logic     [STATE_BITS-1:0] far_bits;
  logic                      far_pair;
  outcome_t                  near_outcome;
  outcome_t                  rest_outcome;
  logic                      ram_allowed;
  vq_rate_t                  lag_pre;
  logic                      allowed_pre;
  vq_rate_t                  lag_pre_q;
  logic                      allowed_pre_q;
  logic     [STATE_BITS-1:0] bits_pre_q;
  logic                      pair_pre_q;
  logic                      adjacent_q;
  logic                      pair_adjacent_q;

  assign far  = source_q[STAGE_GATHER][STATE_FWD:2] != '0;
  assign near = source_q[STAGE_GATHER][2];

  always_comb begin
    far_bits = near ? bits_q[STAGE_GATHER+2] : rest_bits_q;
    far_pair = 1'b0;
    for (int d = 2; d <= PAIR_FWD; d++) begin
      if (pair_source_i[d]) begin
        far_pair = far_pair | pair_q[STAGE_GATHER+d];
      end
    end
    near_outcome = far_outcome(
      lag_q[STAGE_GATHER+2],
      taken_q[STAGE_GATHER+2],
      offset_taken_q[STAGE_GATHER],
      delta_rate_q[STAGE_GATHER],
      limit_taken_q[STAGE_GATHER],
      limit_idle_q[STAGE_GATHER]
    );
    rest_outcome = far_outcome(
      rest_lag_q,
      rest_taken_q,
      offset_taken_q[STAGE_GATHER],
      delta_rate_q[STAGE_GATHER],
      limit_taken_q[STAGE_GATHER],
      limit_idle_q[STAGE_GATHER]
    );
    ram_allowed = RATE_W'(ram_lag_q) <= RATE_W'(tau_q[STAGE_GATHER]);
    if (!far) begin
      lag_pre = vq_rate_t'(ram_lag_q);
      allowed_pre = ram_allowed;
    end else if (near) begin
      lag_pre = near_outcome.lag;
      allowed_pre = near_outcome.allowed;
    end else begin
      lag_pre = rest_outcome.lag;
      allowed_pre = rest_outcome.allowed;
    end
  end

  always_ff @(posedge clk_i) begin
    lag_pre_q <= lag_pre;
    allowed_pre_q <= allowed_pre;
    bits_pre_q <= far ? far_bits : ram_bits_q[STAGE_GATHER];
    pair_pre_q <= (|pair_source_i[PAIR_FWD:2]) ? far_pair : pair_bit_i;
    adjacent_q <= source_q[STAGE_GATHER][1];
    pair_adjacent_q <= pair_source_i[1];
  end

  // stage 7: decision; the loop through the previous slot's result closes here
  vq_rate_t                              last_lag;
  logic                                  last_taken;
  vq_rate_t                              sum_taken;
  vq_rate_t                              sum_idle;
  logic                                  allowed_taken;
  logic                                  allowed_idle;
  vq_rate_t                              lag_in;
  logic                                  allowed;
  logic               [RATE_CLASSES-1:0] state_in;
  logic               [RATE_CLASSES-1:0] rate_mask;
  logic               [     CLASSES-1:0] mask;
  logic               [RATE_CLASSES-1:0] clear;
  logic               [RATE_CLASSES-1:0] state_out;
  logic                                  raise;
  logic                                  taken;
  vq_alert_decision_t                    decision;

  assign last_lag   = lag_q[STAGE_QUEUE];
  assign last_taken = taken_q[STAGE_QUEUE];

  always_comb begin
    sum_taken = last_lag + offset_taken_q[STAGE_DECIDE];
    sum_idle = last_lag - delta_rate_q[STAGE_DECIDE];
    allowed_taken = last_lag <= limit_taken_q[STAGE_DECIDE];
    allowed_idle = last_lag <= limit_idle_q[STAGE_DECIDE];
    if (!adjacent_q) begin
      lag_in = lag_pre_q;
      allowed = allowed_pre_q;
      state_in[STATE_BITS-1:0] = bits_pre_q;
    end else if (last_lag < 0) begin
      lag_in = last_taken ? offset_taken_q[STAGE_DECIDE] : '0;
      allowed = !last_taken || limit_taken_q[STAGE_DECIDE] >= 0;
      state_in[STATE_BITS-1:0] = bits_q[STAGE_QUEUE];
    end else begin
      lag_in = last_taken ? sum_taken : sum_idle;
      allowed = last_taken ? allowed_taken : allowed_idle;
      state_in[STATE_BITS-1:0] = bits_q[STAGE_QUEUE];
    end
    state_in[CLASS_PAIR] = pair_adjacent_q ? pair_q[STAGE_QUEUE] : pair_pre_q;
    allowed = allowed && !zero_q[STAGE_DECIDE];

    // the tracker has applied the pattern classes' enables and fired bits
    rate_mask = enable_q[STAGE_DECIDE] & ~state_in & on_i;
    clear = enable_q[STAGE_DECIDE] & state_in & off_i;
    mask = {raised_i, rate_mask};
    raise = event_q[STAGE_DECIDE] && (|mask);
    taken = raise && !blocked_i && allowed && !full_i;

    decision.queued = taken;
    decision.suppressed_symbol = raise && blocked_i;
    decision.suppressed_rate = raise && !blocked_i && !allowed;
    decision.dropped = raise && !blocked_i && allowed && full_i;
    decision.mask = mask;
    state_out = (state_in & ~clear) | (taken ? rate_mask : '0);
  end

  vq_alert_decision_t                    decision_q;
  logic               [RATE_CLASSES-1:0] state_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else begin
      decision_q <= event_q[STAGE_DECIDE] ? decision : '0;
    end
  end

  // the wait is clamped on entry, so the schedule add starts from a register
  logic [LAG_W-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    wait_q <= (lag_in < 0) ? '0 : lag_in[LAG_W-1:0];
  end

  always_ff @(posedge clk_i) begin
    lag_q[STAGE_QUEUE] <= lag_in;
    taken_q[STAGE_QUEUE] <= taken;
    bits_q[STAGE_QUEUE] <= state_out[STATE_BITS-1:0];
    pair_q[STAGE_QUEUE] <= state_out[CLASS_PAIR];
    state_in_q <= state_in;
    for (int k = STAGE_QUEUE + 1; k <= STAGE_LAST; k++) begin
      lag_q[k]   <= lag_q[k-1];
      taken_q[k] <= taken_q[k-1];
      bits_q[k]  <= bits_q[k-1];
    end
    for (int k = STAGE_QUEUE + 1; k <= STAGE_QUEUE + PAIR_FWD - 2; k++) begin
      pair_q[k] <= pair_q[k-1];
    end
  end

  assign decision_o = decision_q;
  assign pair_bit_o = pair_q[STAGE_QUEUE];

  // stage 8: schedule time T = max(T, t) + TOKEN_NS = t + TOKEN_NS + lag. The
  // wait has LAG_W bits, so the bits above take t + TOKEN_NS or its
  // increment, formed a stage early, by the carry of the lower add.
  logic [TIME_W-1:LAG_W] due_up_q;
  logic [     LAG_W-1:0] time_low;
  logic                  time_carry;
  logic [    TIME_W-1:0] time_new;
  logic [    TIME_W-1:0] time_in;
  logic [    TIME_W-1:0] time_out_q [STAGE_STATE_WRITE:STAGE_QUEUE+STATE_FWD];

  always_ff @(posedge clk_i) begin
    due_up_q <= due_q[STAGE_QUEUE-1][TIME_W-1:LAG_W] + 1'b1;
  end

  vq_prefix_adder #(
      .WIDTH(LAG_W)
  ) u_time_adder (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .left_i (due_q[STAGE_QUEUE][LAG_W-1:0]),
      .right_i(wait_q),
      .carry_i(1'b0),
      .sum_o  (time_low),
      .carry_o(time_carry)
  );

  always_comb begin
    time_new = {time_carry ? due_up_q : due_q[STAGE_QUEUE][TIME_W-1:LAG_W], time_low};
    time_in  = (|source_q[STAGE_QUEUE]) ? '0 : ram_time_q[STAGE_QUEUE];
    for (int d = 1; d <= STATE_FWD; d++) begin
      if (source_q[STAGE_QUEUE][d]) begin
        time_in = time_in | time_out_q[STAGE_QUEUE+d];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    time_out_q[STAGE_STATE_WRITE] <= taken_q[STAGE_QUEUE] ? time_new : time_in;
    for (int k = STAGE_STATE_WRITE + 1; k <= STAGE_QUEUE + STATE_FWD; k++) begin
      time_out_q[k] <= time_out_q[k-1];
    end
  end

  // stage 9: write back
  always_comb begin
    if (sweep_q) begin
      write = 1'b1;
      write_row = sweep_row_q;
      write_word = '0;
    end else begin
      write = event_q[STAGE_STATE_WRITE];
      write_row = participant_q[STAGE_STATE_WRITE];
      write_word = '{bits: bits_q[STAGE_STATE_WRITE], time_ns: time_out_q[STAGE_STATE_WRITE]};
    end
  end

  // a table read takes the state before its slot, in stage 8
  assign read_state_o = state_in_q;
  assign read_time_o  = time_in;

  `VQ_ASSERT_NEVER(a_state_write_in_sweep, clk_i, rst_ni, sweep_q && event_q[STAGE_STATE_WRITE])
  `VQ_ASSERT_NEVER(a_state_event_in_sweep, clk_i, rst_ni, sweep_q && event_i)
  `VQ_ASSERT(a_state_source_onehot, clk_i, rst_ni, $onehot0(source_q[STAGE_SOURCE]))
  `VQ_ASSERT(a_state_lag_range, clk_i, rst_ni,
             event_q[STAGE_DECIDE] |-> lag_in < (vq_rate_t'(1) <<< LAG_W))
  `VQ_ASSERT(a_state_stream_time_order, clk_i, rst_ni,
             event_q[4] && (|source_q[4]) |-> !delta_full_q[TIME_W-1])
  `VQ_ASSERT_NEVER(a_state_decision_exclusive, clk_i, rst_ni,
                   decision_q.queued && decision_q.dropped)
  `VQ_ASSERT_KNOWN(a_state_decision_known, clk_i, rst_ni, decision_q)
  `VQ_ASSERT_KNOWN(a_state_write_known, clk_i, rst_ni, write ? write_word : '0)

endmodule
