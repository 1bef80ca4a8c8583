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

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned SLICE_W = 64;
  localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  T                   mem_q       [DEPTH];
  T                   head_q      [    2];
  logic               head_sel_q;
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [  PTR_W-1:0] read_next_q;
  logic [COUNT_W-1:0] count_q;

  // the stream's ready only selects between counts formed from registers
  logic [COUNT_W-1:0] count_up;
  logic [COUNT_W-1:0] count_down;

  assign count_up   = count_q + 1'b1;
  assign count_down = count_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      read_next_q <= PTR_W'(1);
      count_q <= '0;
      head_sel_q <= 1'b0;
    end else begin
      if (write_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q  <= read_next_q;
        read_next_q <= read_next_q + 1'b1;
        head_sel_q  <= !head_sel_q;
      end
      case ({write_i, pop_i})
        2'b10:   count_q <= count_up;
        2'b01:   count_q <= count_down;
        default: count_q <= count_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  // Prefetched head. One of two registers holds the head and the other the
  // record behind it, so a pop only flips the selection and loads no data
  // register from the stream's ready. A write into an empty FIFO, or behind
  // a lone head, goes straight to the register it belongs in.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 2; i++) begin
      if (head_sel_q != 1'(i)) begin
        head_q[i] <= write_i && count_q == COUNT_W'(1) ? data_i : mem_q[read_next_q];
      end else if (write_i && count_q == '0) begin
        head_q[i] <= data_i;
      end
    end
  end

  // The output multiplexer takes its select from copies of the head selection,
  // one for each slice of 64 bits, because the selection alone would drive
  // every bit of the record into the stream's beat multiplexer.
  (* keep *)
  logic [SLICES-1:0] out_sel_q;
  logic [ WIDTH-1:0] head_bits [2];
  logic [ WIDTH-1:0] head_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_sel_q <= '0;
    end else begin
      out_sel_q <= {SLICES{head_sel_q ^ pop_i}};
    end
  end

  assign head_bits[0] = head_q[0];
  assign head_bits[1] = head_q[1];

  always_comb begin
    for (int b = 0; b < WIDTH; b++) begin
      head_out[b] = head_bits[out_sel_q[b/SLICE_W]][b];
    end
  end

  assign valid_o = count_q != '0;
  assign head_o  = T'(head_out);
  assign count_o = count_q;

  `VQ_ASSERT_NEVER(a_fifo_overflow, clk_i, rst_ni, write_i && !pop_i && count_q == COUNT_W'(DEPTH))
  `VQ_ASSERT_NEVER(a_fifo_underflow, clk_i, rst_ni, pop_i && count_q == '0)
  `VQ_ASSERT(a_fifo_count_range, clk_i, rst_ni, count_q <= COUNT_W'(DEPTH))
  `VQ_ASSERT(a_fifo_next_ptr, clk_i, rst_ni, read_next_q == read_ptr_q + 1'b1)
  `VQ_ASSERT(a_fifo_head_copy, clk_i, rst_ni, count_q != '0 |-> head_o == mem_q[read_ptr_q])
  `VQ_ASSERT(a_fifo_select_copies, clk_i, rst_ni, out_sel_q == {SLICES{head_sel_q}})
  `VQ_ASSERT(a_fifo_pop_spacing, clk_i, rst_ni, pop_i |=> !pop_i)
  `VQ_ASSERT(a_fifo_next_copy, clk_i, rst_ni, count_q > COUNT_W'(1) && !$past(pop_i)
                                              |-> head_q[!head_sel_q] == mem_q[read_next_q])
  `VQ_ASSERT_KNOWN(a_fifo_write_known, clk_i, rst_ni, write_i ? data_i : '0)
  `VQ_ASSERT_KNOWN(a_fifo_control_known, clk_i, rst_ni, {write_i, pop_i})

endmodule
