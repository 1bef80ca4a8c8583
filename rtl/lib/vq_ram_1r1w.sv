`include "vq_assert.svh"

// one read port, one write port, one clock. A read of the address being
// written in the same cycle returns the old contents, so callers forward.
module vq_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256,
  parameter int unsigned READ_LATENCY = 1,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] read_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_q <= mem_q[raddr_i];
    end
  end

  if (READ_LATENCY == 1) begin : g_latency1
    assign rdata_o = read_q;
  end else begin : g_latency2
    logic [WIDTH-1:0] out_q;
    always_ff @(posedge clk_i) begin
      out_q <= read_q;
    end
    assign rdata_o = out_q;
  end

  `VQ_ASSERT(a_ram_waddr_range, clk_i, rst_ni, we_i |-> (32'(waddr_i) < DEPTH))
  `VQ_ASSERT(a_ram_raddr_range, clk_i, rst_ni, re_i |-> (32'(raddr_i) < DEPTH))
  `VQ_ASSERT_KNOWN(a_ram_we_known, clk_i, rst_ni, we_i)
  `VQ_ASSERT_KNOWN(a_ram_re_known, clk_i, rst_ni, re_i)

endmodule
