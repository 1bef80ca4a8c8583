`include "vq_assert.svh"

// assertions alone use the clock and reset
module vq_book_ovf_edit
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_book_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  vq_edit_e                                       edit_i,
    input  logic          [        PRICE_W-1:0]            order_price_i,
    input  logic          [          QTY_W-1:0]            qty_i,
    input  logic          [OVERFLOW_LEVELS-1:0]            equal_i,
    input  logic          [OVERFLOW_LEVELS-1:0]            ahead_i,
    input  logic          [OVERFLOW_LEVELS-1:0]            drains_i,
    input  logic          [OVERFLOW_LEVELS-1:0]            carry_i,
    input  logic          [OVERFLOW_LEVELS-1:0][AGG_W-1:0] updated_i,
    input  logic                                           move_out_i,
    input  vq_ovf_level_t                                  move_level_i,
    input  vq_ovf_level_t [OVERFLOW_LEVELS-1:0]            level_i,
    output vq_ovf_level_t [OVERFLOW_LEVELS-1:0]            level_o,
    output logic                                           match_o,
    output logic          [          AGG_W-1:0]            match_agg_o,
    output logic                                           agg_overflow_o,
    output logic                                           full_o,
    output logic                                           move_ok_o
);

  localparam int unsigned N = OVERFLOW_LEVELS;

  logic [N-1:0] equal;
  logic [N-1:0] ahead;
  logic [N-1:0] carry;
  logic [N-1:0] drains;
  logic [N-1:0][AGG_W-1:0] updated;

  // the compares come from the side stage, made before the forwarding select
  assign equal   = equal_i;
  assign ahead   = ahead_i;
  assign drains  = drains_i;
  assign carry   = carry_i;

  assign updated = updated_i;

  logic match;
  logic full;
  logic match_carry;
  logic match_drains;
  logic [AGG_W-1:0] match_agg;

  always_comb begin
    match_agg = '0;
    for (int i = 0; i < N; i++) begin
      match_agg |= equal[i] ? level_i[i].agg : '0;
    end
  end

  assign match = |equal;
  assign full = level_i[N-1].valid;
  assign match_carry = |(equal & carry);
  assign match_drains = |(equal & drains);

  // what the edit does
  logic do_update;
  logic do_remove;
  logic do_insert;
  logic move_ok;
  vq_ovf_level_t insert_level;

  always_comb begin
    do_update = 1'b0;
    do_remove = 1'b0;
    do_insert = 1'b0;
    move_ok = 1'b0;
    agg_overflow_o = 1'b0;
    full_o = 1'b0;
    insert_level = move_level_i;
    unique case (edit_i)
      EDIT_ADD: begin
        insert_level = '{valid: 1'b1, price: order_price_i, agg: qty_i};
        if (match) begin
          do_update = !match_carry;
          agg_overflow_o = match_carry;
        end else if (qty_i != '0) begin
          do_insert = !full;
          full_o = full;
        end
      end
      EDIT_SUB: begin
        do_update = match && !match_drains;
        do_remove = match && match_drains;
      end
      EDIT_MOVE: begin
        move_ok   = !move_out_i || match || !full;
        do_remove = move_ok && match;
        do_insert = move_ok && move_out_i;
      end
      default: ;
    endcase
  end

  // remove, then insert
  logic [N-1:0] remove_from;
  logic [N-1:0] insert_from;
  logic [N-1:0] remove_before;
  logic [N-1:0] insert_before;
  logic [N-1:0] ahead_next;
  logic removed_ahead;
  vq_ovf_level_t [N-1:0] level_next;
  vq_ovf_level_t [N-1:0] level_prev;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int j = 0; j < N; j++) begin
      seen |= equal[j];
      remove_from[j] = do_remove && seen;
    end
  end

  assign removed_ahead = do_remove && |(equal & ahead);
  assign ahead_next = {1'b0, ahead[N-1:1]};

  // the insert position moves up by one when the removed level was ahead of it
  assign insert_from = removed_ahead ? ~ahead_next : ~ahead;
  assign insert_before = {insert_from[N-2:0], 1'b0};
  assign remove_before = {remove_from[N-2:0], 1'b0};
  assign level_next = {vq_ovf_level_t'('0), level_i[N-1:1]};
  assign level_prev = {level_i[N-2:0], vq_ovf_level_t'('0)};

  always_comb begin
    for (int j = 0; j < N; j++) begin
      if (do_insert && insert_from[j] && !insert_before[j]) begin
        level_o[j] = insert_level;
      end else if (do_insert && insert_before[j]) begin
        level_o[j] = remove_before[j] ? level_i[j] : level_prev[j];
      end else begin
        level_o[j] = remove_from[j] ? level_next[j] : level_i[j];
      end
      if (do_update && equal[j]) begin
        level_o[j].agg = updated[j];
      end
    end
  end

  assign match_o = match;
  assign match_agg_o = match_agg;
  assign move_ok_o = move_ok;

  logic [N-1:0] ahead_gaps;
  assign ahead_gaps = ahead_next & ~ahead;

  `VQ_ASSERT(a_prices_unique, clk_i, rst_ni, (edit_i != EDIT_NONE) |-> $onehot0(equal))
  `VQ_ASSERT(a_ahead_prefix, clk_i, rst_ni, (edit_i != EDIT_NONE) |-> (ahead_gaps == '0))
  `VQ_ASSERT(a_update_alone, clk_i, rst_ni, do_update |-> !(do_remove || do_insert))
  `VQ_ASSERT(a_insert_room, clk_i, rst_ni, do_insert |-> (!full || do_remove))
  `VQ_ASSERT(a_remove_match, clk_i, rst_ni, do_remove |-> match)

endmodule
