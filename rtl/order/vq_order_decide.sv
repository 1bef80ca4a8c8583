`include "vq_assert.svh"

module vq_order_decide
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_order_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // operation at X2
    input  vq_ot_op_t                 op_i,
    input  vq_msg_t                   msg_i,
    input  vq_ot_view_t               view_i,
    input  vq_ot_rows_t               rows_i,
    input  logic                      same_key_i,
    input  logic        [OT_WAYS-1:0] same_bucket_i,
    input  logic        [        3:0] random_i,
    // operation one ahead, at W
    input  vq_ot_wrec_t               ahead_i,
    input  vq_ot_rows_t               ahead_rows_i,
    input  logic        [OT_WAYS-1:0] ahead_wrote_i,
    output vq_ot_wrec_t               wrec_o,
    output vq_ot_rows_t               rows_o
);

  logic                        ahead_active;
  vq_ot_rows_t                 rows;
  logic                        held;
  logic                        stale;
  vq_ot_loc_t                  loc;
  vq_ot_srec_t                 rec;
  vq_ot_loc_t                  way_free;
  vq_ot_loc_t                  stash_free;
  vq_ot_entry_t                new_entry;
  logic                        mismatch;
  logic                        over;
  logic                        to_zero;
  logic         [   QTY_W-1:0] remaining;
  logic         [OT_WAY_W-1:0] victim_way;
  logic         [OT_POS_W-1:0] victim_pos;

  assign ahead_active = ahead_i.kind != OP_NONE;

  function automatic logic ahead_wrote_at(input vq_ot_wrec_t ahead, input logic active,
                                          input logic [OT_WAYS-1:0] same_bucket,
                                          input vq_ot_loc_t place);
    return active && ahead.way_we && place.kind == LOC_WAY && same_bucket[place.way]
        && ahead.way_sel == place.way && ahead.pos_sel == place.pos;
  endfunction

  // rows after the operation ahead
  always_comb begin
    for (int way = 0; way < OT_WAYS; way++) begin
      if (ahead_active && same_bucket_i[way] && ahead_wrote_i[way]) begin
        rows[way] = ahead_rows_i[way];
      end else begin
        rows[way] = rows_i[way];
      end
    end
  end

  // the key's entry after the operation ahead
  always_comb begin
    held  = view_i.held;
    stale = view_i.stale;
    loc   = view_i.loc;
    rec   = view_i.rec;
    if (ahead_active && ahead_i.keyed && is_keyed(op_i.kind) && same_key_i) begin
      held  = ahead_i.post_held;
      stale = ahead_i.post_stale;
      loc   = ahead_i.post_loc;
      rec   = ahead_i.post_rec;
    end else if (view_i.held && view_i.loc.kind == LOC_WAY) begin
      if (ahead_wrote_at(ahead_i, ahead_active, same_bucket_i, view_i.loc)) begin
        if (ahead_i.victim) begin
          loc = loc_stash(ahead_i.stash_slot);
          rec = ahead_i.stash_rec;
        end else begin
          held = 1'b0;
        end
      end else if (ahead_active && ahead_i.kind == OP_SCRUB && same_bucket_i[view_i.loc.way]
                   && ahead_i.wipe[view_i.loc.way][view_i.loc.pos]) begin
        held = 1'b0;
      end
    end else if (view_i.held) begin
      if (ahead_active && (ahead_i.stash_we || ahead_i.stash_clr)
          && ahead_i.stash_slot == view_i.loc.slot) begin
        held = 1'b0;
      end else if (ahead_active && ahead_i.kind == OP_CLEAN && view_i.stale) begin
        held = 1'b0;
      end
    end
    if (!held) begin
      stale = 1'b0;
      loc   = loc_none();
      rec   = '0;
    end
  end

  // free places after the operation ahead
  always_comb begin
    way_free = loc_none();
    if (view_i.way_free1.kind == LOC_WAY && !ahead_wrote_at(
            ahead_i, ahead_active, same_bucket_i, view_i.way_free1
        )) begin
      way_free = view_i.way_free1;
    end else if (view_i.way_free2.kind == LOC_WAY && !ahead_wrote_at(
            ahead_i, ahead_active, same_bucket_i, view_i.way_free2
        )) begin
      way_free = view_i.way_free2;
    end else if (ahead_active && ahead_i.way_freed && same_bucket_i[ahead_i.way_sel]) begin
      way_free = loc_way(ahead_i.way_sel, ahead_i.pos_sel);
    end

    stash_free = loc_none();
    if (view_i.stash_free1.kind == LOC_STASH
        && !(ahead_active && ahead_i.stash_we && ahead_i.stash_slot == view_i.stash_free1.slot)) begin
      stash_free = view_i.stash_free1;
    end else if (view_i.stash_free2.kind == LOC_STASH
                 && !(ahead_active && ahead_i.stash_we
                      && ahead_i.stash_slot == view_i.stash_free2.slot)) begin
      stash_free = view_i.stash_free2;
    end else if (ahead_active && ahead_i.stash_clr) begin
      stash_free = loc_stash(ahead_i.stash_slot);
    end
  end

  // checks on the stored order
  always_comb begin
    new_entry = '0;
    new_entry.valid = 1'b1;
    new_entry.gen = view_i.msg_gen;
    new_entry.session = msg_i.session[SESSION_W-1:0];
    new_entry.order_id = msg_i.order_id;
    new_entry.symbol = msg_i.symbol[SYMBOL_W-1:0];
    new_entry.participant = msg_i.participant[PARTICIPANT_W-1:0];
    new_entry.side = msg_i.side;
    new_entry.price = msg_i.price;
    new_entry.qty = msg_i.qty;
    new_entry.add_time = msg_i.timestamp[31:0];

    mismatch = 16'(rec.entry.participant) != msg_i.participant
            || 16'(rec.entry.symbol) != msg_i.symbol
            || rec.entry.side != msg_i.side;
    over = msg_i.qty > rec.entry.qty;
    to_zero = msg_i.qty == rec.entry.qty;
    remaining = rec.entry.qty - msg_i.qty;

    victim_way = random_i[OT_WAY_W-1:0];
    if (rec.has_origin && rec.origin == victim_way) begin
      victim_way = victim_way + 1'b1;
    end
    victim_pos = random_i[OT_WAY_W+:OT_POS_W];
  end

  function automatic vq_book_op_t book(input vq_book_kind_e kind, input vq_ot_entry_t entry,
                                       input logic [QTY_W-1:0] qty);
    vq_book_op_t op;
    op = '0;
    op.kind = kind;
    op.symbol = entry.symbol;
    op.side = entry.side;
    op.price = entry.price;
    op.qty = qty;
    return op;
  endfunction

  function automatic vq_ot_info_t stored_info(input vq_ot_entry_t entry,
                                              input logic [QTY_W-1:0] qty_after);
    vq_ot_info_t info;
    info = '0;
    info.found = 1'b1;
    info.participant = entry.participant;
    info.add_time = entry.add_time;
    info.price = entry.price;
    info.qty_before = entry.qty;
    info.qty_after = qty_after;
    return info;
  endfunction

  // decision
  always_comb begin
    vq_ot_wrec_t  w;
    vq_ot_entry_t updated;
    vq_ot_loc_t   place;

    w = '0;
    w.kind = op_i.kind;
    w.keyed = is_keyed(op_i.kind);
    w.key = op_i.key;
    w.rslot = op_i.rslot;
    w.tag = op_i.tag;
    w.respond = op_i.respond;
    w.snap_symbol = view_i.snap_symbol;
    w.snap_gen = view_i.snap_gen;
    w.cause = CAUSE_NONE;
    w.post_loc = loc_none();
    updated = rec.entry;
    place = loc_none();

    case (op_i.kind)
      OP_ADD: begin
        if (held && !stale) begin
          w.cause = CAUSE_DUP_ORDER;
          w.ot = stored_info(rec.entry, rec.entry.qty);
        end else begin
          if (held) begin
            place = loc;
          end else if (way_free.kind == LOC_WAY) begin
            place = way_free;
          end else begin
            place = stash_free;
          end
          if (place.kind == LOC_NONE) begin
            w.cause = CAUSE_TABLE_FULL;
          end else begin
            w.ot.participant = new_entry.participant;
            w.ot.add_time = new_entry.add_time;
            w.ot.price = new_entry.price;
            w.ot.qty_after = new_entry.qty;
            w.op = book(BOOK_ADD, new_entry, new_entry.qty);
          end
        end
      end

      OP_CANCEL, OP_PARTIAL, OP_EXECUTE, OP_REPLACE: begin
        if (!held || stale) begin
          w.cause = view_i.on_stale ? CAUSE_STALE_ORDER : CAUSE_UNKNOWN_ORDER;
        end else if (mismatch) begin
          w.cause = CAUSE_FIELD_MISMATCH;
          w.ot = stored_info(rec.entry, rec.entry.qty);
        end else if (op_i.kind inside {OP_PARTIAL, OP_EXECUTE} && over) begin
          w.cause = CAUSE_OVER_RESTING;
          w.ot = stored_info(rec.entry, rec.entry.qty);
        end else if (op_i.kind == OP_CANCEL || (op_i.kind != OP_REPLACE && to_zero)) begin
          w.ot = stored_info(rec.entry, '0);
          w.op = book(BOOK_SUB, rec.entry, op_i.kind == OP_CANCEL ? rec.entry.qty : msg_i.qty);
          updated = '0;
          place = loc;
        end else if (op_i.kind == OP_REPLACE) begin
          w.ot = stored_info(rec.entry, msg_i.qty);
          w.op = book(BOOK_SUB, rec.entry, rec.entry.qty);
          updated.price = msg_i.price;
          updated.qty = msg_i.qty;
          place = loc;
        end else begin
          w.ot = stored_info(rec.entry, remaining);
          w.op = book(BOOK_SUB, rec.entry, msg_i.qty);
          updated.qty = remaining;
          place = loc;
        end
      end

      OP_READ: begin
        if (held && !stale) begin
          w.resp[0] = 1'b1;
          w.resp[15:4] = 12'(rec.entry.participant);
          w.resp[31:16] = 16'(rec.entry.symbol);
          w.resp[32] = rec.entry.side;
          w.resp[95:64] = rec.entry.price;
          w.resp[127:96] = rec.entry.qty;
          w.resp[159:128] = rec.entry.add_time;
        end
      end

      OP_GEN_READ: begin
        w.resp[7:4] = view_i.msg_gen;
      end

      OP_SCRUB: begin
        for (int way = 0; way < OT_WAYS; way++) begin
          for (int pos = 0; pos < OT_BUCKET_ENTRIES; pos++) begin
            w.wipe[way][pos] = is_stale(rows[way][pos], view_i.snap_symbol, view_i.snap_gen);
          end
        end
      end

      default: begin
      end
    endcase

    // state changes of events
    if (op_i.kind == OP_ADD && place.kind != LOC_NONE) begin
      if (place.kind == LOC_WAY) begin
        w.way_we = 1'b1;
        w.way_sel = place.way;
        w.pos_sel = place.pos;
        w.way_entry = new_entry;
      end else begin
        w.stash_we = 1'b1;
        w.stash_slot = place.slot;
        w.stash_rec = '0;
        w.stash_rec.entry = new_entry;
      end
      w.post_held = 1'b1;
      w.post_loc = place;
      w.post_rec = '0;
      w.post_rec.entry = new_entry;
    end else if (op_i.kind inside {OP_CANCEL, OP_PARTIAL, OP_EXECUTE, OP_REPLACE}
                 && place.kind != LOC_NONE) begin
      if (place.kind == LOC_WAY) begin
        w.way_we = 1'b1;
        w.way_sel = place.way;
        w.pos_sel = place.pos;
        w.way_entry = updated;
        w.way_freed = !updated.valid;
      end else if (updated.valid) begin
        w.stash_we = 1'b1;
        w.stash_slot = place.slot;
        w.stash_rec = rec;
        w.stash_rec.entry = updated;
      end else begin
        w.stash_clr  = 1'b1;
        w.stash_slot = place.slot;
      end
      w.post_held = updated.valid;
      w.post_loc = updated.valid ? place : loc_none();
      w.post_rec = updated.valid ? rec : '0;
      w.post_rec.entry = updated;
    end else if (op_i.kind == OP_RELOC && held && loc.kind == LOC_STASH) begin
      if (stale) begin
        // stale entries are dropped, never moved into the ways
        w.stash_clr  = 1'b1;
        w.stash_slot = loc.slot;
        w.post_loc   = loc_none();
      end else if (way_free.kind == LOC_WAY) begin
        w.way_we = 1'b1;
        w.way_sel = way_free.way;
        w.pos_sel = way_free.pos;
        w.way_entry = rec.entry;
        w.stash_clr = 1'b1;
        w.stash_slot = loc.slot;
        w.moved = 1'b1;
        w.post_held = 1'b1;
        w.post_loc = way_free;
        w.post_rec.entry = rec.entry;
      end else if (32'(rec.chain) < OT_KICK_BOUND) begin
        w.way_we = 1'b1;
        w.way_sel = victim_way;
        w.pos_sel = victim_pos;
        w.way_entry = rec.entry;
        w.stash_we = 1'b1;
        w.stash_slot = loc.slot;
        w.stash_rec.entry = rows[victim_way][victim_pos];
        w.stash_rec.has_origin = 1'b1;
        w.stash_rec.origin = victim_way;
        w.stash_rec.chain = rec.chain + 1'b1;
        w.victim = 1'b1;
        w.post_held = 1'b1;
        w.post_loc = loc_way(victim_way, victim_pos);
        w.post_rec.entry = rec.entry;
      end else begin
        w.stash_we = 1'b1;
        w.stash_slot = loc.slot;
        w.stash_rec = rec;
        w.stash_rec.chain = '0;
        w.park = 1'b1;
        w.post_held = 1'b1;
        w.post_loc = loc;
        w.post_rec = w.stash_rec;
      end
    end else if (w.keyed) begin
      w.post_held  = held;
      w.post_stale = stale;
      w.post_loc   = loc;
      w.post_rec   = rec;
    end

    wrec_o = w;
  end

  assign rows_o = rows;

  // collisions with the operation ahead, for coverage
  logic cover_key_ahead;
  logic cover_reloc_ahead;
  logic cover_victim_moved;
  logic cover_free_taken;
  logic cover_way_freed;
  logic cover_stash_freed;

  assign cover_key_ahead = ahead_active && ahead_i.keyed && is_keyed(op_i.kind) && same_key_i;
  assign cover_reloc_ahead = cover_key_ahead && ahead_i.kind == OP_RELOC
      && op_i.kind inside {OP_ADD, OP_CANCEL, OP_PARTIAL, OP_REPLACE, OP_EXECUTE};
  assign cover_victim_moved = !cover_key_ahead && view_i.held && view_i.loc.kind == LOC_WAY
      && ahead_i.victim && ahead_wrote_at(
      ahead_i, ahead_active, same_bucket_i, view_i.loc
  );
  assign cover_free_taken = is_keyed(
      op_i.kind
  ) && view_i.way_free1.kind == LOC_WAY && ahead_wrote_at(
      ahead_i, ahead_active, same_bucket_i, view_i.way_free1
  );
  assign cover_way_freed = is_keyed(
      op_i.kind
  ) && view_i.way_free1.kind == LOC_NONE && way_free.kind == LOC_WAY;
  assign cover_stash_freed = op_i.kind == OP_ADD && view_i.way_free1.kind == LOC_NONE
      && way_free.kind == LOC_NONE && view_i.stash_free1.kind == LOC_NONE
      && stash_free.kind == LOC_STASH;

  `VQ_COVER(c_decide_key_ahead, clk_i, rst_ni, cover_key_ahead)
  `VQ_COVER(c_decide_reloc_ahead, clk_i, rst_ni, cover_reloc_ahead)
  `VQ_COVER(c_decide_victim_moved, clk_i, rst_ni, cover_victim_moved)
  `VQ_COVER(c_decide_free_taken, clk_i, rst_ni, cover_free_taken)
  `VQ_COVER(c_decide_way_freed, clk_i, rst_ni, cover_way_freed)
  `VQ_COVER(c_decide_stash_freed, clk_i, rst_ni, cover_stash_freed)

  `VQ_ASSERT(
      a_decide_victim_live, clk_i, rst_ni,
      !(wrec_o.kind == OP_RELOC && wrec_o.victim) || (wrec_o.stash_rec.entry.valid && !is_stale(
      wrec_o.stash_rec.entry, view_i.snap_symbol, view_i.snap_gen)))
  `VQ_ASSERT(a_decide_free_way, clk_i, rst_ni, !is_keyed(op_i.kind
             ) || way_free.kind != LOC_WAY || !rows[way_free.way][way_free.pos].valid || is_stale(
             rows[way_free.way][way_free.pos], view_i.snap_symbol, view_i.snap_gen))
  `VQ_ASSERT(a_decide_found_way, clk_i, rst_ni, !(is_keyed(op_i.kind
             ) && held && loc.kind == LOC_WAY) || rows[loc.way][loc.pos] == rec.entry)

endmodule
