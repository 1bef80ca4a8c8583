`include "vq_assert.svh"

module vq_decoder
  import vq_pkg::*;
  import vq_front_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic                       in_valid_i,
    input  logic        [        31:0] in_index_i,
    input  logic        [MSG_BITS-1:0] in_data_i,
    output logic                       in_ready_o,
    output logic                       out_valid_o,
    output vq_decoded_t                out_o,
    input  logic                       out_pop_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 3);

  // input register
  logic                take;
  logic                raw_valid_q;
  logic [        31:0] raw_index_q;
  logic [MSG_BITS-1:0] raw_data_q;

  // the take reads a copy of ready, so that the ready register drives the port alone
  (* keep *)
  logic                take_ready_q;

  assign take = in_valid_i && take_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q <= 1'b0;
    end else begin
      raw_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      raw_index_q <= in_index_i;
      raw_data_q  <= in_data_i;
    end
  end

  // fields and the two crc halves
  logic    [CRC_HALF*8-1:0] head_bytes;
  logic    [CRC_HALF*8-1:0] tail_bytes;
  vq_msg_t                  fields;

  assign head_bytes = raw_data_q[CRC_HALF*8-1:0];
  assign tail_bytes = raw_data_q[CRC_BYTES*8-1:CRC_HALF*8];

  always_comb begin
    fields.msg_type    = vq_msg_type_e'(raw_data_q[7:4]);
    fields.retrans     = raw_data_q[1];
    fields.side        = vq_side_e'(raw_data_q[0]);
    fields.session     = raw_data_q[15:8];
    fields.participant = 16'(msg_field(raw_data_q, 2, 2));
    fields.symbol      = 16'(msg_field(raw_data_q, 4, 2));
    fields.seq         = 32'(msg_field(raw_data_q, 6, 4));
    fields.order_id    = 32'(msg_field(raw_data_q, 10, 4));
    fields.price       = PRICE_W'(msg_field(raw_data_q, 14, 4));
    fields.qty         = QTY_W'(msg_field(raw_data_q, 18, 4));
    fields.timestamp   = TIME_W'(msg_field(raw_data_q, 22, 8));
  end

  logic           split_valid_q;
  logic    [31:0] split_index_q;
  vq_msg_t        split_msg_q;
  logic    [15:0] head_crc_q;
  logic    [15:0] tail_crc_q;
  logic    [15:0] wire_crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else begin
      split_valid_q <= raw_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (raw_valid_q) begin
      split_index_q <= raw_index_q;
      split_msg_q   <= fields;
      head_crc_q    <= crc16_run(16'hFFFF, head_bytes);
      tail_crc_q    <= crc16_run(16'h0000, tail_bytes);
      wire_crc_q    <= 16'(msg_field(raw_data_q, CRC_BYTES, 2));
    end
  end

  // the crc is linear, so the head's value is carried across the tail's
  // bytes as zeros and added to the tail's own
  logic        [15:0] crc;
  logic               known_type;
  vq_decoded_t        decoded;

  assign crc = crc16_run(head_crc_q, '0) ^ tail_crc_q;
  assign known_type = split_msg_q.msg_type >= MSG_ADD && split_msg_q.msg_type <= MSG_HEARTBEAT;

  always_comb begin
    decoded.index = split_index_q;
    decoded.msg   = split_msg_q;
    if (crc != wire_crc_q) begin
      decoded.cause = CAUSE_CRC;
    end else if (!known_type) begin
      decoded.cause = CAUSE_UNKNOWN_TYPE;
    end else begin
      decoded.cause = CAUSE_NONE;
    end
  end

  // output queue
  vq_decoded_t                entry_q [DEPTH];
  logic        [   PTR_W-1:0] head_q;
  logic        [   PTR_W-1:0] tail_q;
  logic        [ COUNT_W-1:0] count_q;
  logic        [CREDIT_W-1:0] in_use;
  logic                       push;
  logic                       pop;

  assign push = split_valid_q;
  assign pop  = out_pop_i && count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (32'(tail_q) == DEPTH - 1) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (32'(head_q) == DEPTH - 1) ? '0 : head_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail_q] <= decoded;
    end
  end

  // credits: messages in the two stages hold their place in the queue
  logic [CREDIT_W:0] in_use_next;
  logic              ready_q;

  assign in_use = CREDIT_W'(count_q) + CREDIT_W'(raw_valid_q) + CREDIT_W'(split_valid_q);
  assign in_use_next = (CREDIT_W + 1)'(in_use) + (CREDIT_W + 1)'(take) - (CREDIT_W + 1)'(pop);

  // Ready is registered from next cycle's credit count. It follows enable a cycle
  // late, which only holds messages back for one cycle after the sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      take_ready_q <= 1'b0;
    end else begin
      ready_q <= enable_i && 32'(in_use_next) < DEPTH;
      take_ready_q <= enable_i && 32'(in_use_next) < DEPTH;
    end
  end

  assign in_ready_o = ready_q;

  assign out_valid_o = count_q != '0;
  assign out_o = entry_q[head_q];

  `VQ_ASSERT(a_dec_no_overflow, clk_i, rst_ni, push |-> (32'(count_q) < DEPTH || pop))
  `VQ_ASSERT(a_dec_pop_valid, clk_i, rst_ni, out_pop_i |-> out_valid_o)
  `VQ_ASSERT(a_dec_ready_copy, clk_i, rst_ni, take_ready_q == ready_q)
  `VQ_ASSERT(a_dec_credit, clk_i, rst_ni, in_ready_o |-> 32'(in_use) < DEPTH)
  `VQ_ASSERT(a_dec_take_enabled, clk_i, rst_ni, take |-> enable_i)
  `VQ_ASSERT_KNOWN(a_dec_ready_known, clk_i, rst_ni, in_ready_o)
  `VQ_ASSERT_KNOWN(a_dec_valid_known, clk_i, rst_ni, out_valid_o)
  `VQ_ASSERT_KNOWN(a_dec_cause_known, clk_i, rst_ni, out_valid_o && out_o.cause != CAUSE_NONE)

endmodule
