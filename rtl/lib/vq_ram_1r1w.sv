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
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef VQ_RAM_MACROS
  // arrays above this size are built from register-file macros
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit MACROS = (WIDTH * DEPTH) > FLOP_MAX_BITS;

  function automatic int unsigned pow2_floor(input int unsigned value);
    int unsigned result = 1;
    while (result * 2 <= value) begin
      result = result * 2;
    end
    return result;
  endfunction
`else
  localparam bit MACROS = 1'b0;
`endif

  logic [WIDTH-1:0] read_word;

  if (!MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_q  [DEPTH];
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

    assign read_word = read_q;

  end else begin : g_macros
`ifdef VQ_RAM_MACROS
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : 64;
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);

    // Narrow words share a tile row and are written under the bit mask, which
    // halves the tile count of a 32-bit array.
    localparam bit PACKED = (TILE_DEPTH == 64) && (DEPTH > 64) && (2 * WIDTH <= TILE_WIDTH);
    localparam int unsigned PACK = PACKED ? pow2_floor(TILE_WIDTH / WIDTH) : 1;
    localparam int unsigned PACK_W = $clog2(PACK);
    localparam int unsigned PACK_SEL_W = (PACK > 1) ? PACK_W : 1;
    localparam int unsigned ROWS = (DEPTH + PACK - 1) >> PACK_W;
    localparam int unsigned BANKS = (ROWS + TILE_DEPTH - 1) >> TILE_AW;
    localparam int unsigned ROW_AW = TILE_AW + ((BANKS > 1) ? $clog2(BANKS) : 0);
    localparam int unsigned ROW_W = PACK * WIDTH;

    logic [    ROW_AW-1:0] write_row;
    logic [    ROW_AW-1:0] read_row;
    logic [PACK_SEL_W-1:0] write_slot;
    logic [PACK_SEL_W-1:0] read_slot;
    logic [     ROW_W-1:0] write_data;
    logic [     ROW_W-1:0] write_mask;
    // the slot register is unused where a row holds one word
    // verilator lint_off UNUSEDSIGNAL
    logic [PACK_SEL_W-1:0] read_slot_q;
    // verilator lint_on UNUSEDSIGNAL
    logic [     ROW_W-1:0] read_data;

    // address split: row of the tiles, slot within the row
    assign write_row  = ROW_AW'(32'(waddr_i) >> PACK_W);
    assign read_row   = ROW_AW'(32'(raddr_i) >> PACK_W);
    assign write_slot = PACK_SEL_W'(32'(waddr_i) & (PACK - 1));
    assign read_slot  = PACK_SEL_W'(32'(raddr_i) & (PACK - 1));

    // write data in every slot, mask on the addressed one
    always_comb begin
      for (int unsigned slot = 0; slot < PACK; slot++) begin
        write_data[slot*WIDTH+:WIDTH] = wdata_i;
        write_mask[slot*WIDTH+:WIDTH] = {WIDTH{write_slot == PACK_SEL_W'(slot)}};
      end
    end

    vq_ram_tiles #(
        .TILE_DEPTH(TILE_DEPTH),
        .BANKS     (BANKS),
        .WIDTH     (ROW_W)
    ) u_tiles (
        .wclk_i (clk_i),
        .wrst_ni(rst_ni),
        .we_i   (we_i),
        .waddr_i(write_row),
        .wdata_i(write_data),
        .wmask_i(write_mask),
        .rclk_i (clk_i),
        .rrst_ni(rst_ni),
        .re_i   (re_i),
        .raddr_i(read_row),
        .rdata_o(read_data)
    );

    // the tiles hold the row of the last read, so its slot selects the word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_slot_q <= read_slot;
      end
    end

    if (PACK > 1) begin : g_slot
      assign read_word = read_data[read_slot_q*WIDTH+:WIDTH];
    end else begin : g_row
      assign read_word = read_data;
    end
`endif
  end

  if (READ_LATENCY == 1) begin : g_latency1
    assign rdata_o = read_word;
  end else begin : g_latency2
    logic [WIDTH-1:0] out_q;
    always_ff @(posedge clk_i) begin
      out_q <= read_word;
    end
    assign rdata_o = out_q;
  end

  `VQ_ASSERT(a_ram_waddr_range, clk_i, rst_ni, we_i |-> (32'(waddr_i) < DEPTH))
  `VQ_ASSERT(a_ram_raddr_range, clk_i, rst_ni, re_i |-> (32'(raddr_i) < DEPTH))
  `VQ_ASSERT_KNOWN(a_ram_we_known, clk_i, rst_ni, we_i)
  `VQ_ASSERT_KNOWN(a_ram_re_known, clk_i, rst_ni, re_i)

endmodule
