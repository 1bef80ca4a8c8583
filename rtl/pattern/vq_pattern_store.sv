`include "vq_assert.svh"

module vq_pattern_store
  import vq_pattern_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     read_i,
    input logic [PAT_EPISODE_W-1:0] read_id_i,
    input logic [PAT_EPISODE_W-1:0] next_id_i,
    input logic [PAT_EPISODE_W-1:0] update_id_i,
    input logic                     write_i,
    input logic [        WIDTH-1:0] word_i,

    output logic [WIDTH-1:0] word_o,
    output logic [WIDTH-1:0] written_o
);

  // stages are counted from the read, which the caller places at stage 8
  // for the totals and at stage 12 for the fired bits
  localparam int unsigned UPDATE = 2;

  typedef logic [PAT_EPISODE_W-1:0] episode_id_t;
  typedef logic [WIDTH-1:0] word_t;

  // episode words
  word_t                           rdata;
  word_t       [UPDATE+2:UPDATE+1] line_q;
  logic        [UPDATE+2:UPDATE+1] line_write_q;
  episode_id_t [UPDATE+2:UPDATE+1] line_id_q;

  vq_ram_1r1w #(
      .WIDTH       (WIDTH),
      .DEPTH       (PAT_EPISODES),
      .READ_LATENCY(2)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (line_write_q[UPDATE+1]),
      .waddr_i(line_id_q[UPDATE+1]),
      .wdata_i(line_q[UPDATE+1]),
      .re_i   (read_i),
      .raddr_i(read_id_i),
      .rdata_o(rdata)
  );

  // stage 1: the newer word of the two accesses after this one's read and
  // before the one ahead, which is taken at stage 2
  logic  pre_hit_q;
  word_t pre_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_hit_q <= 1'b0;
    end else begin
      pre_hit_q <= (line_write_q[UPDATE+1] && (line_id_q[UPDATE+1] == next_id_i)) ||
                   (line_write_q[UPDATE+2] && (line_id_q[UPDATE+2] == next_id_i));
    end
  end

  always_ff @(posedge clk_i) begin
    pre_q <= (line_write_q[UPDATE+1] && (line_id_q[UPDATE+1] == next_id_i)) ?
             line_q[UPDATE+1] : line_q[UPDATE+2];
  end

  // stage 2: the word before the update
  logic link;

  assign link = line_write_q[UPDATE+1] && (line_id_q[UPDATE+1] == update_id_i);

  always_comb begin
    if (link) begin
      word_o = line_q[UPDATE+1];
    end else if (pre_hit_q) begin
      word_o = pre_q;
    end else begin
      word_o = rdata;
    end
  end

  // write register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_write_q <= '0;
    end else begin
      line_write_q <= {line_write_q[UPDATE+1], write_i};
    end
  end

  always_ff @(posedge clk_i) begin
    line_q    <= {line_q[UPDATE+1], word_i};
    line_id_q <= {line_id_q[UPDATE+1], update_id_i};
  end

  assign written_o = line_q[UPDATE+1];

  `VQ_ASSERT_KNOWN(a_store_control_known, clk_i, rst_ni, {read_i, write_i, line_write_q})
  `VQ_ASSERT_KNOWN(a_store_write_id_known, clk_i, rst_ni,
                   line_write_q[UPDATE+1] ? line_id_q[UPDATE+1] : '0)

endmodule
