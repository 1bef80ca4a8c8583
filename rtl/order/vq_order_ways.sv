`include "vq_assert.svh"

module vq_order_ways
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_order_pkg::*;
#(
    parameter int unsigned BUCKETS = OT_BUCKETS
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    output logic                         init_done_o,
    output logic                         enable_o,
    // read, stage 3
    input  logic                         read_i,
    input  vq_ot_buckets_t               read_bucket_i,
    // rows for X1, stage 5
    input  logic           [OT_WAYS-1:0] x1_same_w_i,
    input  logic           [OT_WAYS-1:0] x1_same_h1_i,
    input  logic           [OT_WAYS-1:0] x1_same_h2_i,
    output vq_ot_rows_t                  x1_rows_o,
    // write, stage 7
    input  vq_ot_wrec_t                  write_i,
    input  vq_ot_rows_t                  write_rows_i,
    input  vq_ot_buckets_t               write_bucket_i,
    output vq_ot_rows_t                  final_rows_o,
    output logic           [OT_WAYS-1:0] final_wrote_o
);

  localparam int unsigned ADDR_W = $clog2(BUCKETS);

  logic                      init_done_q;
  (* keep *)
  logic                      init_done_out_q;
  logic        [   ADDR_W:0] init_ptr_q;
  vq_ot_rows_t               ram_rows;
  vq_ot_rows_t               final_rows;
  logic        [OT_WAYS-1:0] final_wrote;
  vq_ot_rows_t               hist1_rows_q;
  vq_ot_rows_t               hist2_rows_q;
  logic        [OT_WAYS-1:0] hist1_wrote_q;
  logic        [OT_WAYS-1:0] hist2_wrote_q;

  // initialization sweep, one bucket row of every way a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q     <= 1'b0;
      init_done_out_q <= 1'b0;
      init_ptr_q      <= '0;
    end else if (!init_done_q) begin
      init_ptr_q <= init_ptr_q + 1'b1;
      if (init_ptr_q == (ADDR_W + 1)'(BUCKETS - 1)) begin
        init_done_q     <= 1'b1;
        init_done_out_q <= 1'b1;
      end
    end
  end

  // the unit's port and the unit's own logic each have a copy of the flag
  assign init_done_o = init_done_out_q;
  assign enable_o = init_done_q;

  // rows after this cycle's write at W
  always_comb begin
    final_rows  = write_rows_i;
    final_wrote = '0;
    if (write_i.kind != OP_NONE) begin
      for (int way = 0; way < OT_WAYS; way++) begin
        if (write_i.way_we && write_i.way_sel == OT_WAY_W'(way)) begin
          final_rows[way][write_i.pos_sel] = write_i.way_entry;
          final_wrote[way] = 1'b1;
        end
        if (write_i.kind == OP_SCRUB) begin
          for (int pos = 0; pos < OT_BUCKET_ENTRIES; pos++) begin
            if (write_i.wipe[way][pos]) begin
              final_rows[way][pos].valid = 1'b0;
              final_wrote[way] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign final_rows_o  = final_rows;
  assign final_wrote_o = final_wrote;

  for (genvar way = 0; way < OT_WAYS; way++) begin : g_way
    logic                    we;
    logic       [ADDR_W-1:0] waddr;
    vq_ot_row_t              wdata;

    assign we = !init_done_q || final_wrote[way];
    assign waddr = init_done_q ? ADDR_W'(write_bucket_i[way]) : init_ptr_q[ADDR_W-1:0];
    assign wdata = init_done_q ? final_rows[way] : '0;

    vq_ram_1r1w #(
        .WIDTH       (OT_ROW_W),
        .DEPTH       (BUCKETS),
        .READ_LATENCY(2)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (read_i),
        .raddr_i(ADDR_W'(read_bucket_i[way])),
        .rdata_o(ram_rows[way])
    );
  end

  // rows written since the read was issued, youngest first
  always_comb begin
    for (int way = 0; way < OT_WAYS; way++) begin
      if (x1_same_w_i[way] && final_wrote[way]) begin
        x1_rows_o[way] = final_rows[way];
      end else if (x1_same_h1_i[way] && hist1_wrote_q[way]) begin
        x1_rows_o[way] = hist1_rows_q[way];
      end else if (x1_same_h2_i[way] && hist2_wrote_q[way]) begin
        x1_rows_o[way] = hist2_rows_q[way];
      end else begin
        x1_rows_o[way] = ram_rows[way];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist1_rows_q  <= '0;
      hist2_rows_q  <= '0;
      hist1_wrote_q <= '0;
      hist2_wrote_q <= '0;
    end else begin
      hist1_rows_q  <= final_rows;
      hist1_wrote_q <= final_wrote;
      hist2_rows_q  <= hist1_rows_q;
      hist2_wrote_q <= hist1_wrote_q;
    end
  end

  `VQ_ASSERT(a_ways_done_copy, clk_i, rst_ni, init_done_out_q == init_done_q)
  `VQ_ASSERT(a_ways_quiet_in_init, clk_i, rst_ni, init_done_q || (!read_i && final_wrote == '0))

endmodule
