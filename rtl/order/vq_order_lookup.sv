`include "vq_assert.svh"

module vq_order_lookup
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_order_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         active_i,
    input  vq_ot_key_t                   key_i,
    input  vq_ot_rows_t                  rows_i,
    input  logic        [  SYMBOL_W-1:0] stale_symbol_i,
    input  logic        [     GEN_W-1:0] stale_gen_i,
    input  logic        [     GEN_W-1:0] msg_gen_i,
    input  logic                         on_stale_i,
    input  logic                         stash_held_i,
    input  logic        [OT_STASH_W-1:0] stash_slot_i,
    input  vq_ot_srec_t                  stash_rec_i,
    input  vq_ot_loc_t                   stash_free1_i,
    input  vq_ot_loc_t                   stash_free2_i,
    output vq_ot_view_t                  view_o
);

  localparam int unsigned INDEX_W = $clog2(OT_CANDIDATES);

  logic         [OT_CANDIDATES-1:0] hit;
  logic         [OT_CANDIDATES-1:0] free;
  vq_ot_entry_t                     way_entry;
  logic         [        INDEX_W:0] hit_index;
  logic         [        INDEX_W:0] free1;
  logic         [        INDEX_W:0] free2;

  // candidates are numbered position-major, so adds spread over the ways
  function automatic vq_ot_loc_t candidate_loc(input logic [INDEX_W:0] index);
    if (!index[INDEX_W]) return loc_none();
    return loc_way(index[OT_WAY_W-1:0], index[INDEX_W-1:OT_WAY_W]);
  endfunction

  always_comb begin
    way_entry = '0;
    for (int pos = 0; pos < OT_BUCKET_ENTRIES; pos++) begin
      for (int way = 0; way < OT_WAYS; way++) begin
        vq_ot_entry_t entry;
        entry = rows_i[way][pos];
        hit[pos*OT_WAYS+way] = entry.valid && entry_key(entry) == key_i;
        free[pos*OT_WAYS+way] = !entry.valid || is_stale(entry, stale_symbol_i, stale_gen_i);
        if (hit[pos*OT_WAYS+way]) way_entry = way_entry | entry;
      end
    end
  end

  vq_priority_encoder #(
      .WIDTH(OT_CANDIDATES)
  ) u_hit_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (hit),
      .valid_o(hit_index[INDEX_W]),
      .index_o(hit_index[INDEX_W-1:0])
  );

  vq_priority_encoder #(
      .WIDTH(OT_CANDIDATES)
  ) u_free1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (free),
      .valid_o(free1[INDEX_W]),
      .index_o(free1[INDEX_W-1:0])
  );

  // the highest free candidate is the second choice, as in the stash
  vq_priority_encoder #(
      .WIDTH  (OT_CANDIDATES),
      .HIGHEST(1'b1)
  ) u_free2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (free),
      .valid_o(free2[INDEX_W]),
      .index_o(free2[INDEX_W-1:0])
  );

  always_comb begin
    view_o = '0;
    if (hit_index[INDEX_W]) begin
      view_o.held = 1'b1;
      view_o.loc = candidate_loc(hit_index);
      view_o.rec.entry = way_entry;
    end else if (stash_held_i) begin
      view_o.held = 1'b1;
      view_o.loc  = loc_stash(stash_slot_i);
      view_o.rec  = stash_rec_i;
    end else begin
      view_o.loc = loc_none();
    end
    view_o.stale = view_o.held && is_stale(view_o.rec.entry, stale_symbol_i, stale_gen_i);
    view_o.way_free1 = candidate_loc(free1);
    view_o.way_free2 = free2[INDEX_W] ? candidate_loc(free2) : loc_none();
    view_o.stash_free1 = stash_free1_i;
    view_o.stash_free2 = stash_free2_i;
    view_o.snap_symbol = stale_symbol_i;
    view_o.snap_gen = stale_gen_i;
    view_o.msg_gen = msg_gen_i;
    view_o.on_stale = on_stale_i;
  end

  // a key is held in at most one place
  `VQ_ASSERT(a_lookup_one_place, clk_i, rst_ni, !active_i || $onehot0({hit, stash_held_i}))

endmodule
