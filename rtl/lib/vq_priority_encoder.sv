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

  // the last bit set in scan order wins
  always_comb begin
    index_o = '0;
    if (HIGHEST) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (bits_i[i]) index_o = INDEX_W'(i);
      end
    end else begin
      for (int i = WIDTH - 1; i >= 0; i--) begin
        if (bits_i[i]) index_o = INDEX_W'(i);
      end
    end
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
