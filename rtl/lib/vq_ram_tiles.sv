`include "vq_assert.svh"

// banks of register-file macros, side by side for width
module vq_ram_tiles #(
    parameter  int unsigned TILE_DEPTH = 64,
    parameter  int unsigned BANKS      = 1,
    parameter  int unsigned WIDTH      = 64,
    localparam int unsigned TILE_AW    = $clog2(TILE_DEPTH),
    localparam int unsigned BANK_W     = (BANKS > 1) ? $clog2(BANKS) : 0,
    localparam int unsigned ROW_AW     = TILE_AW + BANK_W
) (
    input  logic              wclk_i,
    input  logic              wrst_ni,
    input  logic              we_i,
    input  logic [ROW_AW-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [ WIDTH-1:0] wmask_i,
    input  logic              rclk_i,
    input  logic              rrst_ni,
    input  logic              re_i,
    input  logic [ROW_AW-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // The 128 x 64 tile is never used: its supply rails end 24 nm from its
  // signal pins, inside the wide-metal spacing of M4, so no route into those
  // pins is free of design rule violations.
  localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = COLUMNS * TILE_WIDTH;
  localparam int unsigned BANK_SEL_W = (BANKS > 1) ? BANK_W : 1;

  logic [BANK_SEL_W-1:0] write_bank;
  logic [BANK_SEL_W-1:0] read_bank;
  logic [   TILE_AW-1:0] write_line;
  logic [   TILE_AW-1:0] read_line;
  logic [     ROW_W-1:0] write_data;
  logic [     ROW_W-1:0] write_mask;
  // pad bits of the last tile column are never written or read
  // verilator lint_off UNUSEDSIGNAL
  logic [     ROW_W-1:0] bank_rdata [BANKS];
  logic [     ROW_W-1:0] read_data;
  // verilator lint_on UNUSEDSIGNAL

  // address split
  assign write_line = waddr_i[TILE_AW-1:0];
  assign read_line  = raddr_i[TILE_AW-1:0];
  assign write_data = ROW_W'(wdata_i);
  assign write_mask = ROW_W'(wmask_i);

  if (BANKS > 1) begin : g_bank_address
    assign write_bank = waddr_i[ROW_AW-1:TILE_AW];
    assign read_bank  = raddr_i[ROW_AW-1:TILE_AW];
  end else begin : g_one_bank
    assign write_bank = '0;
    assign read_bank  = '0;
  end

  // tiles
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_we;
    logic bank_re;

    assign bank_we = we_i && (write_bank == BANK_SEL_W'(bank));
    assign bank_re = re_i && (read_bank == BANK_SEL_W'(bank));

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
            .wmask_in (write_mask[column*TILE_WIDTH+:TILE_WIDTH])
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
            .wmask_in (write_mask[column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
  end

  // Only the addressed bank is read and every tile holds its output, so the
  // bank of the last read selects the word. The select is a data path
  // register and is left without reset, like the tile outputs.
  if (BANKS > 1) begin : g_select
    logic [BANK_SEL_W-1:0] read_bank_q;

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

  `VQ_ASSERT(a_tiles_waddr_range, wclk_i, wrst_ni, we_i |-> (32'(waddr_i) < BANKS * TILE_DEPTH))
  `VQ_ASSERT(a_tiles_raddr_range, rclk_i, rrst_ni, re_i |-> (32'(raddr_i) < BANKS * TILE_DEPTH))
  `VQ_ASSERT_KNOWN(a_tiles_we_known, wclk_i, wrst_ni, we_i)
  `VQ_ASSERT_KNOWN(a_tiles_re_known, rclk_i, rrst_ni, re_i)
  `VQ_ASSERT_KNOWN(a_tiles_waddr_known, wclk_i, wrst_ni, we_i ? waddr_i : '0)
  `VQ_ASSERT_KNOWN(a_tiles_raddr_known, rclk_i, rrst_ni, re_i ? raddr_i : '0)
  `VQ_COVER(c_tiles_last_bank_read, rclk_i, rrst_ni, re_i && (read_bank == BANK_SEL_W'(BANKS - 1)))

endmodule
