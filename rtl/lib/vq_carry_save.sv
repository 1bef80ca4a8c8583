`include "vq_assert.svh"

module vq_carry_save #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ROWS  = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [WIDTH-1:0]           sum_o,
    output logic [WIDTH-1:0]           carry_o
);

  // 3:2 counters in layers, each layer taking the rows in threes and passing
  // the one or two left over, until a sum and a carry word remain. Carries
  // out of the top bit are dropped, so the result is modulo 2^WIDTH.
  logic [ROWS-1:0][WIDTH-1:0] row;
  logic [ROWS-1:0][WIDTH-1:0] next;
  int unsigned                rows;
  int unsigned                kept;

  always_comb begin
    row  = rows_i;
    rows = ROWS;
    while (rows > 2) begin
      kept = 0;
      next = '0;
      for (int unsigned i = 0; i + 2 < rows; i += 3) begin
        next[kept]   = row[i] ^ row[i+1] ^ row[i+2];
        next[kept+1] = ((row[i] & row[i+1]) | (row[i] & row[i+2]) | (row[i+1] & row[i+2])) << 1;
        kept += 2;
      end
      for (int unsigned i = rows - rows % 3; i < rows; i++) begin
        next[kept] = row[i];
        kept += 1;
      end
      row  = next;
      rows = kept;
    end
    sum_o   = row[0];
    carry_o = (ROWS > 1) ? row[1] : '0;
  end

`ifndef SYNTHESIS
  logic             known;
  logic [WIDTH-1:0] total;

  always_comb begin
    total = '0;
    for (int i = 0; i < ROWS; i++) total += rows_i[i];
  end

  assign known = !$isunknown(rows_i);

  `VQ_ASSERT(a_carry_save_total, clk_i, rst_ni, !known || WIDTH'(sum_o + carry_o) == total)
`endif

endmodule
