`include "vq_assert.svh"

module vq_ot_hash
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_ot_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic        [       31:0] key_i,
    output vq_ot_addr_t [OT_WAYS-1:0] bucket_o
);

  // stage 1: one product per key byte, cut to the bits that reach bit 31
  logic [OT_WAYS-1:0][OT_HASH_BYTES-1:0][31:0] product_d;
  logic [OT_WAYS-1:0][OT_HASH_BYTES-1:0][31:0] product_q;

  always_comb begin
    for (int w = 0; w < OT_WAYS; w++) begin
      for (int b = 0; b < OT_HASH_BYTES; b++) begin
        product_d[w][b] = (32'(key_i[b*8+:8]) * OT_HASH_MULT[w]) << (8 * b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else begin
      product_q <= product_d;
    end
  end

  // stage 2: pairs
  logic [OT_WAYS-1:0][1:0][31:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else begin
      for (int w = 0; w < OT_WAYS; w++) begin
        pair_q[w][0] <= product_q[w][0] + product_q[w][1];
        pair_q[w][1] <= product_q[w][2] + product_q[w][3];
      end
    end
  end

  // stage 3: sum and top bits
  logic [OT_WAYS-1:0][31:0] sum;

  always_comb begin
    for (int w = 0; w < OT_WAYS; w++) begin
      sum[w] = pair_q[w][0] + pair_q[w][1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_o <= '0;
    end else begin
      for (int w = 0; w < OT_WAYS; w++) begin
        bucket_o[w] <= sum[w][31-:OT_BUCKET_W];
      end
    end
  end

  `VQ_ASSERT_KNOWN(a_hash_bucket_known, clk_i, rst_ni, bucket_o)

endmodule
