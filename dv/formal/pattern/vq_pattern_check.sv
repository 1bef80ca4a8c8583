module vq_pattern_check
  import vq_pkg::*, vq_cfg_pkg::*, vq_pattern_pkg::*, vq_pattern_ref_pkg::*;
#(
    // the momentum control word, whose episodes keep no L - S
    localparam int unsigned MOMENTUM_BITS = PAT_WAYS * (PARTICIPANT_W + SYMBOL_W + 2 * (1 + GEN_W + 2 * CLOCK_W)),
    parameter int unsigned ALIGN = PDIR_LATENCY + SKETCH_LATENCY,
    // stages of the RAM writes, counted from the slot's arrival
    parameter int unsigned CONTROL_STAGE = 8,
    parameter int unsigned TOTALS_STAGE = 11,
    parameter int unsigned FIRED_STAGE = 15,
    parameter int unsigned MOMENTUM_CONTROL_STAGE = 8,
    parameter int unsigned MOMENTUM_TOTALS_STAGE = 11,
    parameter int unsigned MOMENTUM_FIRED_STAGE = 15
) (
    input logic           clk_i,
    input logic           rst_ni,
    input vq_cfg_t        cfg_pending_i,
    input logic           cfg_load_i,
    input vq_slot_t       slot_i,
    input logic           suspect_after_i,
    input vq_pat_result_t result_i,
    input vq_tbl_resp_t   tbl_resp_i,
    input logic           eviction_i,
    input logic           momentum_eviction_i,

    // RAM write ports of the pair table
    input logic                            control_we_i,
    input logic        [    PAT_SET_W-1:0] control_addr_i,
    input pat_set_t                        control_data_i,
    input logic                            totals_we_i,
    input logic        [PAT_EPISODE_W-1:0] totals_addr_i,
    input pat_totals_t                     totals_data_i,
    input logic                            fired_we_i,
    input logic        [PAT_EPISODE_W-1:0] fired_addr_i,
    input logic        [              1:0] fired_data_i,

    // RAM write ports of the momentum table
    input logic                                 momentum_control_we_i,
    input logic             [    PAT_SET_W-1:0] momentum_control_addr_i,
    input logic             [MOMENTUM_BITS-1:0] momentum_control_data_i,
    input logic                                 momentum_totals_we_i,
    input logic             [PAT_EPISODE_W-1:0] momentum_totals_addr_i,
    input momentum_totals_t                     momentum_totals_data_i,
    input logic                                 momentum_fired_we_i,
    input logic             [PAT_EPISODE_W-1:0] momentum_fired_addr_i,
    input logic                                 momentum_fired_data_i,

    output logic [31:0] ref_evictions_o,
    output logic [31:0] dut_evictions_o,
    output logic [31:0] trades_o,
    output logic [31:0] pulls_o,
    output logic [31:0] spoofs_o,
    output logic [31:0] layers_o,
    output logic [31:0] reads_o,
    output logic [31:0] open_reads_o,
    output logic [31:0] pending_reads_o,
    output logic [31:0] ref_momentum_evictions_o,
    output logic [31:0] dut_momentum_evictions_o,
    output logic [31:0] drives_o,
    output logic [31:0] exits_o,
    output logic [31:0] momentum_o
);

  localparam int unsigned DEPTH = ALIGN + 1;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  vq_pat_result_t expected;
  vq_tbl_resp_t   expected_resp;
  logic           eviction;
  logic           trade;
  logic           withdrawn;
  logic           momentum_eviction;
  logic           exit;

  ref_state_t     state;

  vq_pattern_ref u_ref (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_pending_i      (cfg_pending_i),
      .cfg_load_i         (cfg_load_i),
      .slot_i             (slot_i),
      .suspect_after_i    (suspect_after_i),
      .result_o           (expected),
      .tbl_resp_o         (expected_resp),
      .eviction_o         (eviction),
      .momentum_eviction_o(momentum_eviction),
      .trade_o            (trade),
      .withdrawn_o        (withdrawn),
      .exit_o             (exit),
      .state_o            (state)
  );

  // expected results, delayed to the cycle the tracker gives them
  vq_pat_result_t [ALIGN-1:0] line_q;
  logic           [ALIGN-1:0] line_valid_q;
  logic           [ALIGN-1:0] line_eviction_q;
  logic           [ALIGN-1:0] line_momentum_eviction_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q                   <= '0;
      line_valid_q             <= '0;
      line_eviction_q          <= '0;
      line_momentum_eviction_q <= '0;
    end else begin
      line_q                   <= {line_q[ALIGN-2:0], expected};
      line_valid_q             <= {line_valid_q[ALIGN-2:0], 1'b1};
      line_eviction_q          <= {line_eviction_q[ALIGN-2:0], eviction};
      line_momentum_eviction_q <= {line_momentum_eviction_q[ALIGN-2:0], momentum_eviction};
    end
  end

  // expected table responses in order, each due within ALIGN cycles
  logic [TBL_DATA_W-1:0] resp_data_q[DEPTH];
  logic [          31:0] resp_time_q[DEPTH];
  logic [     PTR_W-1:0] head_q;
  logic [     PTR_W-1:0] tail_q;
  logic [       PTR_W:0] count_q;
  logic [          31:0] cycle_q;
  logic                  pop;

  assign pop = tbl_resp_i.valid && (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < DEPTH; i++) begin
        resp_data_q[i] <= '0;
        resp_time_q[i] <= '0;
      end
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (expected_resp.valid) begin
        resp_data_q[tail_q] <= expected_resp.data;
        resp_time_q[tail_q] <= cycle_q;
        tail_q <= (32'(tail_q) == DEPTH - 1) ? '0 : tail_q + PTR_W'(1);
      end
      if (pop) begin
        head_q <= (32'(head_q) == DEPTH - 1) ? '0 : head_q + PTR_W'(1);
      end
      count_q <= count_q + (PTR_W + 1)'(expected_resp.valid) - (PTR_W + 1)'(pop);
    end
  end

  // event counts, of the reference and of the tracker
  logic [31:0] ref_evictions_q;
  logic [31:0] aligned_evictions_q;
  logic [31:0] dut_evictions_q;
  logic [31:0] ref_momentum_evictions_q;
  logic [31:0] dut_momentum_evictions_q;
  logic [31:0] trades_q;
  logic [31:0] pulls_q;
  logic [31:0] spoofs_q;
  logic [31:0] layers_q;
  logic [31:0] drives_q;
  logic [31:0] exits_q;
  logic [31:0] momentum_q;
  logic [31:0] reads_q;
  logic [31:0] open_reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_evictions_q          <= '0;
      aligned_evictions_q      <= '0;
      dut_evictions_q          <= '0;
      ref_momentum_evictions_q <= '0;
      dut_momentum_evictions_q <= '0;
      trades_q                 <= '0;
      pulls_q                  <= '0;
      spoofs_q                 <= '0;
      layers_q                 <= '0;
      drives_q                 <= '0;
      exits_q                  <= '0;
      momentum_q               <= '0;
      reads_q                  <= '0;
      open_reads_q             <= '0;
    end else begin
      ref_evictions_q          <= ref_evictions_q + 32'(eviction);
      aligned_evictions_q      <= aligned_evictions_q + 32'(line_eviction_q[ALIGN-1]);
      dut_evictions_q          <= dut_evictions_q + 32'(eviction_i);
      ref_momentum_evictions_q <= ref_momentum_evictions_q + 32'(momentum_eviction);
      dut_momentum_evictions_q <= dut_momentum_evictions_q + 32'(momentum_eviction_i);
      trades_q                 <= trades_q + 32'(trade);
      pulls_q                  <= pulls_q + 32'(withdrawn);
      spoofs_q                 <= spoofs_q + 32'(expected.raised[0]);
      layers_q                 <= layers_q + 32'(expected.raised[1]);
      drives_q                 <= drives_q + 32'(u_ref.drive);
      exits_q                  <= exits_q + 32'(exit);
      momentum_q               <= momentum_q + 32'(expected.raised[2]);
      reads_q                  <= reads_q + 32'(expected_resp.valid);
      open_reads_q             <= open_reads_q + 32'(expected_resp.data[0]);
    end
  end

  assign ref_evictions_o          = ref_evictions_q;
  assign dut_evictions_o          = dut_evictions_q;
  assign ref_momentum_evictions_o = ref_momentum_evictions_q;
  assign dut_momentum_evictions_o = dut_momentum_evictions_q;
  assign trades_o                 = trades_q;
  assign pulls_o                  = pulls_q;
  assign spoofs_o                 = spoofs_q;
  assign layers_o                 = layers_q;
  assign drives_o                 = drives_q;
  assign exits_o                  = exits_q;
  assign momentum_o               = momentum_q;
  assign reads_o                  = reads_q;
  assign open_reads_o             = open_reads_q;
  assign pending_reads_o          = 32'(count_q);

  // properties
  logic result_ok;
  logic resp_ok;
  logic resp_due_ok;
  logic eviction_ok;

  assign result_ok = line_valid_q[ALIGN-1] ? (result_i == line_q[ALIGN-1]) :
      ((result_i.kind == SLOT_EMPTY) && (result_i.raised == '0));
  assign resp_ok = !tbl_resp_i.valid || ((count_q != '0) && (tbl_resp_i.data == resp_data_q[head_q]));
  assign resp_due_ok = (count_q == '0) || ((cycle_q - resp_time_q[head_q]) <= ALIGN);

  // evictions of the reference not yet pulsed by the tracker, which must
  // never go below zero nor exceed those of the last ALIGN slots; a small
  // difference keeps the 32-bit counts out of the proof
  logic signed [PTR_W+1:0] unmatched_q;
  logic        [  PTR_W:0] recent;

  always_comb begin
    recent = '0;
    for (int i = 0; i < ALIGN; i++) recent += (PTR_W + 1)'(line_eviction_q[i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unmatched_q <= '0;
    end else begin
      unmatched_q <= unmatched_q + (PTR_W + 2)'(eviction) - (PTR_W + 2)'(eviction_i);
    end
  end

  assign eviction_ok = (unmatched_q >= 0) && (unmatched_q <= $signed({1'b0, recent}));

  logic signed [PTR_W+1:0] momentum_unmatched_q;
  logic        [  PTR_W:0] momentum_recent;
  logic                    momentum_eviction_ok;

  always_comb begin
    momentum_recent = '0;
    for (int i = 0; i < ALIGN; i++) begin
      momentum_recent += (PTR_W + 1)'(line_momentum_eviction_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      momentum_unmatched_q <= '0;
    end else begin
      momentum_unmatched_q <= momentum_unmatched_q + (PTR_W + 2)'(momentum_eviction) -
          (PTR_W + 2)'(momentum_eviction_i);
    end
  end

  assign momentum_eviction_ok = (momentum_unmatched_q >= 0) && (momentum_unmatched_q <= $signed(
      {1'b0, momentum_recent}
  ));

  // states after the slots before, to meet each RAM write of their slot
  localparam int unsigned HISTORY = FIRED_STAGE - 1;

  ref_state_t history_q[HISTORY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < HISTORY; i++) history_q[i] <= '0;
    end else begin
      history_q[0] <= state;
      for (int i = 1; i < HISTORY; i++) history_q[i] <= history_q[i-1];
    end
  end

  // momentum words as the RAMs hold them, without L - S
  typedef struct packed {
    logic               opened;
    logic [GEN_W-1:0]   gen;
    logic [CLOCK_W-1:0] start;
    logic [CLOCK_W-1:0] deadline;
  } momentum_episode_word_t;

  typedef struct packed {
    logic [PARTICIPANT_W-1:0]     participant;
    logic [SYMBOL_W-1:0]          symbol;
    momentum_episode_word_t [1:0] episode;
  } momentum_way_word_t;

  typedef momentum_way_word_t [PAT_WAYS-1:0] momentum_set_word_t;

  function automatic pat_set_t momentum_word(input momentum_set_word_t word);
    pat_set_t result;
    result = '0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      result[w].participant = word[w].participant;
      result[w].symbol = word[w].symbol;
      for (int e = 0; e < 2; e++) begin
        result[w].episode[e].opened = word[w].episode[e].opened;
        result[w].episode[e].gen = word[w].episode[e].gen;
        result[w].episode[e].start = word[w].episode[e].start;
        result[w].episode[e].deadline = word[w].episode[e].deadline;
      end
    end
    return result;
  endfunction

  // An episode reads open by its stored fields when it is opened, of its
  // symbol's generation and due within 2^31 ns.
  function automatic logic stored_open(input pat_episode_t got, input logic [GEN_W-1:0] generation,
                                       input ref_time_t now);
    logic [CLOCK_W-1:0] remaining;
    remaining = got.deadline - CLOCK_W'(now);
    return got.opened && (got.gen == generation) && (remaining[CLOCK_W-1:SPAN_W] == '0);
  endfunction

  // An episode that the reference holds open is written exactly. One that it
  // holds closed must read closed by the stored fields, so the scrubber may
  // leave it or clear it.
  function automatic logic control_matches(input pat_set_t word, input ref_control_set_t expected,
                                           input ref_generations_t generation,
                                           input ref_time_t now);
    logic         ok;
    ref_control_t want;
    pat_episode_t got;
    ok = 1'b1;
    for (int w = 0; w < PAT_WAYS; w++) begin
      for (int e = 0; e < 2; e++) begin
        want = expected[w].episode[e];
        got  = word[w].episode[e];
        if (control_open(want, now)) begin
          ok &= got.opened && (got.gen == want.generation) &&
              (word[w].participant == PARTICIPANT_W'(expected[w].participant)) &&
              (word[w].symbol == SYMBOL_W'(expected[w].symbol)) &&
              (got.start == CLOCK_W'(want.start)) &&
              (got.last == OFFSET_W'(want.last - want.start)) &&
              (got.deadline == CLOCK_W'(want.deadline));
        end else begin
          ok &= !stored_open(got, generation[word[w].symbol], now);
        end
      end
    end
    return ok;
  endfunction

  // episodes are addressed by set, way and trade side
  function automatic ref_episode_t episode_at(input ref_state_t after,
                                              input logic [PAT_EPISODE_W-1:0] address);
    return after.spoof[address[PAT_EPISODE_W-1-:PAT_SET_W]][address[PAT_WAY_W:1]].episode[address[0]];
  endfunction

  ref_state_t   control_after;
  ref_state_t   totals_after;
  ref_state_t   fired_after;
  ref_episode_t totals_want;
  ref_episode_t fired_want;
  pat_totals_t  totals_expected;
  logic         control_ok;
  logic         totals_ok;
  logic         fired_ok;

  assign control_after = history_q[CONTROL_STAGE-2];
  assign totals_after = history_q[TOTALS_STAGE-2];
  assign fired_after = history_q[FIRED_STAGE-2];
  assign totals_want = episode_at(totals_after, totals_addr_i);
  assign fired_want = episode_at(fired_after, fired_addr_i);

  always_comb begin
    totals_expected.traded = totals_want.traded;
    totals_expected.pulled = totals_want.pulled;
    totals_expected.orders = totals_want.orders;
    totals_expected.level_map = totals_want.level_map;
  end

  assign control_ok = !control_we_i || control_matches(
      control_data_i,
      spoof_control(
          control_after.spoof[control_addr_i]
      ),
      control_after.generation,
      control_after.now
  );
  assign totals_ok = !totals_we_i || !episode_open(
      totals_want, totals_after.now
  ) || (totals_data_i == totals_expected);
  assign fired_ok = !fired_we_i || !episode_open(
      fired_want, fired_after.now
  ) || (fired_data_i == fired_want.fired);

  function automatic ref_momentum_t momentum_at(input ref_state_t after,
                                                input logic [PAT_EPISODE_W-1:0] address);
    return after.momentum[address[PAT_EPISODE_W-1-:PAT_SET_W]][address[PAT_WAY_W:1]].episode[address[0]];
  endfunction

  ref_state_t       momentum_control_after;
  ref_state_t       momentum_totals_after;
  ref_state_t       momentum_fired_after;
  ref_momentum_t    momentum_totals_want;
  ref_momentum_t    momentum_fired_want;
  momentum_totals_t momentum_totals_expected;
  logic             momentum_control_ok;
  logic             momentum_totals_ok;
  logic             momentum_fired_ok;

  assign momentum_control_after = history_q[MOMENTUM_CONTROL_STAGE-2];
  assign momentum_totals_after = history_q[MOMENTUM_TOTALS_STAGE-2];
  assign momentum_fired_after = history_q[MOMENTUM_FIRED_STAGE-2];
  assign momentum_totals_want = momentum_at(momentum_totals_after, momentum_totals_addr_i);
  assign momentum_fired_want = momentum_at(momentum_fired_after, momentum_fired_addr_i);

  always_comb begin
    momentum_totals_expected.drive_reference = momentum_totals_want.drive_reference;
    momentum_totals_expected.exit_reference = momentum_totals_want.exit_reference;
    momentum_totals_expected.exit_valid = momentum_totals_want.exit_valid;
    momentum_totals_expected.peak = momentum_totals_want.peak;
    momentum_totals_expected.drives = momentum_totals_want.drives;
    momentum_totals_expected.exited = momentum_totals_want.exited;
  end

  assign momentum_control_ok = !momentum_control_we_i || control_matches(
      momentum_word(
          momentum_set_word_t'(momentum_control_data_i)
      ),
      momentum_control(
          momentum_control_after.momentum[momentum_control_addr_i]
      ),
      momentum_control_after.generation,
      momentum_control_after.now
  );
  assign momentum_totals_ok = !momentum_totals_we_i || !momentum_open(
      momentum_totals_want, momentum_totals_after.now
  ) || (momentum_totals_data_i == momentum_totals_expected);
  assign momentum_fired_ok = !momentum_fired_we_i || !momentum_open(
      momentum_fired_want, momentum_fired_after.now
  ) || (momentum_fired_data_i == momentum_fired_want.fired);

`ifdef FORMAL
  a_result :
  assert property (@(posedge clk_i) !rst_ni || result_ok);
  a_resp :
  assert property (@(posedge clk_i) !rst_ni || resp_ok);
  a_resp_due :
  assert property (@(posedge clk_i) !rst_ni || resp_due_ok);
  a_eviction :
  assert property (@(posedge clk_i) !rst_ni || eviction_ok);
  a_control :
  assert property (@(posedge clk_i) !rst_ni || control_ok);
  a_totals :
  assert property (@(posedge clk_i) !rst_ni || totals_ok);
  a_fired :
  assert property (@(posedge clk_i) !rst_ni || fired_ok);
  a_momentum_eviction :
  assert property (@(posedge clk_i) !rst_ni || momentum_eviction_ok);
  a_momentum_control :
  assert property (@(posedge clk_i) !rst_ni || momentum_control_ok);
  a_momentum_totals :
  assert property (@(posedge clk_i) !rst_ni || momentum_totals_ok);
  a_momentum_fired :
  assert property (@(posedge clk_i) !rst_ni || momentum_fired_ok);
`else
  int unsigned failures = 0;
  vq_pat_result_t want;

  assign want = line_q[ALIGN-1];

  a_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_ok)
  else begin
    failures++;
    $error(
        "%m: result differs: kind %0d index %0d raised %b evidence %h, expected kind %0d index %0d raised %b evidence %h",
        $sampled(result_i.kind), $sampled(result_i.index), $sampled(result_i.raised),
        $sampled(result_i.evidence), $sampled(want.kind), $sampled(want.index),
        $sampled(want.raised), $sampled(want.evidence));
  end

  a_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_ok)
  else begin
    failures++;
    $error("%m: table response %h, expected %h (%0d pending)", $sampled(tbl_resp_i.data),
           $sampled(resp_data_q[head_q]), $sampled(count_q));
  end

  a_resp_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_due_ok)
  else begin
    failures++;
    $error("%m: table response missing %0d cycles after its read",
           $sampled(cycle_q - resp_time_q[head_q]));
  end

  a_eviction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eviction_ok)
  else begin
    failures++;
    $error("%m: %0d eviction pulses, expected %0d to %0d", $sampled(dut_evictions_q),
           $sampled(aligned_evictions_q), $sampled(ref_evictions_q));
  end

  a_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) control_ok)
  else begin
    failures++;
    $error("%m: control word of set %0d differs from the reference at clock %0d",
           $sampled(control_addr_i), $sampled(control_after.now));
  end

  a_totals :
  assert property (@(posedge clk_i) disable iff (!rst_ni) totals_ok)
  else begin
    failures++;
    $error("%m: totals of episode %0d written %h, expected %h", $sampled(totals_addr_i),
           $sampled(totals_data_i), $sampled(totals_expected));
  end

  a_fired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fired_ok)
  else begin
    failures++;
    $error("%m: fired bits of episode %0d written %b, expected %b", $sampled(fired_addr_i),
           $sampled(fired_data_i), $sampled(fired_want.fired));
  end

  a_momentum_eviction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) momentum_eviction_ok)
  else begin
    failures++;
    $error("%m: %0d momentum eviction pulses, expected %0d", $sampled(dut_momentum_evictions_q),
           $sampled(ref_momentum_evictions_q));
  end

  a_momentum_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) momentum_control_ok)
  else begin
    failures++;
    $error("%m: momentum control word of set %0d differs from the reference at clock %0d",
           $sampled(momentum_control_addr_i), $sampled(momentum_control_after.now));
  end

  a_momentum_totals :
  assert property (@(posedge clk_i) disable iff (!rst_ni) momentum_totals_ok)
  else begin
    failures++;
    $error("%m: momentum totals of episode %0d written %h, expected %h",
           $sampled(momentum_totals_addr_i), $sampled(momentum_totals_data_i),
           $sampled(momentum_totals_expected));
  end

  a_momentum_fired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) momentum_fired_ok)
  else begin
    failures++;
    $error("%m: momentum fired bit of episode %0d written %b, expected %b",
           $sampled(momentum_fired_addr_i), $sampled(momentum_fired_data_i),
           $sampled(momentum_fired_want.fired));
  end
`endif

endmodule
