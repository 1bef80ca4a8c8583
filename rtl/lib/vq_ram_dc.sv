`include "vq_assert.svh"

// dual-clock register file for the message fifos, registered read
module vq_ram_dc #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              wclk_i,
    input  logic              wrst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              rclk_i,
    input  logic              rrst_ni,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef VQ_RAM_MACROS
  // arrays above this size are built from register-file macros
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit MACROS = (WIDTH * DEPTH) > FLOP_MAX_BITS;
`else
  localparam bit MACROS = 1'b0;
`endif

  if (!MACROS) begin : g_flops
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

  end else begin : g_macros
`ifdef VQ_RAM_MACROS
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : 64;
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) >> TILE_AW;
    localparam int unsigned ROW_AW = TILE_AW + ((BANKS > 1) ? $clog2(BANKS) : 0);

    // written in the write clock and read in the read clock
    vq_ram_tiles #(
        .TILE_DEPTH(TILE_DEPTH),
        .BANKS     (BANKS),
        .WIDTH     (WIDTH)
    ) u_tiles (
        .wclk_i (wclk_i),
        .wrst_ni(wrst_ni),
        .we_i   (we_i),
        .waddr_i(ROW_AW'(waddr_i)),
        .wdata_i(wdata_i),
        .wmask_i({WIDTH{1'b1}}),
        .rclk_i (rclk_i),
        .rrst_ni(rrst_ni),
        .re_i   (re_i),
        .raddr_i(ROW_AW'(raddr_i)),
        .rdata_o(rdata_o)
    );
`endif
  end

  `VQ_ASSERT_KNOWN(a_dc_we_known, wclk_i, wrst_ni, we_i)
  `VQ_ASSERT_KNOWN(a_dc_re_known, rclk_i, rrst_ni, re_i)

endmodule
