`include "vq_assert.svh"

module vq_ot_decide
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_ot_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  vq_ot_op_t                                     op_i,
    input  vq_msg_t                                       msg_i,
    input  logic          [  SYMBOL_W-1:0]                cmd_symbol_i,
    input  vq_ot_bucket_t [   OT_WAYS-1:0]                bucket_i,
    input  vq_ot_entry_t  [  OT_STASH-1:0]                stash_i,
    input  logic          [  OT_STASH-1:0]                stash_live_i,
    input  logic          [  OT_STASH-1:0][OT_KICK_W-1:0] stash_kicks_i,
    input  logic          [  OT_STASH-1:0]                match_i,
    input  logic          [   SYMBOLS-1:0][    GEN_W-1:0] generation_i,
    input  logic          [ OT_SLOT_W-1:0]                victim_i,
    output logic          [   OT_WAYS-1:0]                way_we_o,
    output vq_ot_bucket_t [   OT_WAYS-1:0]                way_data_o,
    output logic                                          stash_we_o,
    output logic          [OT_STASH_W-1:0]                stash_index_o,
    output vq_ot_entry_t                                  stash_entry_o,
    output logic                                          stash_live_o,
    output logic          [ OT_KICK_W-1:0]                stash_kicks_o,
    output vq_cause_e                                     cause_o,
    output vq_ot_info_t                                   ot_o,
    output vq_book_op_t                                   book_op_o,
    output vq_book_op_t                                   second_o,
    output logic          [TBL_DATA_W-1:0]                resp_data_o,
    output logic                                          settled_o,
    output logic                                          kicked_o,
    output logic                                          freed_o
);

  // the key arrives in op_i, the other fields are not checked here
  logic unused_msg;
  assign unused_msg = ^{
    msg_i.msg_type, msg_i.retrans, msg_i.session, msg_i.seq, msg_i.order_id, msg_i.timestamp[63:32]
  };

  // candidate entries, way-major
  vq_ot_entry_t [OT_SLOTS-1:0] slot_entry;
  logic         [OT_SLOTS-1:0] slot_live;
  logic         [OT_SLOTS-1:0] slot_match;

  always_comb begin
    for (int w = 0; w < OT_WAYS; w++) begin
      for (int e = 0; e < OT_BUCKET_ENTRIES; e++) begin
        slot_entry[w*OT_BUCKET_ENTRIES+e] = bucket_i[w][e];
      end
    end
    for (int s = 0; s < OT_SLOTS; s++) begin
      slot_live[s] = slot_entry[s].valid &&
          (slot_entry[s].generation == generation_i[slot_entry[s].symbol]);
      slot_match[s] = slot_entry[s].valid && (slot_entry[s].key == op_i.key);
    end
  end

  // lookup
  logic         [  OT_SLOTS-1:0] way_hit;
  logic         [  OT_SLOTS-1:0] way_stale;
  logic         [  OT_STASH-1:0] stash_hit;
  logic         [  OT_STASH-1:0] stash_stale;
  logic         [ OT_SLOT_W-1:0] hit_slot;
  logic         [OT_STASH_W-1:0] hit_stash;
  logic         [ OT_SLOT_W-1:0] free_slot;
  logic         [ OT_SLOT_W-1:0] stale_slot;
  logic         [OT_STASH_W-1:0] stale_stash;
  logic         [OT_STASH_W-1:0] free_stash;
  logic                          found_way;
  logic                          found;
  logic                          stale;
  logic                          free_slot_any;
  logic                          free_stash_any;
  vq_ot_entry_t                  stored;

  assign way_hit = slot_match & slot_live;
  assign way_stale = slot_match & ~slot_live;
  assign stash_hit = match_i & stash_live_i;
  assign stash_stale = match_i & ~stash_live_i;
  assign found_way = |way_hit;
  assign found = found_way || (|stash_hit);
  assign stale = (|way_stale) || (|stash_stale);
  assign free_slot_any = !(&slot_live);
  assign free_stash_any = !(&stash_live_i);

  // first hit and first free entry
  always_comb begin
    hit_slot   = '0;
    free_slot  = '0;
    stale_slot = '0;
    for (int s = OT_SLOTS - 1; s >= 0; s--) begin
      if (way_hit[s]) begin
        hit_slot = OT_SLOT_W'(s);
      end
      if (way_stale[s]) begin
        stale_slot = OT_SLOT_W'(s);
      end
      if (!slot_live[s]) begin
        free_slot = OT_SLOT_W'(s);
      end
    end
  end

  always_comb begin
    hit_stash   = '0;
    free_stash  = '0;
    stale_stash = '0;
    for (int j = OT_STASH - 1; j >= 0; j--) begin
      if (stash_hit[j]) begin
        hit_stash = OT_STASH_W'(j);
      end
      if (stash_stale[j]) begin
        stale_stash = OT_STASH_W'(j);
      end
      if (!stash_live_i[j]) begin
        free_stash = OT_STASH_W'(j);
      end
    end
  end

  assign stored = found_way ? slot_entry[hit_slot] : stash_i[hit_stash];

  // message checks against the stored order
  logic mismatch;
  logic reduces;
  logic over;

  assign mismatch = (32'(stored.participant) != 32'(msg_i.participant)) ||
      (32'(stored.symbol) != 32'(msg_i.symbol)) || (stored.side != msg_i.side);
  assign reduces = (op_i.kind == OT_PARTIAL) || (op_i.kind == OT_EXECUTE);
  assign over = reduces && (msg_i.qty > stored.qty);

  // entry of an add
  vq_ot_entry_t added;

  always_comb begin
    added             = '0;
    added.valid       = 1'b1;
    added.generation  = generation_i[msg_i.symbol[SYMBOL_W-1:0]];
    added.key         = op_i.key;
    added.symbol      = msg_i.symbol[SYMBOL_W-1:0];
    added.participant = msg_i.participant[PARTICIPANT_W-1:0];
    added.side        = msg_i.side;
    added.price       = msg_i.price;
    added.qty         = msg_i.qty;
    added.add_time    = msg_i.timestamp[31:0];
  end

  // relocation source
  vq_ot_entry_t moving;
  logic         moving_ok;

  assign moving = stash_i[op_i.stash_index];
  assign moving_ok = stash_live_i[op_i.stash_index] && (moving.key == op_i.key);

  // decision
  vq_ot_entry_t updated;
  logic         write_hit;

  always_comb begin
    way_we_o      = '0;
    way_data_o    = bucket_i;
    stash_we_o    = 1'b0;
    stash_index_o = '0;
    stash_entry_o = '0;
    stash_live_o  = 1'b0;
    stash_kicks_o = '0;
    cause_o       = CAUSE_NONE;
    ot_o          = '0;
    book_op_o     = '0;
    second_o      = '0;
    resp_data_o   = '0;
    settled_o     = 1'b0;
    kicked_o      = 1'b0;
    freed_o       = 1'b0;
    updated       = stored;
    write_hit     = 1'b0;

    unique case (op_i.kind)
      OT_ADD: begin
        // A stale copy of the key is overwritten or cleared, so a key is held once at most.
        if (found) begin
          cause_o = CAUSE_DUP_ORDER;
        end else if (|way_stale) begin
          way_we_o[stale_slot[OT_SLOT_W-1:OT_ENTRY_W]] = 1'b1;
          way_data_o[stale_slot[OT_SLOT_W-1:OT_ENTRY_W]][stale_slot[OT_ENTRY_W-1:0]] = added;
        end else if (free_slot_any) begin
          way_we_o[free_slot[OT_SLOT_W-1:OT_ENTRY_W]] = 1'b1;
          way_data_o[free_slot[OT_SLOT_W-1:OT_ENTRY_W]][free_slot[OT_ENTRY_W-1:0]] = added;
          if (|stash_stale) begin
            stash_we_o    = 1'b1;
            stash_index_o = stale_stash;
          end
        end else if (|stash_stale) begin
          stash_we_o    = 1'b1;
          stash_index_o = stale_stash;
          stash_entry_o = added;
          stash_live_o  = 1'b1;
        end else if (free_stash_any) begin
          stash_we_o    = 1'b1;
          stash_index_o = free_stash;
          stash_entry_o = added;
          stash_live_o  = 1'b1;
        end else begin
          cause_o = CAUSE_TABLE_FULL;
        end
        if (found) begin
          ot_o = '{
              found: 1'b1,
              participant: stored.participant,
              add_time: stored.add_time,
              price: stored.price,
              qty_before: stored.qty,
              qty_after: stored.qty
          };
        end else if (cause_o == CAUSE_NONE) begin
          ot_o = '{
              found: 1'b0,
              participant: added.participant,
              add_time: added.add_time,
              price: added.price,
              qty_before: '0,
              qty_after: added.qty
          };
          book_op_o = '{
              kind: BOOK_ADD,
              second: 1'b0,
              symbol: added.symbol,
              side: added.side,
              price: added.price,
              qty: added.qty
          };
        end
      end

      OT_CANCEL, OT_PARTIAL, OT_REPLACE, OT_EXECUTE: begin
        if (!found) begin
          cause_o = stale ? CAUSE_STALE_ORDER : CAUSE_UNKNOWN_ORDER;
        end else begin
          ot_o = '{
              found: 1'b1,
              participant: stored.participant,
              add_time: stored.add_time,
              price: stored.price,
              qty_before: stored.qty,
              qty_after: stored.qty
          };
          if (mismatch) begin
            cause_o = CAUSE_FIELD_MISMATCH;
          end else if (over) begin
            cause_o = CAUSE_OVER_RESTING;
          end else begin
            write_hit = 1'b1;
            book_op_o = '{
                kind: BOOK_SUB,
                second: 1'b0,
                symbol: stored.symbol,
                side: stored.side,
                price: stored.price,
                qty: stored.qty
            };
            if (op_i.kind == OT_CANCEL) begin
              updated = '0;
            end else if (reduces) begin
              updated.qty   = stored.qty - msg_i.qty;
              book_op_o.qty = msg_i.qty;
              if (updated.qty == '0) begin
                updated = '0;
              end
            end else begin
              updated.price = msg_i.price;
              updated.qty = msg_i.qty;
              second_o = '{
                  kind: BOOK_ADD,
                  second: 1'b1,
                  symbol: stored.symbol,
                  side: stored.side,
                  price: msg_i.price,
                  qty: msg_i.qty
              };
            end
            ot_o.qty_after = updated.qty;
          end
        end
      end

      OT_READ_ORDER: begin
        if (found) begin
          resp_data_o[0] = 1'b1;
          resp_data_o[15:4] = 12'(stored.participant);
          resp_data_o[31:16] = 16'(stored.symbol);
          resp_data_o[32] = stored.side;
          resp_data_o[95:64] = stored.price;
          resp_data_o[127:96] = stored.qty;
          resp_data_o[159:128] = stored.add_time;
        end
      end

      OT_READ_SYMBOL: begin
        resp_data_o[7:4] = generation_i[cmd_symbol_i];
      end

      OT_RELOCATE: begin
        if (moving_ok) begin
          stash_we_o    = 1'b1;
          stash_index_o = op_i.stash_index;
          if (free_slot_any) begin
            way_we_o[free_slot[OT_SLOT_W-1:OT_ENTRY_W]] = 1'b1;
            way_data_o[free_slot[OT_SLOT_W-1:OT_ENTRY_W]][free_slot[OT_ENTRY_W-1:0]] = moving;
            settled_o = 1'b1;
          end else begin
            // every candidate is live, so the victim is live and takes the freed stash entry
            way_we_o[victim_i[OT_SLOT_W-1:OT_ENTRY_W]] = 1'b1;
            way_data_o[victim_i[OT_SLOT_W-1:OT_ENTRY_W]][victim_i[OT_ENTRY_W-1:0]] = moving;
            stash_entry_o = slot_entry[victim_i];
            stash_live_o = 1'b1;
            stash_kicks_o = stash_kicks_i[op_i.stash_index] + 1'b1;
            kicked_o = 1'b1;
          end
        end
      end

      OT_SCRUB: begin
        for (int w = 0; w < OT_WAYS; w++) begin
          for (int e = 0; e < OT_BUCKET_ENTRIES; e++) begin
            if (bucket_i[w][e].valid && !slot_live[w*OT_BUCKET_ENTRIES+e]) begin
              way_we_o[w] = 1'b1;
              way_data_o[w][e] = '0;
              freed_o = 1'b1;
            end
          end
        end
        if (stash_i[op_i.scrub_bucket[OT_STASH_W-1:0]].valid &&
            !stash_live_i[op_i.scrub_bucket[OT_STASH_W-1:0]]) begin
          stash_we_o    = 1'b1;
          stash_index_o = op_i.scrub_bucket[OT_STASH_W-1:0];
        end
      end

      default: begin
      end
    endcase

    // write back the hit entry where it was found
    if (write_hit) begin
      if (found_way) begin
        way_we_o[hit_slot[OT_SLOT_W-1:OT_ENTRY_W]] = 1'b1;
        way_data_o[hit_slot[OT_SLOT_W-1:OT_ENTRY_W]][hit_slot[OT_ENTRY_W-1:0]] = updated;
        freed_o = !updated.valid;
      end else begin
        stash_we_o    = 1'b1;
        stash_index_o = hit_stash;
        stash_entry_o = updated;
        stash_live_o  = updated.valid;
        stash_kicks_o = updated.valid ? stash_kicks_i[hit_stash] : '0;
      end
    end
  end

  // a key is live in one place at most
  logic lookup;

  assign lookup = (op_i.kind == OT_ADD) || (op_i.kind == OT_CANCEL) ||
      (op_i.kind == OT_PARTIAL) || (op_i.kind == OT_REPLACE) || (op_i.kind == OT_EXECUTE) ||
      (op_i.kind == OT_READ_ORDER) || (op_i.kind == OT_RELOCATE);

  `VQ_ASSERT(a_decide_one_live_way, clk_i, rst_ni, lookup |-> $onehot0(way_hit))
  `VQ_ASSERT(a_decide_one_live_stash, clk_i, rst_ni, lookup |-> $onehot0(stash_hit))
  `VQ_ASSERT_NEVER(a_decide_live_twice, clk_i, rst_ni, lookup && found_way && (|stash_hit))
  `VQ_ASSERT(a_decide_one_copy, clk_i, rst_ni, lookup |-> $onehot0({way_hit | way_stale,
                                                                    stash_hit | stash_stale}))
  `VQ_ASSERT(a_decide_victim_live, clk_i, rst_ni, kicked_o |-> slot_live[victim_i])

endmodule
