`include "vq_assert.svh"

module vq_heavy_tree
  import vq_pkg::*, vq_cfg_pkg::*;
#(
    parameter  int unsigned SLOTS  = HH_SLOTS,
    parameter  int unsigned RANK_W = TOTAL_W,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned LEVELS = (SLOT_W + 1) / 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         advance_i,
    input logic [SLOTS-1:0]             occupied_i,
    input logic [SLOTS-1:0][RANK_W-1:0] rank_i,

    output logic              occupied_o,
    output logic [RANK_W-1:0] rank_o,
    output logic [SLOT_W-1:0] slot_o
);

  localparam int unsigned RADIX = 4;
  localparam int unsigned LEAVES = 1 << (2 * LEVELS);
  localparam int unsigned INDEX_W = 2 * LEVELS;

  typedef struct packed {
    logic               occupied;
    logic [RANK_W-1:0]  rank;
    logic [INDEX_W-1:0] index;
  } entry_t;

  // every level loads only on advance_i, so the output is the smallest
  // {occupied, rank} over the inputs as they stood LEVELS advances earlier.
  // Padding entries lose every tie. The owner keeps the rank of a free slot
  // at 0.
  entry_t [LEAVES-1:0] leaf;

  always_comb begin
    for (int i = 0; i < LEAVES; i++) begin
      leaf[i].occupied = 1'b1;
      leaf[i].rank     = '1;
      leaf[i].index    = INDEX_W'(i);
    end
    for (int i = 0; i < SLOTS; i++) begin
      leaf[i].occupied = occupied_i[i];
      leaf[i].rank     = rank_i[i];
    end
  end

  // one radix-4 level per stage, all pairs compared at once
  function automatic entry_t smallest4(input entry_t [RADIX-1:0] entry);
    logic [RADIX-1:0] wins;
    smallest4 = entry[0];
    for (int i = 0; i < RADIX; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < RADIX; j++) begin
        if (j < i) begin
          wins[i] &= ({entry[i].occupied, entry[i].rank} < {entry[j].occupied, entry[j].rank});
        end else if (j > i) begin
          wins[i] &= ({entry[i].occupied, entry[i].rank} <= {entry[j].occupied, entry[j].rank});
        end
      end
    end
    for (int i = RADIX - 1; i >= 0; i--) begin
      if (wins[i]) smallest4 = entry[i];
    end
  endfunction

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> (2 * level);
    entry_t [NODES-1:0] node_q;
    entry_t [RADIX*NODES-1:0] below;

    if (level == 1) begin : g_from_leaves
      assign below = leaf;
    end else begin : g_from_level
      assign below = g_level[level-1].node_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int n = 0; n < NODES; n++) begin
          node_q[n].occupied <= (RADIX * n * (1 << (2 * (level - 1))) >= SLOTS);
          node_q[n].rank     <= (RADIX * n * (1 << (2 * (level - 1))) >= SLOTS) ? '1 : '0;
          node_q[n].index    <= INDEX_W'(RADIX * n * (1 << (2 * (level - 1))));
        end
      end else if (advance_i) begin
        for (int n = 0; n < NODES; n++) begin
          node_q[n] <= smallest4(below[RADIX*n+:RADIX]);
        end
      end
    end
  end

  assign occupied_o = g_level[LEVELS].node_q[0].occupied;
  assign rank_o     = g_level[LEVELS].node_q[0].rank;
  assign slot_o     = SLOT_W'(g_level[LEVELS].node_q[0].index);

  `VQ_ASSERT_KNOWN(a_tree_advance_known, clk_i, rst_ni, advance_i)
  `VQ_ASSERT(a_tree_slot_real, clk_i, rst_ni, 32'(g_level[LEVELS].node_q[0].index) < SLOTS)

endmodule
