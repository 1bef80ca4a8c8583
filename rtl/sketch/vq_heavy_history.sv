`include "vq_assert.svh"

module vq_heavy_history
  import vq_pkg::*, vq_cfg_pkg::*, vq_heavy_pkg::*;
#(
    parameter  int unsigned SLOTS  = HH_SLOTS,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      count_we_i,
    input logic         [SLOT_W-1:0] count_slot_i,
    input vq_hh_entry_t              count_entry_i,

    input logic               estimate_we_i,
    input logic [ SLOT_W-1:0] estimate_slot_i,
    input logic [TOTAL_W-1:0] estimate_i,

    input logic        read_valid_i,
    input vq_hh_read_t read_i,

    input logic [PANE_W-1:0] pane_i,
    input logic              flush_records_i,

    output logic                           result_valid_o,
    output vq_hh_read_e                    result_kind_o,
    output logic        [      SLOT_W-1:0] result_slot_o,
    output logic        [RERANK_IDX_W-1:0] result_index_o,
    output logic        [     TOTAL_W-1:0] result_total_o,

    output logic init_done_o,
    output logic enable_o
);

  localparam int unsigned ENTRY_W = $bits(vq_hh_entry_t);
  localparam int unsigned HIGH_W = PANE_W - PANE_IDX_W;
  localparam int unsigned OPERANDS = PANES + 1;

  // initialization sweep
  logic              init_q;
  logic [SLOT_W-1:0] init_slot_q;
  logic              init_done_q;
  (* keep *)
  logic              init_done_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_slot_q <= '0;
      init_done_q <= 1'b0;
      init_done_out_q <= 1'b0;
    end else if (init_q) begin
      init_slot_q <= init_slot_q + SLOT_W'(1);
      if (32'(init_slot_q) == SLOTS - 1) begin
        init_q      <= 1'b0;
        init_done_q <= 1'b1;
        init_done_out_q <= 1'b1;
      end
    end
  end

  // the unit's port and the unit's own logic each have a copy of the flag
  assign init_done_o = init_done_out_q;
  assign enable_o = init_done_q;

  // read stages 1 and 2, while the RAMs read
  logic        stage1_valid_q;
  vq_hh_read_t stage1_q;
  logic        stage2_valid_q;
  vq_hh_read_t stage2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= read_valid_i && !(flush_records_i && (read_i.kind == HH_READ_RECORD));
      stage2_valid_q <= stage1_valid_q && !(flush_records_i && (stage1_q.kind == HH_READ_RECORD));
    end
  end

  always_ff @(posedge clk_i) begin
    stage1_q <= read_i;
    stage2_q <= stage1_q;
  end

  // the window's pane with each RAM's index, from the pane's upper bits and
  // those bits less one, formed a stage ahead
  logic [HIGH_W-1:0] stage2_high_q;
  logic [HIGH_W-1:0] stage2_high_less_q;

  always_ff @(posedge clk_i) begin
    stage2_high_q      <= stage1_q.pane[PANE_W-1:PANE_IDX_W];
    stage2_high_less_q <= stage1_q.pane[PANE_W-1:PANE_IDX_W] - HIGH_W'(1);
  end

  // pane RAMs, one per pane index, and the estimate RAM
  vq_hh_entry_t [PANES-1:0] read_entry;
  logic [PANES-1:0] scrub_we;
  logic [TOTAL_W-1:0] read_estimate;
  logic [SLOT_W-1:0] scrub_slot;

  for (genvar j = 0; j < PANES; j++) begin : g_pane
    logic                      count_we;
    logic                      we;
    logic         [SLOT_W-1:0] waddr;
    vq_hh_entry_t              wdata;

    assign count_we = count_we_i && (count_entry_i.pane[PANE_IDX_W-1:0] == PANE_IDX_W'(j));
    assign we = init_q || count_we || scrub_we[j];

    always_comb begin
      // the sweep and the scrubber write empty entries
      waddr = init_q ? init_slot_q : (count_we ? count_slot_i : scrub_slot);
      wdata = count_we ? count_entry_i : '0;
    end

    vq_ram_1r1w #(
        .WIDTH       (ENTRY_W),
        .DEPTH       (SLOTS),
        .READ_LATENCY(2)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (read_valid_i),
        .raddr_i(read_i.slot),
        .rdata_o(read_entry[j])
    );

    `VQ_ASSERT_NEVER(a_history_write_clash, clk_i, rst_ni, count_we && scrub_we[j])
  end

  vq_ram_1r1w #(
      .WIDTH       (TOTAL_W),
      .DEPTH       (SLOTS),
      .READ_LATENCY(2)
  ) u_estimate_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (estimate_we_i),
      .waddr_i(estimate_slot_i),
      .wdata_i(estimate_i),
      .re_i   (read_valid_i),
      .raddr_i(read_i.slot),
      .rdata_o(read_estimate)
  );

  // stage 3: an entry counts when it holds the window's pane of its index,
  // that pane is before the current one, and the slot's key held it
  logic [PANE_IDX_W-1:0]              low;
  logic [  OPERANDS-1:0][TOTAL_W-1:0] operand;
  logic [     PANES-1:0]              stale;

  assign low = stage2_q.pane[PANE_IDX_W-1:0];

  always_comb begin
    for (int j = 0; j < PANES; j++) begin
      logic [    PANE_W-1:0] window_pane;
      logic [PANE_IDX_W-1:0] distance;
      logic                  current;
      logic                  held;
      window_pane = (PANE_IDX_W'(j) <= low) ? {stage2_high_q, PANE_IDX_W'(j)} :
                                              {stage2_high_less_q, PANE_IDX_W'(j)};
      distance = low - PANE_IDX_W'(j);
      current = (read_entry[j].pane == window_pane);
      held = (distance != '0) && (AGE_W'(distance) <= stage2_q.age);
      operand[j] = (current && held) ? TOTAL_W'(read_entry[j].count) : '0;
      stale[j] = !current && (read_entry[j].count != '0) && (distance != '0);
    end
    unique case (stage2_q.kind)
      HH_READ_RERANK: operand[PANES] = stage2_q.young ? read_estimate - TOTAL_W'(1) : '0;
      HH_READ_SCRUB:  operand[PANES] = '0;
      default:        operand[PANES] = stage2_q.extra;
    endcase
  end

  logic                                        stage3_valid_q;
  vq_hh_read_e                                 stage3_kind_q;
  logic        [      SLOT_W-1:0]              stage3_slot_q;
  logic        [      PANE_W-1:0]              stage3_pane_q;
  logic        [RERANK_IDX_W-1:0]              stage3_index_q;
  logic        [    OPERANDS-1:0][TOTAL_W-1:0] stage3_operand_q;
  logic        [       PANES-1:0]              stage3_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= 1'b0;
      stage3_stale_q <= '0;
    end else begin
      stage3_valid_q <= stage2_valid_q && !(flush_records_i && (stage2_q.kind == HH_READ_RECORD));
      stage3_stale_q <= stage2_valid_q ? stale : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    stage3_kind_q    <= stage2_q.kind;
    stage3_slot_q    <= stage2_q.slot;
    stage3_pane_q    <= stage2_q.pane;
    stage3_index_q   <= stage2_q.index;
    stage3_operand_q <= operand;
  end

  // entries whose pane has left the window are cleared, so that a pane tag
  // can never come round to the window again. Only while the pane stands
  // still since the read, because the hit writes then go to the current
  // pane's RAM alone, which is never cleared.
  assign scrub_slot = stage3_slot_q;

  assign scrub_we   = (pane_i == stage3_pane_q) && !init_q ? stage3_stale_q : '0;

  // stage 4: the operands reduced to two words by 3:2 counters
  function automatic int unsigned words_after(input int unsigned levels);
    int unsigned words = OPERANDS;
    for (int unsigned level = 0; level < levels; level++) begin
      words = (words / 3) * 2 + (words % 3);
    end
    return words;
  endfunction

  function automatic int unsigned levels_to_two();
    int unsigned levels = 0;
    while (words_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned CSA_LEVELS = levels_to_two();

  for (genvar level = 0; level <= CSA_LEVELS; level++) begin : g_csa
    localparam int unsigned WORDS = words_after(level);
    logic [WORDS-1:0][TOTAL_W-1:0] word;

    if (level == 0) begin : g_operands
      assign word = stage3_operand_q;
    end else begin : g_reduce
      localparam int unsigned ABOVE = words_after(level - 1);
      localparam int unsigned TRIPLES = ABOVE / 3;

      for (genvar t = 0; t < TRIPLES; t++) begin : g_triple
        logic [TOTAL_W-1:0] a;
        logic [TOTAL_W-1:0] b;
        logic [TOTAL_W-1:0] c;
        assign a = g_csa[level-1].word[3*t];
        assign b = g_csa[level-1].word[3*t+1];
        assign c = g_csa[level-1].word[3*t+2];
        assign word[2*t] = a ^ b ^ c;
        logic [TOTAL_W-2:0] majority;
        assign majority = (a[TOTAL_W-2:0] & b[TOTAL_W-2:0]) | (a[TOTAL_W-2:0] & c[TOTAL_W-2:0]) |
                          (b[TOTAL_W-2:0] & c[TOTAL_W-2:0]);
        assign word[2*t+1] = {majority, 1'b0};
      end

      for (genvar k = 0; k < ABOVE - 3 * TRIPLES; k++) begin : g_pass
        assign word[2*TRIPLES+k] = g_csa[level-1].word[3*TRIPLES+k];
      end
    end
  end

  logic                           stage4_valid_q;
  vq_hh_read_e                    stage4_kind_q;
  logic        [      SLOT_W-1:0] stage4_slot_q;
  logic        [RERANK_IDX_W-1:0] stage4_index_q;
  logic        [     TOTAL_W-1:0] stage4_sum_q;
  logic        [     TOTAL_W-1:0] stage4_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage4_valid_q <= 1'b0;
    end else begin
      stage4_valid_q <= stage3_valid_q && (stage3_kind_q != HH_READ_SCRUB) &&
                        !(flush_records_i && (stage3_kind_q == HH_READ_RECORD));
    end
  end

  always_ff @(posedge clk_i) begin
    stage4_kind_q  <= stage3_kind_q;
    stage4_slot_q  <= stage3_slot_q;
    stage4_index_q <= stage3_index_q;
    stage4_sum_q   <= g_csa[CSA_LEVELS].word[0];
    stage4_carry_q <= g_csa[CSA_LEVELS].word[1];
  end

  // stage 5: the total, taken by the owner at the end of the cycle
  assign result_valid_o = stage4_valid_q && !(flush_records_i && (stage4_kind_q == HH_READ_RECORD));
  assign result_kind_o = stage4_kind_q;
  assign result_slot_o = stage4_slot_q;
  assign result_index_o = stage4_index_q;
  assign result_total_o = stage4_sum_q + stage4_carry_q;

  `VQ_ASSERT(a_history_done_copy, clk_i, rst_ni, init_done_out_q == init_done_q)
  `VQ_ASSERT_NEVER(a_history_read_in_init, clk_i, rst_ni, init_q && read_valid_i)
  `VQ_ASSERT_NEVER(a_history_write_in_init, clk_i, rst_ni, init_q && count_we_i)
  `VQ_ASSERT_KNOWN(a_history_read_known, clk_i, rst_ni, read_valid_i)
  `VQ_ASSERT_KNOWN(a_history_write_known, clk_i, rst_ni, count_we_i)
  `VQ_COVER(c_history_scrub, clk_i, rst_ni, |scrub_we)

endmodule
