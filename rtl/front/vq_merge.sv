`include "vq_assert.svh"

module vq_merge
  import vq_pkg::*;
  import vq_front_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     enable_i,
    input  logic                     dec0_valid_i,
    input  vq_decoded_t              dec0_i,
    output logic                     dec0_pop_o,
    input  logic                     dec1_valid_i,
    input  vq_decoded_t              dec1_i,
    output logic                     dec1_pop_o,
    input  logic                     cmd_valid_i,
    input  vq_cmd_t                  cmd_i,
    output logic                     cmd_ready_o,
    input  logic                     pause_i,
    input  logic        [TIME_W-1:0] time_ns_i,
    output logic                     merge_valid_o,
    output vq_slot_t                 merge_slot_o
);

  // port choice, round-robin when both ports hold a message
  logic        bubble_q;
  logic        favour1_q;
  logic        open;
  logic        take0;
  logic        take1;
  logic        take_msg;
  logic        take_cmd;
  vq_decoded_t chosen;

  assign open = enable_i && !bubble_q;
  assign take0 = open && !pause_i && dec0_valid_i && !(dec1_valid_i && favour1_q);
  assign take1 = open && !pause_i && dec1_valid_i && !(dec0_valid_i && !favour1_q);
  assign take_msg = take0 || take1;
  assign chosen = take1 ? dec1_i : dec0_i;

  // commands fill the slots that no message takes, except a replace's bubble
  assign cmd_ready_o = open && !take_msg;
  assign take_cmd = cmd_valid_i && cmd_ready_o;

  assign dec0_pop_o = take0;
  assign dec1_pop_o = take1;

  // merge output
  vq_slot_t slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q    <= '0;
      bubble_q  <= 1'b0;
      favour1_q <= 1'b0;
    end else begin
      slot_q <= '0;
      if (take_msg) begin
        slot_q.kind  <= SLOT_EVENT;
        slot_q.port  <= take1;
        slot_q.index <= chosen.index;
        slot_q.msg   <= chosen.msg;
        slot_q.cause <= chosen.cause;
      end else if (take_cmd) begin
        slot_q.kind <= SLOT_COMMAND;
        slot_q.cmd  <= cmd_i;
      end
      bubble_q <= take_msg && chosen.msg.msg_type == MSG_REPLACE;
      if (take_msg) begin
        favour1_q <= !take1;
      end
    end
  end

  // the skew check uses the time of the cycle in which the slot leaves here
  always_comb begin
    merge_slot_o = slot_q;
    merge_slot_o.stream_time = time_ns_i;
  end

  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= take_msg || take_cmd;
    end
  end

  assign merge_valid_o = valid_q;

  `VQ_ASSERT_NEVER(a_merge_one_port, clk_i, rst_ni, take0 && take1)
  `VQ_ASSERT(a_merge_pop0_valid, clk_i, rst_ni, dec0_pop_o |-> dec0_valid_i)
  `VQ_ASSERT(a_merge_pop1_valid, clk_i, rst_ni, dec1_pop_o |-> dec1_valid_i)
  `VQ_ASSERT(
      a_merge_bubble, clk_i, rst_ni,
      (slot_q.kind == SLOT_EVENT && slot_q.msg.msg_type == MSG_REPLACE) |=> slot_q.kind == SLOT_EMPTY)
  `VQ_ASSERT(a_merge_rr, clk_i, rst_ni,
             take_msg && dec0_valid_i && dec1_valid_i |-> take1 == favour1_q)
  `VQ_ASSERT_KNOWN(a_merge_cmd_known, clk_i, rst_ni, take_cmd ? cmd_i.op : CMD_NONE)
  `VQ_ASSERT_KNOWN(a_merge_kind_known, clk_i, rst_ni, slot_q.kind)
  `VQ_ASSERT_KNOWN(a_merge_ready_known, clk_i, rst_ni, cmd_ready_o)
  `VQ_ASSERT(a_merge_valid_kind, clk_i, rst_ni, merge_valid_o == (slot_q.kind != SLOT_EMPTY))

endmodule
