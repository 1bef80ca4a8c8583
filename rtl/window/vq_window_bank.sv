`include "vq_assert.svh"

module vq_window_bank
  import vq_pkg::*, vq_cfg_pkg::*, vq_window_pkg::*;
#(
    parameter int unsigned KEYS = 4096,
    parameter int unsigned LANES = 1,
    parameter int unsigned TAG_W = PANE_TAG_W,
    parameter int unsigned COUNT_W = PANE_COUNT_W,
    parameter int unsigned SUM_W = TOTAL_W,
    localparam int unsigned KEY_W = $clog2(KEYS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             req_valid_i,
    input logic [KEY_W-1:0] req_key_i,
    input logic [TAG_W-1:0] pane_i,

    output logic [LANES-1:0][COUNT_W-1:0] base_o,
    output logic                          link_o,

    input logic [LANES-1:0] inc_i,
    input logic [SUM_W-1:0] bias_i,

    output logic                                     upd_valid_o,
    output logic [LANES-1:0][PANES-1:0][COUNT_W-1:0] upd_pane_o,

    output logic                        res_valid_o,
    output logic [TAG_W-1:0]            res_tag_o,
    output logic [LANES-1:0][SUM_W-1:0] res_total_o,

    output logic init_done_o
);

  typedef logic [LANES-1:0][PANES-1:0][COUNT_W-1:0] panes_t;
  // a window holds at most 16 full pane counters, so a total with a bias of
  // the same bound carries only COUNT_W + 5 bits
  localparam int unsigned BIASED_W = (COUNT_W + PANE_IDX_W + 1 < SUM_W) ?
      COUNT_W + PANE_IDX_W + 1 : SUM_W;

  typedef logic [LANES-1:0][SUM_W-1:0] totals_t;
  typedef logic [LANES-1:0][COUNT_W-1:0] counts_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    panes_t           pane;
  } word_t;

  localparam int unsigned WORD_W = $bits(word_t);

  // slots of the panes that leave the window when a word tagged tag moves
  // on by step panes, all of them for a step of PANES or more
  function automatic logic [PANES-1:0] step_mask(input logic [PANE_IDX_W-1:0] tag_index,
                                                 input logic [TAG_W-1:0] step);
    logic [PANE_IDX_W-1:0] offset;
    for (int j = 0; j < PANES; j++) begin
      offset = PANE_IDX_W'(j) - tag_index - PANE_IDX_W'(1);
      step_mask[j] = (step >= TAG_W'(PANES)) || (TAG_W'(offset) < step);
    end
  endfunction

  // The same for a word tagged tag brought up to pane, without a subtract
  // over the whole tag. The step is below PANES when the upper bits of pane,
  // less the borrow out of the pane index, equal those of tag, and
  // pane_high_less1 is the upper part of pane less one, formed a cycle early.
  localparam int unsigned HIGH_W = TAG_W - PANE_IDX_W;

  function automatic logic [PANES-1:0] expire_mask(input logic [TAG_W-1:0] tag,
                                                   input logic [TAG_W-1:0] pane,
                                                   input logic [HIGH_W-1:0] pane_high_less1);
    logic [PANE_IDX_W-1:0] step_index;
    logic                  borrow;
    logic                  near;
    step_index = pane[PANE_IDX_W-1:0] - tag[PANE_IDX_W-1:0];
    borrow = pane[PANE_IDX_W-1:0] < tag[PANE_IDX_W-1:0];
    near = borrow ? (pane_high_less1 == tag[TAG_W-1:PANE_IDX_W]) :
                    (pane[TAG_W-1:PANE_IDX_W] == tag[TAG_W-1:PANE_IDX_W]);
    return step_mask(tag[PANE_IDX_W-1:0], near ? TAG_W'(step_index) : TAG_W'(PANES));
  endfunction

  // initialization sweep
  logic             init_done_q;
  logic [KEY_W-1:0] init_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_key_q  <= '0;
    end else if (!init_done_q) begin
      init_key_q <= init_key_q + KEY_W'(1);
      if (init_key_q == KEY_W'(KEYS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // stage registers, named by the cycle after the request that uses them
  logic                    s1_valid_q;
  logic                    s1_req_q;
  logic       [ KEY_W-1:0] s1_key_q;
  logic       [ TAG_W-1:0] s1_pane_q;
  logic       [ KEY_W-1:0] scrub_key_q;

  logic                    s2_valid_q;
  logic                    s2_req_q;
  logic       [ KEY_W-1:0] s2_key_q;
  logic       [ TAG_W-1:0] s2_pane_q;
  logic                    s2_snoop_q;
  logic       [ TAG_W-1:0] s2_step_ahead_q;
  word_t                   s2_word_q;

  logic                    s3_valid_q;
  logic                    s3_req_q;
  logic       [ KEY_W-1:0] s3_key_q;
  logic       [ TAG_W-1:0] s3_pane_q;
  logic       [HIGH_W-1:0] s3_pane_high_less1_q;
  logic                    s3_snoop_q;
  word_t                   s3_word_q;
  logic                    s3_same_key_q;
  logic                    s3_same_pane_q;
  logic                    s3_hit5_q;
  logic                    s3_hit6_q;
  logic       [ PANES-1:0] s3_mask_ahead_q;
  logic       [ PANES-1:0] s3_cur_q;

  logic                    s4_valid_q;
  logic                    s4_req_q;
  logic       [ KEY_W-1:0] s4_key_q;
  logic       [ TAG_W-1:0] s4_pane_q;
  panes_t                  s4_pane_count_q;
  logic                    s4_same_key_q;
  logic                    s4_link_q;
  counts_t                 s4_base_q;
  counts_t                 s4_base_plus1_q;
  logic       [ PANES-1:0] s4_mask_ahead_q;
  logic       [ PANES-1:0] s4_mask_word_q;
  logic       [ PANES-1:0] s4_keep_ahead_q;
  logic       [ PANES-1:0] s4_keep_word_q;
  logic       [ LANES-1:0] inc_q;

  logic                    s5_valid_q;
  logic                    s5_req_q;
  logic       [ KEY_W-1:0] s5_key_q;
  logic       [ TAG_W-1:0] s5_pane_q;
  panes_t                  s5_pane_count_q;
  redundant_t [ LANES-1:0] s5_part_q;

  logic                    s6_valid_q;
  logic                    s6_req_q;
  logic       [ KEY_W-1:0] s6_key_q;
  word_t                   s6_word_q;
  totals_t                 s6_total_q;

  logic       [WORD_W-1:0] ram_rdata;
  word_t                   ram_word;

  assign ram_word = word_t'(ram_rdata);

  // cycle 0: an access, or else the scrubber's next key
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_req_q    <= 1'b0;
      scrub_key_q <= '0;
    end else begin
      s1_valid_q <= init_done_q;
      s1_req_q   <= init_done_q && req_valid_i;
      if (init_done_q && !req_valid_i) begin
        scrub_key_q <= (scrub_key_q == KEY_W'(KEYS - 1)) ? '0 : scrub_key_q + KEY_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s1_key_q  <= req_valid_i ? req_key_i : scrub_key_q;
    s1_pane_q <= pane_i;
  end

  // cycle 1: address, and a copy of the write stage when it holds the key
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_req_q   <= 1'b0;
      s2_snoop_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_req_q   <= s1_req_q;
      s2_snoop_q <= s6_valid_q && (s6_key_q == s1_key_q);
    end
  end

  // the pane step from the access ahead is formed a cycle early, because a
  // subtract of the whole tag and the mask after it do not fit in cycle 2
  always_ff @(posedge clk_i) begin
    s2_key_q        <= s1_key_q;
    s2_pane_q       <= s1_pane_q;
    s2_step_ahead_q <= s1_pane_q - s2_pane_q;
    s2_word_q       <= s6_word_q;
  end

  // cycle 2: the same, and the key matches of cycle 3 against the accesses
  // that will then be one, two and three stages ahead
  logic hit6_s2;

  assign hit6_s2 = s6_valid_q && (s6_key_q == s2_key_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q     <= 1'b0;
      s3_req_q       <= 1'b0;
      s3_snoop_q     <= 1'b0;
      s3_same_key_q  <= 1'b0;
      s3_same_pane_q <= 1'b0;
      s3_hit5_q      <= 1'b0;
      s3_hit6_q      <= 1'b0;
    end else begin
      s3_valid_q     <= s2_valid_q;
      s3_req_q       <= s2_req_q;
      s3_snoop_q     <= hit6_s2 || s2_snoop_q;
      s3_same_key_q  <= s3_valid_q && (s3_key_q == s2_key_q);
      s3_same_pane_q <= (s3_pane_q == s2_pane_q);
      s3_hit5_q      <= s4_valid_q && (s4_key_q == s2_key_q);
      s3_hit6_q      <= s5_valid_q && (s5_key_q == s2_key_q);
    end
  end

  always_ff @(posedge clk_i) begin
    s3_key_q <= s2_key_q;
    s3_pane_q <= s2_pane_q;
    s3_pane_high_less1_q <= s2_pane_q[TAG_W-1:PANE_IDX_W] - HIGH_W'(1);
    s3_word_q <= hit6_s2 ? s6_word_q : s2_word_q;
    s3_mask_ahead_q <= step_mask(s3_pane_q[PANE_IDX_W-1:0], s2_step_ahead_q);
    // the current pane is decoded here so that cycle 3 starts its counter
    // selects from a register rather than a decoder with a wide fan-out
    for (int j = 0; j < PANES; j++) begin
      s3_cur_q[j] <= (s2_pane_q[PANE_IDX_W-1:0] == PANE_IDX_W'(j));
    end
  end

  // cycle 3: the newest copy of the word and its current-pane base. The tag
  // compare, the expiry mask and the base are formed for every source of the
  // word and selected after, so that the selects, which drive the whole word,
  // do not stand in front of them.
  typedef enum logic [1:0] {
    SOURCE_RAM    = 2'd0,
    SOURCE_COPY   = 2'd1,
    SOURCE_WRITE  = 2'd2,
    SOURCE_UPDATE = 2'd3
  } source_e;

  localparam int unsigned SOURCES = 4;

  source_e                          source_s3;
  word_t   [SOURCES-1:0]            source_word_s3;
  logic    [SOURCES-1:0]            source_fresh_s3;
  logic    [SOURCES-1:0][PANES-1:0] source_mask_s3;
  counts_t [SOURCES-1:0]            source_cur_s3;
  counts_t [SOURCES-1:0]            source_cur_plus1_s3;
  counts_t                          prev_cur_plus1_s3;
  counts_t                          base_plus1_s3;
  logic                             link_s3;
  word_t                            word_s3;
  logic                             fresh_s3;
  logic    [  PANES-1:0]            mask_word_s3;
  counts_t                          prev_cur_s3;
  counts_t                          base_s3;
  logic    [  TAG_W-1:0]            step_s3;

  assign link_s3 = s3_same_key_q && s3_same_pane_q;

  always_comb begin
    source_word_s3[SOURCE_RAM] = ram_word;
    source_word_s3[SOURCE_COPY] = s3_word_q;
    source_word_s3[SOURCE_WRITE] = s6_word_q;
    source_word_s3[SOURCE_UPDATE].tag = s5_pane_q;
    source_word_s3[SOURCE_UPDATE].pane = s5_pane_count_q;
    for (int c = 0; c < SOURCES; c++) begin
      source_fresh_s3[c] = (source_word_s3[c].tag == s3_pane_q);
      source_mask_s3[c]  = expire_mask(source_word_s3[c].tag, s3_pane_q, s3_pane_high_less1_q);
      for (int l = 0; l < LANES; l++) begin
        source_cur_s3[c][l] = '0;
        for (int j = 0; j < PANES; j++) begin
          source_cur_s3[c][l] |= s3_cur_q[j] ? source_word_s3[c].pane[l][j] : '0;
        end
        source_cur_plus1_s3[c][l] = source_cur_s3[c][l] + COUNT_W'(1);
      end
    end
  end

  always_comb begin
    if (s3_hit5_q) begin
      source_s3 = SOURCE_UPDATE;
    end else if (s3_hit6_q) begin
      source_s3 = SOURCE_WRITE;
    end else if (s3_snoop_q) begin
      source_s3 = SOURCE_COPY;
    end else begin
      source_s3 = SOURCE_RAM;
    end
  end

  assign word_s3      = source_word_s3[source_s3];
  assign fresh_s3     = source_fresh_s3[source_s3];
  assign mask_word_s3 = source_mask_s3[source_s3];
  assign step_s3      = s3_pane_q - word_s3.tag;

  // base and base plus one, each incremented before the selects
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      prev_cur_s3[l] = (s4_link_q && inc_q[l]) ? s4_base_plus1_q[l] : s4_base_q[l];
      prev_cur_plus1_s3[l] = (s4_link_q && inc_q[l]) ? s4_base_q[l] + COUNT_W'(2) :
                                                       s4_base_plus1_q[l];
      if (s3_same_key_q) begin
        base_s3[l] = s3_same_pane_q ? prev_cur_s3[l] : '0;
        base_plus1_s3[l] = s3_same_pane_q ? prev_cur_plus1_s3[l] : COUNT_W'(1);
      end else begin
        base_s3[l] = fresh_s3 ? source_cur_s3[source_s3][l] : '0;
        base_plus1_s3[l] = fresh_s3 ? source_cur_plus1_s3[source_s3][l] : COUNT_W'(1);
      end
    end
  end

  assign base_o = base_s3;
  assign link_o = link_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q    <= 1'b0;
      s4_req_q      <= 1'b0;
      s4_same_key_q <= 1'b0;
      s4_link_q     <= 1'b0;
    end else begin
      s4_valid_q    <= s3_valid_q;
      s4_req_q      <= s3_req_q;
      s4_same_key_q <= s3_same_key_q;
      s4_link_q     <= link_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_key_q        <= s3_key_q;
    s4_pane_q       <= s3_pane_q;
    s4_pane_count_q <= word_s3.pane;
    s4_mask_ahead_q <= s3_mask_ahead_q;
    s4_mask_word_q  <= mask_word_s3;
    // panes that enter the sum of the other counters
    for (int j = 0; j < PANES; j++) begin
      s4_keep_ahead_q[j] <= !s3_mask_ahead_q[j] && (PANE_IDX_W'(j) != s3_pane_q[PANE_IDX_W-1:0]);
      s4_keep_word_q[j]  <= !mask_word_s3[j] && (PANE_IDX_W'(j) != s3_pane_q[PANE_IDX_W-1:0]);
    end
    for (int l = 0; l < LANES; l++) begin
      s4_base_q[l]       <= base_s3[l];
      s4_base_plus1_q[l] <= base_plus1_s3[l];
    end
  end

  // cycle 4: expire, then count. The base plus two is formed here from the
  // register while inc_i settles, and the increments select late among the
  // base, plus one and plus two, so the loop through inc_i stays short.
  counts_t                                             base_plus2_s4;
  logic       [     LANES-1:0]                         inc_s4;
  logic       [     PANES-1:0]                         mask_s4;
  panes_t                                              source_s4;
  panes_t                                              aged_s4;
  counts_t                                             new_cur_s4;
  redundant_t [     LANES-1:0]                         part_s4;
  logic       [     LANES-1:0][PANES-1:0][TOTAL_W-1:0] others_ahead_s4;
  logic       [     LANES-1:0][PANES-1:0][TOTAL_W-1:0] others_word_s4;
  logic       [PANE_IDX_W-1:0]                         cur_s4;

  assign inc_s4 = (s4_valid_q && s4_req_q) ? inc_i : '0;
  assign mask_s4 = s4_same_key_q ? s4_mask_ahead_q : s4_mask_word_q;
  assign source_s4 = s4_same_key_q ? s5_pane_count_q : s4_pane_count_q;
  assign cur_s4 = s4_pane_q[PANE_IDX_W-1:0];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      base_plus2_s4[l] = s4_base_q[l] + COUNT_W'(2);
      unique case ({
        s4_link_q && inc_q[l], inc_s4[l]
      })
        2'b00:   new_cur_s4[l] = s4_base_q[l];
        2'b11:   new_cur_s4[l] = base_plus2_s4[l];
        default: new_cur_s4[l] = s4_base_plus1_q[l];
      endcase
      for (int j = 0; j < PANES; j++) begin
        aged_s4[l][j] = mask_s4[j] ? '0 : source_s4[l][j];
        others_ahead_s4[l][j] = s4_keep_ahead_q[j] ? TOTAL_W'(s5_pane_count_q[l][j]) : '0;
        others_word_s4[l][j] = s4_keep_word_q[j] ? TOTAL_W'(s4_pane_count_q[l][j]) : '0;
      end
      aged_s4[l][cur_s4] = new_cur_s4[l];
    end
  end

  // The other 15 counters are reduced for both sources of the word and the
  // pair is selected after the 3:2 counters. The select drives every counter
  // bit of the word, so its buffer tree is kept out of the counters.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    redundant_t others_ahead;
    redundant_t others_word;
    redundant_t others;
    redundant_t biased;

    vq_carry_save #(
        .WIDTH(TOTAL_W),
        .ROWS (SUM_ROWS)
    ) u_others_ahead (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .rows_i (others_ahead_s4[l]),
        .sum_o  (others_ahead[0]),
        .carry_o(others_ahead[1])
    );

    vq_carry_save #(
        .WIDTH(TOTAL_W),
        .ROWS (SUM_ROWS)
    ) u_others_word (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .rows_i (others_word_s4[l]),
        .sum_o  (others_word[0]),
        .carry_o(others_word[1])
    );

    assign others = s4_same_key_q ? others_ahead : others_word;

    // the bias, then the late current counter, go in at the last counters
    vq_carry_save #(
        .WIDTH(TOTAL_W),
        .ROWS (3)
    ) u_bias (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .rows_i ({TOTAL_W'(bias_i), others}),
        .sum_o  (biased[0]),
        .carry_o(biased[1])
    );

    vq_carry_save #(
        .WIDTH(TOTAL_W),
        .ROWS (3)
    ) u_current (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .rows_i ({TOTAL_W'(new_cur_s4[l]), biased}),
        .sum_o  (part_s4[l][0]),
        .carry_o(part_s4[l][1])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_req_q   <= 1'b0;
      inc_q      <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s5_req_q   <= s4_req_q;
      inc_q      <= inc_s4;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_key_q        <= s4_key_q;
    s5_pane_q       <= s4_pane_q;
    s5_pane_count_q <= aged_s4;
    s5_part_q       <= part_s4;
  end

  assign upd_valid_o = s5_valid_q && s5_req_q;
  assign upd_pane_o  = s5_pane_count_q;

  // cycle 5: the running total is the sum of the updated pane counters
  totals_t total_s5;

  for (genvar l = 0; l < LANES; l++) begin : g_total
    logic [TOTAL_W-1:0] total_sum;
    logic               total_carry;

    vq_prefix_adder #(
        .WIDTH(TOTAL_W)
    ) u_adder (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .left_i (s5_part_q[l][0]),
        .right_i(s5_part_q[l][1]),
        .carry_i(1'b0),
        .sum_o  (total_sum),
        .carry_o(total_carry)
    );

    assign total_s5[l] = SUM_W'(BIASED_W'(total_sum));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
      s6_req_q   <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
      s6_req_q   <= s5_req_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s6_key_q       <= s5_key_q;
    s6_word_q.tag  <= s5_pane_q;
    s6_word_q.pane <= s5_pane_count_q;
    s6_total_q     <= total_s5;
  end

  // cycle 6: results and the RAM write
  assign res_valid_o = s6_valid_q && s6_req_q;
  assign res_tag_o   = s6_word_q.tag;
  assign res_total_o = s6_total_q;

  logic              ram_we;
  logic [ KEY_W-1:0] ram_waddr;
  logic [WORD_W-1:0] ram_wdata;

  assign ram_we    = s6_valid_q || !init_done_q;
  assign ram_waddr = init_done_q ? s6_key_q : init_key_q;
  assign ram_wdata = init_done_q ? WORD_W'(s6_word_q) : '0;

  vq_ram_1r1w #(
      .WIDTH       (WORD_W),
      .DEPTH       (KEYS),
      .READ_LATENCY(2)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (s1_valid_q),
      .raddr_i(s1_key_q),
      .rdata_o(ram_rdata)
  );

`ifndef SYNTHESIS
  logic wrap_s4;

  always_comb begin
    wrap_s4 = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (new_cur_s4[l] < s4_base_q[l]) begin
        wrap_s4 = 1'b1;
      end
    end
  end
`endif

  `VQ_ASSERT_KNOWN(a_bank_req_known, clk_i, rst_ni, req_valid_i)
  `VQ_ASSERT_KNOWN(a_bank_inc_known, clk_i, rst_ni, inc_s4)
  `VQ_ASSERT_NEVER(a_bank_req_in_init, clk_i, rst_ni, req_valid_i && !init_done_q)
  `VQ_ASSERT_NEVER(a_bank_scrub_counts, clk_i, rst_ni, s4_valid_q && !s4_req_q && (inc_i != '0))
  // a word never falls half the tag range behind, so its tag cannot alias
  `VQ_ASSERT(a_bank_tag_fresh, clk_i, rst_ni, s3_valid_q |-> (step_s3 < TAG_W'(1 << (TAG_W - 1))))
  `VQ_ASSERT_NEVER(a_bank_pane_wrap, clk_i, rst_ni, s4_valid_q && wrap_s4)
  `VQ_ASSERT(a_bank_bias_range, clk_i, rst_ni, (bias_i >> (COUNT_W + PANE_IDX_W)) == '0)
  `VQ_ASSERT(a_bank_link_same_word, clk_i, rst_ni,
             (s4_valid_q && s4_link_q) |-> ((s5_key_q == s4_key_q) && (s5_pane_q == s4_pane_q)))

endmodule
