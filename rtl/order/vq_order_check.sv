`include "vq_assert.svh"

module vq_order_check
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_order_pkg::*;
#(
    parameter int unsigned BUCKETS   = OT_BUCKETS,
    parameter int unsigned STASH     = OT_STASH,
    parameter int unsigned LATENCY   = 8,
    // follow the key of an accepted add whenever the watched key is not live
    parameter bit          ADOPT_KEY = 1'b0,
    // check every table-full refusal, not only those of the watched key
    parameter bit          PROBE_ALL = 1'b1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       init_done_i,
    input  vq_ot_key_t                 key_i,
    input  vq_slot_t                   slot_in_i,
    input  vq_slot_t                   slot_out_i,
    // table contents after the write of the operation now at slot_out_i
    output vq_ot_buckets_t             bucket_o,
    input  vq_ot_rows_t                rows_i,
    input  vq_ot_srec_t    [STASH-1:0] stash_i,
    output logic                       checked_o,
    output logic                       ok_o
);

  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS);

  vq_ot_key_t                           key_q;
  logic                                 enabled_q;
  logic       [ LATENCY-1:0]            op_line_q;
  logic                                 live_q;
  logic       [   QTY_W-1:0]            qty_q;
  logic       [        15:0]            participant_q;
  logic       [        15:0]            symbol_q;
  vq_side_e                             side_q;
  logic       [ SYMBOLS-1:0][GEN_W-1:0] gen_q;
  logic                                 stale_valid_q;
  logic       [SYMBOL_W-1:0]            stale_symbol_q;

  vq_ot_key_t                           key;
  vq_ot_key_t                           watch;
  logic                                 in_op;
  logic                                 resync_in;
  logic                                 active;
  logic                                 out_resync;
  logic                                 own_resync;
  vq_msg_t                              msg;
  logic                                 result;
  logic                                 watched;
  logic                                 adopt;
  logic                                 refused;
  logic                                 amount;
  logic                                 mismatch;
  vq_cause_e                            expected;
  logic                                 full_allowed;
  logic       [   QTY_W-1:0]            expected_before;
  logic                                 result_ok;
  logic                                 live_d;
  logic       [   QTY_W-1:0]            qty_d;
  logic       [         7:0]            copies;
  logic       [   QTY_W-1:0]            held_qty;
  logic                                 places_live;
  logic                                 own_ok;

  function automatic logic entry_live(input vq_ot_entry_t entry,
                                      input logic [SYMBOLS-1:0][GEN_W-1:0] gen);
    return entry.valid && entry.gen == gen[entry.symbol];
  endfunction

  assign key   = ADOPT_KEY ? key_q : key_i;
  assign watch = adopt || refused ? {msg.session[SESSION_W-1:0], msg.order_id} : key;

  // bucket of each way, from the hash of the specification
  always_comb begin
    logic [31:0] folded;
    logic [31:0] product;
    folded = watch[31:0] ^ (32'(watch[OT_KEY_W-1:32]) << 26);
    for (int way = 0; way < OT_WAYS; way++) begin
      product = folded * hash_mult(way);
      bucket_o[way] = OT_BUCKET_W'(product >> (32 - BUCKET_BITS));
    end
  end

  assign in_op = slot_in_i.kind == SLOT_EVENT && slot_in_i.cause == CAUSE_NONE
      && slot_in_i.msg.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE, MSG_EXECUTE};
  assign out_resync = slot_out_i.kind == SLOT_COMMAND && slot_out_i.cmd.op == CMD_SYMBOL_RESYNC
      && slot_out_i.cmd.index < 32'(SYMBOLS);

  assign resync_in = slot_in_i.kind == SLOT_COMMAND && slot_in_i.cmd.op == CMD_SYMBOL_RESYNC;

  // A fixed key is followed until the first resync, because the reference
  // keeps no generations for it. An adopted key is followed across resyncs,
  // and one of its own symbol leaves it stale.
  assign active = ADOPT_KEY || enabled_q;
  assign own_resync = out_resync && slot_out_i.cmd.index == 32'(symbol_q);

  assign msg = slot_out_i.msg;
  assign result = op_line_q[LATENCY-1];
  assign watched = active && result && {msg.session[SESSION_W-1:0], msg.order_id} == key;
  assign adopt = ADOPT_KEY && active && !live_q && result && msg.msg_type == MSG_ADD
      && slot_out_i.cause == CAUSE_NONE;
  // any add refused for a full table is checked against the table's places
  assign refused = result && msg.msg_type == MSG_ADD && slot_out_i.cause == CAUSE_TABLE_FULL
      && (PROBE_ALL || watched);
  assign amount = msg.msg_type inside {MSG_PARTIAL, MSG_EXECUTE};
  assign mismatch = msg.participant != participant_q || msg.symbol != symbol_q
      || msg.side != side_q;

  // every candidate entry and stash entry holds a live order
  always_comb begin
    places_live = 1'b1;
    for (int way = 0; way < OT_WAYS; way++) begin
      for (int pos = 0; pos < OT_BUCKET_ENTRIES; pos++) begin
        if (!entry_live(rows_i[way][pos], gen_q)) places_live = 1'b0;
      end
    end
    for (int slot = 0; slot < STASH; slot++) begin
      if (!entry_live(stash_i[slot].entry, gen_q)) places_live = 1'b0;
    end
  end

  // result of the watched key against the results before it
  always_comb begin
    full_allowed = 1'b0;
    if (msg.msg_type == MSG_ADD) begin
      expected = live_q ? CAUSE_DUP_ORDER : CAUSE_NONE;
      full_allowed = !live_q && places_live;
    end else if (!live_q) begin
      expected = stale_valid_q && msg.symbol == 16'(stale_symbol_q) ? CAUSE_STALE_ORDER
          : CAUSE_UNKNOWN_ORDER;
    end else if (mismatch) begin
      expected = CAUSE_FIELD_MISMATCH;
    end else if (amount && msg.qty > qty_q) begin
      expected = CAUSE_OVER_RESTING;
    end else begin
      expected = CAUSE_NONE;
    end
    expected_before = live_q ? qty_q : '0;
    result_ok = (slot_out_i.cause == expected
                 || (full_allowed && slot_out_i.cause == CAUSE_TABLE_FULL))
        && slot_out_i.ot.found == live_q && slot_out_i.ot.qty_before == expected_before;
  end

  // the watched key after the operation now leaving
  always_comb begin
    live_d = live_q;
    qty_d  = qty_q;
    if ((watched || adopt) && slot_out_i.cause == CAUSE_NONE) begin
      unique case (msg.msg_type)
        MSG_ADD: begin
          live_d = 1'b1;
          qty_d  = msg.qty;
        end
        MSG_CANCEL:  live_d = 1'b0;
        MSG_REPLACE: qty_d = msg.qty;
        default: begin
          if (msg.qty == qty_q) live_d = 1'b0;
          qty_d = qty_q - msg.qty;
        end
      endcase
    end
  end

  // copies of the watched key in its candidate entries and the stash
  always_comb begin
    copies   = '0;
    held_qty = '0;
    for (int way = 0; way < OT_WAYS; way++) begin
      for (int pos = 0; pos < OT_BUCKET_ENTRIES; pos++) begin
        if (rows_i[way][pos].valid && entry_key(rows_i[way][pos]) == watch) begin
          copies   = copies + 1'b1;
          held_qty = rows_i[way][pos].qty;
        end
      end
    end
    for (int slot = 0; slot < STASH; slot++) begin
      if (stash_i[slot].entry.valid && entry_key(stash_i[slot].entry) == watch) begin
        copies   = copies + 1'b1;
        held_qty = stash_i[slot].entry.qty;
      end
    end
    own_ok = live_d ? (copies == 8'd1 && held_qty == qty_d) : copies == 8'd0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      enabled_q <= 1'b1;
      op_line_q <= '0;
      live_q <= 1'b0;
      qty_q <= '0;
      participant_q <= '0;
      symbol_q <= '0;
      side_q <= SIDE_BID;
      gen_q <= '0;
      stale_valid_q <= 1'b0;
      stale_symbol_q <= '0;
    end else begin
      op_line_q <= {op_line_q[LATENCY-2:0], in_op};
      if (resync_in) begin
        enabled_q <= 1'b0;
      end
      live_q <= active && live_d && !own_resync;
      qty_q  <= qty_d;
      if (adopt) begin
        key_q <= {msg.session[SESSION_W-1:0], msg.order_id};
      end
      if ((watched || adopt) && slot_out_i.cause == CAUSE_NONE && msg.msg_type == MSG_ADD) begin
        participant_q <= msg.participant;
        symbol_q <= msg.symbol;
        side_q <= msg.side;
      end
      if (out_resync) begin
        gen_q[SYMBOL_W'(slot_out_i.cmd.index)] <= gen_q[SYMBOL_W'(slot_out_i.cmd.index)] + 1'b1;
        stale_valid_q <= 1'b1;
        stale_symbol_q <= SYMBOL_W'(slot_out_i.cmd.index);
      end
    end
  end

  logic tracking;
  assign tracking = active && init_done_i && (!ADOPT_KEY || live_q || adopt)
      && (!refused || watched);

  assign checked_o = watched;
  assign ok_o = (!watched || result_ok) && (!tracking || own_ok)
      && (!(init_done_i && refused) || places_live);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && watched) assert (result_ok);
    if (rst_ni && tracking) assert (own_ok);
    if (rst_ni && init_done_i && refused) assert (places_live);
  end
`else
  `VQ_ASSERT(a_check_result, clk_i, rst_ni, !watched || result_ok)
  `VQ_ASSERT(a_check_one_place, clk_i, rst_ni, !tracking || own_ok)
  `VQ_ASSERT(a_check_full_only_when_taken, clk_i, rst_ni, !(init_done_i && refused) || places_live)
`endif

endmodule
