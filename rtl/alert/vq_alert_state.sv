`include "vq_assert.svh"

module vq_alert_state
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // stage 0
    input  logic                                   event_i,
    input  logic                                   read_i,
    input  logic               [PARTICIPANT_W-1:0] participant_i,
    // stage 1
    input  logic               [       TIME_W-1:0] stream_time_i,
    input  vq_rate_cfg_t                           rate_cfg_i,
    input  logic               [      CLASSES-1:0] class_enable_i,
    // stage 4
    input  logic               [       PAIR_FWD:1] pair_source_i,
    input  logic                                   pair_bit_i,
    // stage 5
    input  logic               [      CLASSES-1:0] on_i,
    input  logic               [      CLASSES-1:0] off_i,
    input  logic                                   blocked_i,
    input  logic                                   full_i,
    // stage 6
    output vq_alert_decision_t                     decision_o,
    output logic                                   pair_bit_o,
    // stage 8
    output logic               [      CLASSES-1:0] read_state_o,
    output logic               [       TIME_W-1:0] read_time_o,
    output logic                                   init_done_o
);

  localparam int unsigned STAGE_GATHER = STAGE_DECIDE - 1;
  localparam int unsigned STAGE_TIME = STAGE_STATE_WRITE - 1;
  localparam int unsigned LAST = STAGE_GATHER + STATE_FWD;

  typedef logic signed [RATE_W-1:0] rate_t;

  typedef struct packed {
    logic [STATE_BITS-1:0] bits;
    logic [TIME_W-1:0]     time_ns;
  } word_t;

  function automatic rate_t widen(input logic [LAG_W-1:0] value);
    return rate_t'({{(RATE_W - LAG_W) {1'b0}}, value});
  endfunction

  function automatic logic [LAG_W-1:0] clamp(input rate_t value);
    return (value < 0) ? '0 : value[LAG_W-1:0];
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
  logic                     event_q      [1:STAGE_STATE_WRITE];
  logic                     live_q       [                1:2];
  logic [PARTICIPANT_W-1:0] participant_q[1:STAGE_STATE_WRITE];
  logic [      STATE_FWD:1] source_q     [       1:STAGE_TIME];

  // stage 0: nearest older event of the same participant
  logic [      STATE_FWD:1] hit;

  always_comb begin
    for (int d = 1; d <= STATE_FWD; d++) begin
      hit[d] = event_q[d] && participant_q[d] == participant_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= STAGE_STATE_WRITE; k++) begin
        event_q[k] <= 1'b0;
        participant_q[k] <= '0;
      end
      for (int k = 1; k <= STAGE_TIME; k++) begin
        source_q[k] <= '0;
      end
      live_q[1] <= 1'b0;
      live_q[2] <= 1'b0;
    end else begin
      event_q[1] <= event_i;
      participant_q[1] <= participant_i;
      source_q[1] <= hit & (~hit + 1'b1);
      live_q[1] <= !sweep_q;
      live_q[2] <= live_q[1];
      for (int k = 2; k <= STAGE_STATE_WRITE; k++) begin
        event_q[k] <= event_q[k-1];
        participant_q[k] <= participant_q[k-1];
      end
      for (int k = 2; k <= STAGE_TIME; k++) begin
        source_q[k] <= source_q[k-1];
      end
    end
  end

  // per-slot values of the rate limit
  logic [ TIME_W-1:0] time_q  [ 2:STATE_FWD+1];
  logic [       31:0] token_q [ 2:STATE_FWD+1];
  logic [  TAU_W-1:0] tau_q   [2:STAGE_DECIDE];
  logic               zero_q  [2:STAGE_DECIDE];
  logic [CLASSES-1:0] enable_q[2:STAGE_DECIDE];

  always_ff @(posedge clk_i) begin
    time_q[2] <= stream_time_i;
    token_q[2] <= rate_cfg_i.token_ns;
    tau_q[2] <= rate_cfg_i.tau;
    zero_q[2] <= rate_cfg_i.depth_zero;
    enable_q[2] <= class_enable_i;
    for (int k = 3; k <= STATE_FWD + 1; k++) begin
      time_q[k]  <= time_q[k-1];
      token_q[k] <= token_q[k-1];
    end
    for (int k = 3; k <= STAGE_DECIDE; k++) begin
      tau_q[k] <= tau_q[k-1];
      zero_q[k] <= zero_q[k-1];
      enable_q[k] <= enable_q[k-1];
    end
  end

  // stage 1: distance in stream time to the source event, and t + TOKEN_NS
  logic [TIME_W-1:0] source_time;
  logic [      31:0] source_token;
  logic [      32:0] delta_low_q;
  logic [      31:0] delta_high_q;
  logic [      31:0] source_token_q;
  logic [      32:0] due_low_q;

  always_comb begin
    source_time  = '0;
    source_token = '0;
    for (int d = 1; d <= STATE_FWD; d++) begin
      if (source_q[1][d]) begin
        source_time  = source_time | time_q[1+d];
        source_token = source_token | token_q[1+d];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delta_low_q <= {1'b0, stream_time_i[31:0]} - {1'b0, source_time[31:0]};
    delta_high_q <= stream_time_i[63:32] - source_time[63:32];
    source_token_q <= source_token;
    due_low_q <= {1'b0, stream_time_i[31:0]} + {1'b0, rate_cfg_i.token_ns};
  end

  // stage 2: saturated distance
  logic [       31:0] delta_high;
  logic [DELTA_W-1:0] delta_q;
  logic [       31:0] source_token_3_q;
  logic [ TIME_W-1:0] due_q            [3:STAGE_TIME];

  assign delta_high = delta_high_q - 32'(delta_low_q[32]);

  always_ff @(posedge clk_i) begin
    if (delta_high[31:DELTA_W-32] != '0) begin
      delta_q <= '1;
    end else begin
      delta_q <= {delta_high[DELTA_W-33:0], delta_low_q[31:0]};
    end
    source_token_3_q <= source_token_q;
    due_q[3] <= {time_q[2][63:32] + 32'(due_low_q[32]), due_low_q[31:0]};
    for (int k = 4; k <= STAGE_TIME; k++) begin
      due_q[k] <= due_q[k-1];
    end
  end

  // stage 3: offsets and limits for the two outcomes of the source event
  rate_t delta_wide;
  rate_t token_wide;
  rate_t tau_wide;
  rate_t offset_taken_q[STAGE_GATHER:STAGE_DECIDE];
  rate_t offset_idle_q [STAGE_GATHER:STAGE_DECIDE];
  rate_t limit_taken_q [STAGE_GATHER:STAGE_DECIDE];
  rate_t limit_idle_q  [STAGE_GATHER:STAGE_DECIDE];

  assign delta_wide = rate_t'({{(RATE_W - DELTA_W) {1'b0}}, delta_q});
  assign token_wide = rate_t'({{(RATE_W - 32) {1'b0}}, source_token_3_q});
  assign tau_wide   = rate_t'({{(RATE_W - TAU_W) {1'b0}}, tau_q[3]});

  always_ff @(posedge clk_i) begin
    offset_taken_q[STAGE_GATHER] <= token_wide - delta_wide;
    offset_idle_q[STAGE_GATHER]  <= -delta_wide;
    limit_taken_q[STAGE_GATHER]  <= tau_wide + delta_wide - token_wide;
    limit_idle_q[STAGE_GATHER]   <= tau_wide + delta_wide;
    offset_taken_q[STAGE_DECIDE] <= offset_taken_q[STAGE_GATHER];
    offset_idle_q[STAGE_DECIDE]  <= offset_idle_q[STAGE_GATHER];
    limit_taken_q[STAGE_DECIDE]  <= limit_taken_q[STAGE_GATHER];
    limit_idle_q[STAGE_DECIDE]   <= limit_idle_q[STAGE_GATHER];
  end

  // state ram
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

  // stages 2 and 3: lag of the stored schedule time behind stream time
  word_t                  ram_word;
  logic  [          32:0] lag_low_q;
  logic  [    TIME_W-1:0] ram_time_q[  3:STAGE_TIME];
  logic  [STATE_BITS-1:0] ram_bits_q[3:STAGE_GATHER];
  logic  [          32:0] lag_high;
  logic  [     LAG_W-1:0] ram_lag_q;

  assign ram_word = live_q[2] ? read_word : '0;
  assign lag_high = {1'b0, ram_time_q[3][63:32]} - {1'b0, time_q[3][63:32]} - 33'(lag_low_q[32]);

  always_ff @(posedge clk_i) begin
    lag_low_q <= {1'b0, ram_word.time_ns[31:0]} - {1'b0, time_q[2][31:0]};
    ram_time_q[3] <= ram_word.time_ns;
    ram_bits_q[3] <= ram_word.bits;
    ram_bits_q[STAGE_GATHER] <= ram_bits_q[3];
    for (int k = 4; k <= STAGE_TIME; k++) begin
      ram_time_q[k] <= ram_time_q[k-1];
    end
    if (lag_high[32]) begin
      ram_lag_q <= '0;
    end else if (lag_high[31:LAG_W-32] != '0) begin
      ram_lag_q <= '1;
    end else begin
      ram_lag_q <= {lag_high[LAG_W-33:0], lag_low_q[31:0]};
    end
  end

  // results of decided events, kept for forwarding
  logic  [     LAG_W-1:0] lag_q           [                  STAGE_QUEUE:LAST];
  logic                   taken_q         [                  STAGE_QUEUE:LAST];
  logic  [STATE_BITS-1:0] bits_q          [                  STAGE_QUEUE:LAST];
  logic                   pair_q          [STAGE_QUEUE:STAGE_QUEUE+PAIR_FWD-2];

  // stage 4: state from an older event two or more slots ahead, or from the ram
  logic  [   STATE_FWD:2] far;
  logic  [     LAG_W-1:0] far_lag;
  logic                   far_taken;
  logic  [STATE_BITS-1:0] far_bits;
  logic                   far_pair;
  rate_t                  far_sum;
  logic  [     LAG_W-1:0] lag_pre_q;
  logic  [STATE_BITS-1:0] bits_pre_q;
  logic                   pair_pre_q;
  logic                   adjacent_q;
  logic                   pair_adjacent_q;

  assign far = source_q[STAGE_GATHER][STATE_FWD:2];

  always_comb begin
    far_lag   = '0;
    far_taken = 1'b0;
    far_bits  = '0;
    far_pair  = 1'b0;
    for (int d = 2; d <= STATE_FWD; d++) begin
      if (far[d]) begin
        far_lag   = far_lag | lag_q[STAGE_GATHER+d];
        far_taken = far_taken | taken_q[STAGE_GATHER+d];
        far_bits  = far_bits | bits_q[STAGE_GATHER+d];
      end
    end
    for (int d = 2; d <= PAIR_FWD; d++) begin
      if (pair_source_i[d]) begin
        far_pair = far_pair | pair_q[STAGE_GATHER+d];
      end
    end
    far_sum = widen(far_lag) +
        (far_taken ? offset_taken_q[STAGE_GATHER] : offset_idle_q[STAGE_GATHER]);
  end

  always_ff @(posedge clk_i) begin
    lag_pre_q <= (|far) ? clamp(far_sum) : ram_lag_q;
    bits_pre_q <= (|far) ? far_bits : ram_bits_q[STAGE_GATHER];
    pair_pre_q <= (|pair_source_i[PAIR_FWD:2]) ? far_pair : pair_bit_i;
    adjacent_q <= source_q[STAGE_GATHER][1];
    pair_adjacent_q <= pair_source_i[1];
  end

  // stage 5: decision; the loop through the previous slot's result closes here
  rate_t                            sum_taken;
  rate_t                            sum_idle;
  rate_t                            lag_sum;
  logic               [  LAG_W-1:0] lag_in;
  logic                             allowed;
  logic               [CLASSES-1:0] state_in;
  logic               [CLASSES-1:0] mask;
  logic               [CLASSES-1:0] clear;
  logic               [CLASSES-1:0] state_out;
  logic                             raise;
  logic                             taken;
  vq_alert_decision_t               decision;

  always_comb begin
    sum_taken = widen(lag_q[STAGE_QUEUE]) + offset_taken_q[STAGE_DECIDE];
    sum_idle  = widen(lag_q[STAGE_QUEUE]) + offset_idle_q[STAGE_DECIDE];
    lag_sum   = taken_q[STAGE_QUEUE] ? sum_taken : sum_idle;
    if (adjacent_q) begin
      lag_in = clamp(lag_sum);
      allowed = taken_q[STAGE_QUEUE] ? (widen(lag_q[STAGE_QUEUE]) <= limit_taken_q[STAGE_DECIDE]) :
          (widen(lag_q[STAGE_QUEUE]) <= limit_idle_q[STAGE_DECIDE]);
      state_in[STATE_BITS-1:0] = bits_q[STAGE_QUEUE];
    end else begin
      lag_in = lag_pre_q;
      allowed = lag_pre_q <= LAG_W'(tau_q[STAGE_DECIDE]);
      state_in[STATE_BITS-1:0] = bits_pre_q;
    end
    state_in[CLASS_PAIR] = pair_adjacent_q ? pair_q[STAGE_QUEUE] : pair_pre_q;
    allowed = allowed && !zero_q[STAGE_DECIDE];

    mask = enable_q[STAGE_DECIDE] & ~state_in & on_i;
    clear = enable_q[STAGE_DECIDE] & state_in & off_i;
    raise = event_q[STAGE_DECIDE] && (|mask);
    taken = raise && !blocked_i && allowed && !full_i;

    decision.queued = taken;
    decision.suppressed_symbol = raise && blocked_i;
    decision.suppressed_rate = raise && !blocked_i && !allowed;
    decision.dropped = raise && !blocked_i && allowed && full_i;
    decision.mask = mask;
    state_out = (state_in & ~clear) | (taken ? mask : '0);
  end

  vq_alert_decision_t    decision_q;
  logic [CLASSES-1:0]    state_in_q[STAGE_QUEUE:STAGE_STATE_WRITE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else begin
      decision_q <= event_q[STAGE_DECIDE] ? decision : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    lag_q[STAGE_QUEUE] <= lag_in;
    taken_q[STAGE_QUEUE] <= taken;
    bits_q[STAGE_QUEUE] <= state_out[STATE_BITS-1:0];
    pair_q[STAGE_QUEUE] <= state_out[CLASS_PAIR];
    state_in_q[STAGE_QUEUE] <= state_in;
    for (int k = STAGE_QUEUE + 1; k <= LAST; k++) begin
      lag_q[k]   <= lag_q[k-1];
      taken_q[k] <= taken_q[k-1];
      bits_q[k]  <= bits_q[k-1];
    end
    for (int k = STAGE_QUEUE + 1; k <= STAGE_QUEUE + PAIR_FWD - 2; k++) begin
      pair_q[k] <= pair_q[k-1];
    end
    for (int k = STAGE_QUEUE + 1; k <= STAGE_STATE_WRITE; k++) begin
      state_in_q[k] <= state_in_q[k-1];
    end
  end

  assign decision_o = decision_q;
  assign pair_bit_o = pair_q[STAGE_QUEUE];

  // stages 6 and 7: schedule time T = max(T, t) + TOKEN_NS = t + lag + TOKEN_NS
  logic [      32:0] time_low_q;
  logic [TIME_W-1:0] time_new;
  logic [TIME_W-1:0] time_in;
  logic [TIME_W-1:0] time_out_q [STAGE_STATE_WRITE:STAGE_STATE_WRITE+STATE_FWD-1];

  always_ff @(posedge clk_i) begin
    time_low_q <= {1'b0, due_q[STAGE_QUEUE][31:0]} + {1'b0, lag_q[STAGE_QUEUE][31:0]};
  end

  always_comb begin
    time_new = {
      due_q[STAGE_TIME][63:32] + 32'(lag_q[STAGE_TIME][LAG_W-1:32]) + 32'(time_low_q[32]),
      time_low_q[31:0]
    };
    time_in = (|source_q[STAGE_TIME]) ? '0 : ram_time_q[STAGE_TIME];
    for (int d = 1; d <= STATE_FWD; d++) begin
      if (source_q[STAGE_TIME][d]) begin
        time_in = time_in | time_out_q[STAGE_TIME+d];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    time_out_q[STAGE_STATE_WRITE] <= taken_q[STAGE_TIME] ? time_new : time_in;
    for (int k = STAGE_STATE_WRITE + 1; k <= STAGE_STATE_WRITE + STATE_FWD - 1; k++) begin
      time_out_q[k] <= time_out_q[k-1];
    end
  end

  // stage 8: write back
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

  assign read_state_o = state_in_q[STAGE_STATE_WRITE];
  assign read_time_o  = time_out_q[STAGE_STATE_WRITE];

  `VQ_ASSERT_NEVER(a_state_write_in_sweep, clk_i, rst_ni, sweep_q && event_q[STAGE_STATE_WRITE])
  `VQ_ASSERT_NEVER(a_state_event_in_sweep, clk_i, rst_ni, sweep_q && event_i)
  `VQ_ASSERT(a_state_source_onehot, clk_i, rst_ni, $onehot0(source_q[1]))
  `VQ_ASSERT(a_state_far_lag_range, clk_i, rst_ni,
             event_q[STAGE_GATHER] && (|far) |-> far_sum < (rate_t'(1) <<< LAG_W))
  `VQ_ASSERT(a_state_lag_range, clk_i, rst_ni,
             event_q[STAGE_DECIDE] && adjacent_q |-> lag_sum < (rate_t'(1) <<< LAG_W))
  `VQ_ASSERT(a_state_stream_time_order, clk_i, rst_ni,
             event_q[2] && (|source_q[2]) |-> !delta_high[31])
  `VQ_ASSERT_NEVER(a_state_decision_exclusive, clk_i, rst_ni,
                   decision_q.queued && decision_q.dropped)
  `VQ_ASSERT_KNOWN(a_state_decision_known, clk_i, rst_ni, decision_q)
  `VQ_ASSERT_KNOWN(a_state_write_known, clk_i, rst_ni, write ? write_word : '0)

endmodule
