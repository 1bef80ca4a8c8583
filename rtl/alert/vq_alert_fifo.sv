`include "vq_assert.svh"

module vq_alert_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               write_i,
    input  T                   data_i,
    input  logic               pop_i,
    output logic               valid_o,
    output T                   head_o,
    output logic [COUNT_W-1:0] count_o
);

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("fifo depth must be a power of two");
  end

  T                   mem_q       [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (write_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(write_i) - COUNT_W'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  assign valid_o = count_q != '0;
  assign head_o  = mem_q[read_ptr_q];
  assign count_o = count_q;

  `VQ_ASSERT_NEVER(a_fifo_overflow, clk_i, rst_ni, write_i && !pop_i && count_q == COUNT_W'(DEPTH))
  `VQ_ASSERT_NEVER(a_fifo_underflow, clk_i, rst_ni, pop_i && count_q == '0)
  `VQ_ASSERT(a_fifo_count_range, clk_i, rst_ni, count_q <= COUNT_W'(DEPTH))
  `VQ_ASSERT_KNOWN(a_fifo_write_known, clk_i, rst_ni, write_i ? data_i : '0)
  `VQ_ASSERT_KNOWN(a_fifo_control_known, clk_i, rst_ni, {write_i, pop_i})

endmodule
