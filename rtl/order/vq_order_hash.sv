`include "vq_assert.svh"

module vq_order_hash
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_order_pkg::*;
#(
    parameter int unsigned BUCKETS = OT_BUCKETS
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  vq_ot_key_t     key_i,
    output vq_ot_buckets_t bucket_o
);

  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS);

  logic [31:0] folded;
  logic [OT_WAYS-1:0][31:0] sum_d;
  logic [OT_WAYS-1:0][31:0] sum_q;
  logic [OT_WAYS-1:0][31:0] carry_d;
  logic [OT_WAYS-1:0][31:0] carry_q;
  vq_ot_buckets_t bucket_d;
  vq_ot_buckets_t bucket_q;

  // k = id xor (session << 26)
  assign folded = key_i[31:0] ^ (32'(key_i[OT_KEY_W-1:32]) << 26);

  // The product mod 2^32 leaves stage 1 in carry-save form, as a sum and a
  // carry word, because one carry-propagate add of 32 bits takes most of a
  // cycle. The shifted copies of the key, one per set bit of the multiplier,
  // are reduced three to two in rounds.
  always_comb begin
    for (int way = 0; way < OT_WAYS; way++) begin
      logic [31:0] mult;
      logic [31:0] terms[32];
      logic [31:0] next_terms[32];
      int count;
      int next_count;
      mult  = hash_mult(way);
      count = 0;
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        terms[bit_index] = '0;
        next_terms[bit_index] = '0;
      end
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (mult[bit_index]) begin
          terms[count] = folded << bit_index;
          count = count + 1;
        end
      end
      for (int round = 0; round < 8; round++) begin
        next_count = 0;
        for (int first = 0; first < 32; first += 3) begin
          if (first + 2 < count) begin
            next_terms[next_count] = terms[first] ^ terms[first+1] ^ terms[first+2];
            next_terms[next_count+1] = ((terms[first] & terms[first+1])
                                        | (terms[first] & terms[first+2])
                                        | (terms[first+1] & terms[first+2])) << 1;
            next_count = next_count + 2;
          end else begin
            for (int rest = 0; rest < 3; rest++) begin
              if (first + rest < count) begin
                next_terms[next_count] = terms[first+rest];
                next_count = next_count + 1;
              end
            end
          end
        end
        if (count > 2) begin
          terms = next_terms;
          count = next_count;
        end
      end
      sum_d[way]   = terms[0];
      carry_d[way] = count > 1 ? terms[1] : '0;
    end
  end

  always_comb begin
    for (int way = 0; way < OT_WAYS; way++) begin
      logic [31:0] product;
      product = sum_q[way] + carry_q[way];
      bucket_d[way] = OT_BUCKET_W'(product >> (32 - BUCKET_BITS));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      carry_q <= '0;
      bucket_q <= '0;
    end else begin
      sum_q <= sum_d;
      carry_q <= carry_d;
      bucket_q <= bucket_d;
    end
  end

  assign bucket_o = bucket_q;

  for (genvar way = 0; way < OT_WAYS; way++) begin : g_check
    `VQ_ASSERT(a_hash_bucket_range, clk_i, rst_ni, 32'(bucket_q[way]) < BUCKETS)
  end

endmodule
