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
    // tile geometry, without the 128 x 64 tile, whose pins cannot be routed
    // clean (see vq_ram_1r1w)
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : 64;
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) >> TILE_AW;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = COLUMNS * TILE_WIDTH;

    logic [ BANK_W-1:0] write_bank;
    logic [ BANK_W-1:0] read_bank;
    logic [TILE_AW-1:0] write_line;
    logic [TILE_AW-1:0] read_line;
    logic [  ROW_W-1:0] write_data;
    // pad bits of the last tile column are written but never read
    // verilator lint_off UNUSEDSIGNAL
    logic [  ROW_W-1:0] bank_rdata [BANKS];
    logic [  ROW_W-1:0] read_data;
    // verilator lint_on UNUSEDSIGNAL

    // address split: bank, line within the tile
    assign write_bank = BANK_W'(32'(waddr_i) >> TILE_AW);
    assign read_bank  = BANK_W'(32'(raddr_i) >> TILE_AW);
    assign write_line = TILE_AW'(waddr_i);
    assign read_line  = TILE_AW'(raddr_i);
    assign write_data = ROW_W'(wdata_i);

    // tiles, written in the write clock and read in the read clock
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_we;
      logic bank_re;

      assign bank_we = we_i && (write_bank == BANK_W'(bank));
      assign bank_re = re_i && (read_bank == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (rclk_i),
              .wclk     (wclk_i),
              .ren_in   (bank_re),
              .raddr_in (read_line),
              .rdata_out(bank_rdata[bank][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (bank_we),
              .waddr_in (write_line),
              .wdata_in (write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (rclk_i),
              .wclk     (wclk_i),
              .ren_in   (bank_re),
              .raddr_in (read_line),
              .rdata_out(bank_rdata[bank][column*TILE_WIDTH+:TILE_WIDTH]),
              .wen_in   (bank_we),
              .waddr_in (write_line),
              .wdata_in (write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // tiles hold their output, so the bank of the last read selects it
    if (BANKS > 1) begin : g_select
      logic [BANK_W-1:0] read_bank_q;

      always_ff @(posedge rclk_i) begin
        if (re_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign read_data = bank_rdata[read_bank_q];
    end else begin : g_single
      assign read_data = bank_rdata[0];
    end

    assign rdata_o = read_data[WIDTH-1:0];
`endif
  end

  `VQ_ASSERT_KNOWN(a_dc_we_known, wclk_i, wrst_ni, we_i)
  `VQ_ASSERT_KNOWN(a_dc_re_known, rclk_i, rrst_ni, re_i)

endmodule
