`include "vq_assert.svh"

// dual-clock register file for the message fifos, registered read
module vq_ram_dc #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 32,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              wclk_i,
  input  logic              wrst_ni,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic              rclk_i,
  input  logic              rrst_ni,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge wclk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge rclk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  `VQ_ASSERT_KNOWN(a_dc_we_known, wclk_i, wrst_ni, we_i)
  `VQ_ASSERT_KNOWN(a_dc_re_known, rclk_i, rrst_ni, re_i)

endmodule
