`include "vq_assert.svh"

module vq_prefix_adder #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] left_i,
    input  logic [WIDTH-1:0] right_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o,
    output logic             carry_o
);

  // Carries come from a prefix network of log depth. Written as a plain +,
  // synthesis builds a ripple chain of full adders that fills the period.
  logic [WIDTH-1:0] carry_generate;
  logic [WIDTH-1:0] carry_propagate;
  logic [WIDTH-1:0] half_sum;
  logic [  WIDTH:0] carry;

  always_comb begin
    carry_generate    = left_i & right_i;
    carry_propagate   = left_i ^ right_i;
    half_sum          = carry_propagate;
    carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_i);
    for (int span = 1; span < WIDTH; span *= 2) begin
      for (int i = WIDTH - 1; i >= span; i--) begin
        carry_generate[i]  = carry_generate[i] | (carry_propagate[i] & carry_generate[i-span]);
        carry_propagate[i] = carry_propagate[i] & carry_propagate[i-span];
      end
    end
  end

  assign carry   = {carry_generate, carry_i};
  assign sum_o   = half_sum ^ carry[WIDTH-1:0];
  assign carry_o = carry[WIDTH];

`ifndef SYNTHESIS
  logic known;

  assign known = !$isunknown({left_i, right_i, carry_i});

  `VQ_ASSERT(a_prefix_sum, clk_i, rst_ni,
             !known || {carry_o, sum_o} == (WIDTH + 1)'(left_i) + (WIDTH + 1)'(right_i) + carry_i)
`endif

endmodule
