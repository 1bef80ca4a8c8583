`include "vq_assert.svh"

module vq_order_stash
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_order_pkg::*;
#(
    parameter int unsigned STASH = OT_STASH
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [  SYMBOL_W-1:0] stale_symbol_i,
    input  logic        [     GEN_W-1:0] stale_gen_i,
    // relocation issue, stage 0
    output logic                         reloc_valid_o,
    output logic        [OT_STASH_W-1:0] reloc_slot_o,
    output vq_ot_key_t                   reloc_key_o,
    output logic                         reloc_want_o,
    input  logic                         reloc_offer_i,
    input  logic                         reloc_issue_i,
    // key search, stage 4
    input  vq_ot_key_t                   search_key_i,
    // view for X1, stage 5
    input  vq_ot_key_t                   view_key_i,
    output logic                         view_held_o,
    output logic        [OT_STASH_W-1:0] view_slot_o,
    output vq_ot_srec_t                  view_rec_o,
    output vq_ot_loc_t                   view_free1_o,
    output vq_ot_loc_t                   view_free2_o,
    // writes, stage 7
    input  vq_ot_wrec_t                  write_i,
    input  logic                         unpark_i,
    output logic                         full_o,
    output logic                         empty_o
);

  vq_ot_srec_t [     STASH-1:0] rec_q;
  logic        [     STASH-1:0] busy_q;
  logic        [     STASH-1:0] parked_q;
  logic        [     STASH-1:0] match_q;
  logic        [     STASH-1:0] match_d;
  logic                         fix_we_q;
  logic        [OT_STASH_W-1:0] fix_slot_q;
  vq_ot_key_t                   fix_key_q;
  logic        [OT_STASH_W-1:0] rr_q;
  logic                         cand_valid_q;
  logic        [OT_STASH_W-1:0] cand_q;

  logic        [     STASH-1:0] valid;
  logic        [     STASH-1:0] stale;
  logic        [     STASH-1:0] ready;
  logic        [     STASH-1:0] clean_mask;
  logic                         write_active;
  logic                         write_slot_we;
  logic                         write_slot_clr;

  always_comb begin
    for (int slot = 0; slot < STASH; slot++) begin
      valid[slot] = rec_q[slot].entry.valid;
      stale[slot] = is_stale(rec_q[slot].entry, stale_symbol_i, stale_gen_i);
      ready[slot] = valid[slot] && !busy_q[slot] && !parked_q[slot];
      clean_mask[slot] = is_stale(rec_q[slot].entry, write_i.snap_symbol, write_i.snap_gen);
    end
  end

  assign write_active   = write_i.kind != OP_NONE;
  assign write_slot_we  = write_active && write_i.stash_we;
  assign write_slot_clr = write_active && write_i.stash_clr;

  // search, registered into stage 5
  always_comb begin
    for (int slot = 0; slot < STASH; slot++) begin
      match_d[slot] = entry_key(rec_q[slot].entry) == search_key_i;
    end
  end

  // the search result and valid bits are brought up to the operation two
  // ahead, whose write is at W in this cycle
  logic        [   STASH-1:0] view_match;
  logic        [   STASH-1:0] view_valid;
  logic        [   STASH-1:0] view_stale;
  logic        [   STASH-1:0] view_hit;
  logic        [   STASH-1:0] view_free;
  logic        [OT_STASH_W:0] hit_index;
  logic        [OT_STASH_W:0] free1;
  logic        [OT_STASH_W:0] free2;
  vq_ot_srec_t                selected;

  always_comb begin
    view_match = match_q;
    if (fix_we_q) begin
      view_match[fix_slot_q] = fix_key_q == view_key_i;
    end
    if (write_slot_we) begin
      view_match[write_i.stash_slot] = entry_key(write_i.stash_rec.entry) == view_key_i;
    end

    view_valid = valid;
    view_stale = stale;
    if (write_active && write_i.kind == OP_CLEAN) begin
      view_valid = valid & ~clean_mask;
    end
    if (write_slot_we) begin
      view_valid[write_i.stash_slot] = 1'b1;
      view_stale[write_i.stash_slot] =
          is_stale(write_i.stash_rec.entry, stale_symbol_i, stale_gen_i);
    end
    if (write_slot_clr) begin
      view_valid[write_i.stash_slot] = 1'b0;
    end

    view_hit  = view_match & view_valid;
    view_free = ~view_valid | (view_valid & view_stale);
  end

  always_comb begin
    selected = '0;
    for (int slot = 0; slot < STASH; slot++) begin
      if (view_hit[slot]) begin
        selected = selected | rec_q[slot];
      end
    end
    if (write_slot_we && view_hit[write_i.stash_slot]) begin
      selected = write_i.stash_rec;
    end
  end

  vq_priority_encoder #(
      .WIDTH  (STASH),
      .INDEX_W(OT_STASH_W)
  ) u_hit_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (view_hit),
      .valid_o(hit_index[OT_STASH_W]),
      .index_o(hit_index[OT_STASH_W-1:0])
  );

  vq_priority_encoder #(
      .WIDTH  (STASH),
      .INDEX_W(OT_STASH_W)
  ) u_free1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (view_free),
      .valid_o(free1[OT_STASH_W]),
      .index_o(free1[OT_STASH_W-1:0])
  );

  // the second choice is the highest free entry, the same as the first when
  // only one is free, so that the two encoders work side by side
  vq_priority_encoder #(
      .WIDTH  (STASH),
      .INDEX_W(OT_STASH_W),
      .HIGHEST(1'b1)
  ) u_free2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (view_free),
      .valid_o(free2[OT_STASH_W]),
      .index_o(free2[OT_STASH_W-1:0])
  );

  assign view_held_o  = |view_hit;
  assign view_slot_o  = hit_index[OT_STASH_W-1:0];
  assign view_rec_o   = selected;
  assign view_free1_o = free1[OT_STASH_W] ? loc_stash(free1[OT_STASH_W-1:0]) : loc_none();
  assign view_free2_o = free2[OT_STASH_W] ? loc_stash(free2[OT_STASH_W-1:0]) : loc_none();

  // The relocation candidate is chosen a cycle ahead from a rotating start.
  // The pick after an offered slot and the pick without one both come from
  // registers, so the incoming slot only selects between them. An offered
  // slot moves the start past the candidate even when the candidate has just
  // left the stash and takes no step. Otherwise entries that are placed and
  // removed ahead of the start could hold a waiting entry back without limit.
  //
  // Every position's first ready entry at or after it comes from a log-depth
  // scan of the ready bits, which are registers. The candidate and the start
  // then only select from that scan, so no priority chain sits in the loop
  // from the candidate back to itself.
  localparam int unsigned SPAN = 1 << OT_STASH_W;

  logic [SPAN-1:0]                 from_valid;
  logic [SPAN-1:0][OT_STASH_W-1:0] from_slot;
  logic [SPAN-1:0]                 next_valid;
  logic [SPAN-1:0][OT_STASH_W-1:0] next_slot;
  logic [OT_STASH_W-1:0]           rr_next;
  logic [OT_STASH_W:0]             pick_keep;
  logic [OT_STASH_W:0]             pick_move;

  assign rr_next = cand_q + 1'b1;

  always_comb begin
    from_valid = SPAN'(ready);
    for (int slot = 0; slot < SPAN; slot++) begin
      from_slot[slot] = OT_STASH_W'(slot);
    end
    for (int span = 1; span < SPAN; span *= 2) begin
      for (int slot = 0; slot < SPAN - span; slot++) begin
        if (!from_valid[slot]) begin
          from_valid[slot] = from_valid[slot+span];
          from_slot[slot]  = from_slot[slot+span];
        end
      end
    end

    next_valid = from_valid >> 1;
    next_slot  = from_slot >> OT_STASH_W;
  end

  // wrap to the lowest ready entry
  always_comb begin
    if (from_valid[rr_q]) begin
      pick_keep = {1'b1, from_slot[rr_q]};
    end else if (from_valid[0]) begin
      pick_keep = {1'b1, from_slot[0]};
    end else begin
      pick_keep = '0;
    end

    if (next_valid[cand_q]) begin
      pick_move = {1'b1, next_slot[cand_q]};
    end else if (from_valid[0] && from_slot[0] != cand_q) begin
      pick_move = {1'b1, from_slot[0]};
    end else begin
      pick_move = '0;
    end
  end

  assign reloc_want_o = cand_valid_q;
  assign reloc_valid_o = cand_valid_q && ready[cand_q];
  assign reloc_slot_o = cand_q;
  assign reloc_key_o = entry_key(rec_q[cand_q].entry);

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < STASH; slot++) begin
        rec_q[slot] <= '0;
      end
      busy_q <= '0;
      parked_q <= '0;
      match_q <= '0;
      fix_we_q <= 1'b0;
      fix_slot_q <= '0;
      fix_key_q <= '0;
      rr_q <= '0;
      cand_valid_q <= 1'b0;
      cand_q <= '0;
    end else begin
      match_q <= match_d;
      fix_we_q <= write_slot_we;
      fix_slot_q <= write_i.stash_slot;
      fix_key_q <= entry_key(write_i.stash_rec.entry);

      if (reloc_offer_i) begin
        cand_valid_q <= pick_move[OT_STASH_W];
        cand_q <= pick_move[OT_STASH_W-1:0];
        rr_q <= rr_next;
      end else begin
        cand_valid_q <= pick_keep[OT_STASH_W];
        cand_q <= pick_keep[OT_STASH_W-1:0];
      end

      if (write_active && write_i.kind == OP_CLEAN) begin
        for (int slot = 0; slot < STASH; slot++) begin
          if (clean_mask[slot]) rec_q[slot].entry.valid <= 1'b0;
        end
      end
      if (write_slot_we) begin
        rec_q[write_i.stash_slot] <= write_i.stash_rec;
      end
      if (write_slot_clr) begin
        rec_q[write_i.stash_slot].entry.valid <= 1'b0;
      end

      if (unpark_i) begin
        parked_q <= '0;
      end
      if (write_slot_we) begin
        parked_q[write_i.stash_slot] <= write_i.park;
      end
      if (write_slot_clr) begin
        parked_q[write_i.stash_slot] <= 1'b0;
      end

      for (int slot = 0; slot < STASH; slot++) begin
        if (reloc_issue_i && cand_q == OT_STASH_W'(slot)) begin
          busy_q[slot] <= 1'b1;
        end else if (write_active && write_i.kind == OP_RELOC && write_i.rslot == OT_STASH_W'(slot)) begin
          busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  assign full_o  = &(valid & ~stale);
  assign empty_o = ~|valid;

  `VQ_ASSERT(a_stash_one_hit, clk_i, rst_ni, $onehot0(view_hit))
  `VQ_ASSERT(a_stash_write_or_clear, clk_i, rst_ni, !(write_slot_we && write_slot_clr))
  `VQ_ASSERT(a_stash_slot_range, clk_i, rst_ni,
             !(write_slot_we || write_slot_clr) || 32'(write_i.stash_slot) < STASH)
  `VQ_ASSERT(a_stash_issue_ready, clk_i, rst_ni, !reloc_issue_i || reloc_valid_o)
  `VQ_ASSERT(a_stash_issue_offered, clk_i, rst_ni, !reloc_issue_i || reloc_offer_i)
  `VQ_ASSERT(a_stash_busy_free, clk_i, rst_ni,
             !(write_active && write_i.kind == OP_RELOC) || busy_q[write_i.rslot])
  `VQ_ASSERT(a_stash_keep_ready, clk_i, rst_ni,
             pick_keep[OT_STASH_W] ? ready[pick_keep[OT_STASH_W-1:0]] : ready == '0)
  `VQ_ASSERT(a_stash_move_ready, clk_i, rst_ni,
             !pick_move[OT_STASH_W] || (ready[pick_move[OT_STASH_W-1:0]]
                                        && pick_move[OT_STASH_W-1:0] != cand_q))

endmodule
