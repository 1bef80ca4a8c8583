`include "vq_assert.svh"

module vq_alert_stats
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(STATS_DEPTH + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          advance_next_i,
    input  vq_slot_kind_e                 kind_i,
    input  vq_cause_e                     cause_i,
    input  vq_msg_type_e                  msg_type_i,
    input  logic            [ PANE_W-1:0] pane_i,
    input  logic            [        4:0] pane_step_i,
    input  logic            [ TIME_W-1:0] stream_time_i,
    input  logic                          init_done_i,
    input  logic                          pane_stats_en_i,
    input  logic                          hh_stats_en_i,
    input  logic                          hh_valid_i,
    input  vq_hh_rec_t                    hh_rec_i,
    output logic                          hh_ready_o,
    output logic                          write_o,
    output vq_stats_entry_t               entry_o,
    input  logic            [COUNT_W-1:0] count_i,
    output logic                          dropped_o
);

  localparam int unsigned SUM_W = TOTAL_W;

  // slot classification
  logic                  is_event;
  logic                  accepted;
  logic                  counted;
  logic                  advance;
  logic [PANE_IDX_W-1:0] pane_index;
  logic [     PANES-1:0] expire;

  assign is_event = kind_i == SLOT_EVENT;
  assign accepted = is_event && cause_i == CAUSE_NONE;
  assign counted = accepted && msg_type_i != MSG_HEARTBEAT;
  assign advance = is_event && pane_step_i != '0;
  assign pane_index = pane_i[PANE_IDX_W-1:0];

  // panes that leave the window: the step's new panes, all of them for a step of 16
  always_comb begin
    for (int i = 0; i < PANES; i++) begin
      logic [PANE_IDX_W-1:0] age;
      age = pane_index - PANE_IDX_W'(i);
      expire[i] = advance && ({1'b0, age} < pane_step_i);
    end
  end

  // Pane counters and counts since reset. Each counter's increment is formed
  // beside the expiry decode and selected after it, which keeps the decode
  // out of the carry chain.
  logic [PANES-1:0][PANE_COUNT_W-1:0] pane_count_q;
  logic [PANES-1:0][PANE_COUNT_W-1:0] pane_count_plus1;
  logic [31:0] accepted_q;
  logic [31:0] rejected_q;

  always_comb begin
    for (int i = 0; i < PANES; i++) begin
      pane_count_plus1[i] = pane_count_q[i] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pane_count_q <= '0;
      accepted_q   <= '0;
      rejected_q   <= '0;
    end else begin
      for (int i = 0; i < PANES; i++) begin
        if (counted && pane_index == PANE_IDX_W'(i)) begin
          pane_count_q[i] <= expire[i] ? PANE_COUNT_W'(1) : pane_count_plus1[i];
        end else if (expire[i]) begin
          pane_count_q[i] <= '0;
        end
      end
      if (accepted) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (is_event && !accepted) begin
        rejected_q <= rejected_q + 1'b1;
      end
    end
  end

  // Window total of the advancing slot. The surviving panes are reduced to
  // a sum and a carry word, whose halves are added in the next two levels with
  // the carry between them registered; the last level only delays, so that
  // the record keeps its place behind the slot.
  localparam int unsigned HALF_W = SUM_W / 2;

  logic [PANE_SUM_LEVELS:0] tree_valid_q;
  vq_pane_rec_t tree_rec_q[PANE_SUM_LEVELS+1];
  logic [PANES-1:0][SUM_W-1:0] tree_panes_q;
  logic [1:0][SUM_W-1:0] tree_parts;
  logic [1:0][SUM_W-1:0] tree_parts_q;
  logic [HALF_W:0] tree_low_q;
  logic [1:0][SUM_W-HALF_W-1:0] tree_high_q;
  logic [SUM_W-1:0] tree_total_q[PANE_SUM_LEVELS-1:PANE_SUM_LEVELS];

  vq_carry_save #(
      .WIDTH(SUM_W),
      .ROWS (PANES)
  ) u_window_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rows_i (tree_panes_q),
      .sum_o  (tree_parts[0]),
      .carry_o(tree_parts[1])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[PANE_SUM_LEVELS-1:0], advance && pane_stats_en_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tree_rec_q[0].pane <= pane_i;
    tree_rec_q[0].stream_time <= stream_time_i;
    tree_rec_q[0].window_total <= '0;
    tree_rec_q[0].accepted <= accepted_q;
    tree_rec_q[0].rejected <= rejected_q;
    for (int i = 0; i < PANES; i++) begin
      tree_panes_q[i] <= expire[i] ? '0 : SUM_W'(pane_count_q[i]);
    end
    for (int level = 1; level <= PANE_SUM_LEVELS; level++) begin
      tree_rec_q[level] <= tree_rec_q[level-1];
    end

    // sum and carry words
    tree_parts_q <= tree_parts;

    // lower halves and their carry
    tree_low_q <= {1'b0, tree_parts_q[0][HALF_W-1:0]} + {1'b0, tree_parts_q[1][HALF_W-1:0]};
    tree_high_q <= {tree_parts_q[1][SUM_W-1:HALF_W], tree_parts_q[0][SUM_W-1:HALF_W]};

    // upper halves
    tree_total_q[PANE_SUM_LEVELS-1] <= {
      tree_high_q[0] + tree_high_q[1] + (SUM_W - HALF_W)'(tree_low_q[HALF_W]),
      tree_low_q[HALF_W-1:0]
    };
    tree_total_q[PANE_SUM_LEVELS] <= tree_total_q[PANE_SUM_LEVELS-1];
  end

  // Statistics fifo write: a pane record first, heavy-hitter records when
  // there is room. The write is registered once on its way to the fifo, so the
  // entries in use count it too.
  logic                          pane_write;
  logic                          full;
  logic                          dropped_q;
  logic                          write;
  logic                          write_q;
  logic            [COUNT_W-1:0] used;
  vq_stats_entry_t               entry;
  vq_stats_entry_t               entry_q;
  vq_stats_entry_t               pane_entry;
  vq_stats_entry_t               heavy_entry;

  assign pane_write = tree_valid_q[PANE_SUM_LEVELS];
  assign used = count_i + COUNT_W'(write_q);
  assign full = used == COUNT_W'(STATS_DEPTH);

  always_comb begin
    pane_entry = '0;
    pane_entry.payload.pane = tree_rec_q[PANE_SUM_LEVELS];
    pane_entry.payload.pane.window_total = tree_total_q[PANE_SUM_LEVELS];
    heavy_entry = '0;
    heavy_entry.heavy = 1'b1;
    heavy_entry.payload.heavy.rec = hh_rec_i;
  end

  // Heavy-hitter records wait while a pane record is on its way, so that they
  // follow the pane record of their own advance. The ready is registered, so
  // it is formed a cycle ahead from the slot arriving now and from the
  // entries in use before any pop, and the enable is registered beside it.
  logic               hh_ready_q;
  (* keep *)
  logic               hh_ready_out_q;
  logic               hh_stats_en_q;
  logic               hh_take;
  logic [COUNT_W-1:0] used_next;
  logic               room_next;

  assign hh_take = hh_valid_i && hh_ready_q;
  assign used_next = used + COUNT_W'(write);
  assign room_next = !advance_next_i && !(advance && pane_stats_en_i) &&
      tree_valid_q[PANE_SUM_LEVELS-1:0] == '0 && used_next <= COUNT_W'(STATS_DEPTH - 2);

  always_comb begin
    write = 1'b0;
    entry = heavy_entry;
    if (pane_write) begin
      write = !full;
      entry = pane_entry;
    end else if (hh_take && hh_stats_en_q) begin
      write = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hh_ready_q     <= 1'b0;
      hh_ready_out_q <= 1'b0;
      hh_stats_en_q  <= 1'b0;
    end else begin
      hh_ready_q     <= init_done_i && (!hh_stats_en_i || room_next);
      hh_ready_out_q <= init_done_i && (!hh_stats_en_i || room_next);
      hh_stats_en_q  <= hh_stats_en_i;
    end
  end

  // the port has a register of its own, the take reads the copy
  assign hh_ready_o = hh_ready_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      dropped_q <= pane_write && full;
      write_q   <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      entry_q <= entry;
    end
  end

  assign write_o   = write_q;
  assign entry_o   = entry_q;
  assign dropped_o = dropped_q;

  `VQ_ASSERT(a_stats_hh_ready_copy, clk_i, rst_ni, hh_ready_o == hh_ready_q)
  `VQ_ASSERT(a_stats_hh_stable, clk_i, rst_ni, hh_valid_i && !hh_ready_o |=> hh_valid_i && $stable
                                               (hh_rec_i))
  `VQ_ASSERT_NEVER(a_stats_write_full, clk_i, rst_ni, write && full)
  `VQ_ASSERT_NEVER(a_stats_take_in_pane, clk_i, rst_ni, hh_take && hh_stats_en_q && pane_write)
  `VQ_ASSERT(a_stats_step_range, clk_i, rst_ni, is_event |-> pane_step_i <= 5'(PANES))
  `VQ_ASSERT_KNOWN(a_stats_slot_known, clk_i, rst_ni, is_event ? {pane_i, pane_step_i} : '0)
  `VQ_ASSERT_KNOWN(a_stats_hh_known, clk_i, rst_ni, hh_valid_i)

endmodule
