`include "vq_assert.svh"

module vq_priority_encoder #(
    parameter int unsigned WIDTH   = 16,
    parameter int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    parameter bit          HIGHEST = 1'b0
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [  WIDTH-1:0] bits_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned SPAN = 1 << LEVELS;
  localparam int unsigned NODE_W = (LEVELS > 0) ? LEVELS : 1;

  // Neighbouring pairs merge over log2(WIDTH) levels, each node keeping the
  // index within its own span. Written as a scan in which each set bit
  // overrides the last, synthesis builds a chain of WIDTH muxes.
  logic [SPAN-1:0]             found;
  logic [SPAN-1:0][NODE_W-1:0] node;

  always_comb begin
    logic upper;
    found = SPAN'(bits_i);
    node  = '0;
    for (int level = 0; level < LEVELS; level++) begin
      for (int i = 0; i < (SPAN >> (level + 1)); i++) begin
        upper = HIGHEST ? found[2*i+1] : !found[2*i] && found[2*i+1];
        node[i] = upper ? node[2*i+1] | NODE_W'(1 << level) : node[2*i];
        found[i] = found[2*i] | found[2*i+1];
      end
    end
    index_o = INDEX_W'(node[0]);
  end

  assign valid_o = |bits_i;

`ifndef SYNTHESIS
  // Inputs can be unknown while a RAM behind them is still being cleared, so
  // only known inputs are checked.
  logic             known;
  logic [WIDTH-1:0] from_index;
  logic [WIDTH-1:0] beyond;

  assign known = !$isunknown(bits_i);
  assign from_index = {WIDTH{1'b1}} << index_o;
  assign beyond = HIGHEST ? from_index << 1 : ~from_index;

  `VQ_ASSERT(a_encoder_chosen, clk_i, rst_ni, !known || !valid_o || bits_i[index_o])
  `VQ_ASSERT(a_encoder_first, clk_i, rst_ni, !known || (bits_i & beyond) == '0)
  `VQ_ASSERT(a_encoder_idle, clk_i, rst_ni, !known || valid_o || index_o == '0)
`endif

endmodule
