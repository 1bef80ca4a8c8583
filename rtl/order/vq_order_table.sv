`include "vq_assert.svh"

module vq_order_table
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_order_pkg::*;
#(
    parameter int unsigned BUCKETS = OT_BUCKETS,
    parameter int unsigned STASH   = OT_STASH
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vq_cfg_t      cfg_pending_i,
    input  logic         cfg_load_i,
    input  vq_slot_t     slot_i,
    output vq_slot_t     slot_o,
    output vq_tbl_resp_t tbl_resp_o,
    output logic         init_done_o,
    output logic         stash_full_o,
    output logic         relocation_o,
    output logic         resync_ready_o
);

  // slot_o is register 8 of the slot pipeline
  localparam int unsigned LATENCY = 8;

  // the table has no run-time configuration
  logic unused_cfg;
  assign unused_cfg = ^{cfg_pending_i, cfg_load_i};

  // pipeline registers, indexed by stage
  vq_slot_t       [     LATENCY:1]            slot_q;
  vq_ot_op_t      [           7:1]            op_q;
  vq_ot_buckets_t [           7:4]            bucket_q;
  logic           [           6:3]            same_key_q;
  logic           [   OT_WAYS-1:0][      4:1] same_bucket_q4;
  logic           [   OT_WAYS-1:0][      4:1] same_bucket_q5;
  logic           [   OT_WAYS-1:0]            same_bucket_q6;
  vq_ot_view_t                                view_q6;
  vq_ot_rows_t                                rows_q6;
  vq_ot_wrec_t                                wrec_q7;
  vq_ot_rows_t                                rows_q7;
  vq_tbl_resp_t                               resp_q;

  // generations and the stale symbol
  logic           [   SYMBOLS-1:0][GEN_W-1:0] gen_q;
  logic           [  SYMBOL_W-1:0]            stale_symbol_q;
  logic           [     GEN_W-1:0]            stale_gen_q;
  logic                                       stale_valid_q;

  // scrubber
  logic                                       scrub_pending_q;
  logic           [ OT_BUCKET_W:0]            scrub_ptr_q;
  logic                                       scrub_tag_q;
  logic                                       scrub_done_q;
  logic                                       turn_q;

  logic           [          15:0]            lfsr_q;
  logic                                       full_q;
  logic                                       stash_full_q;
  logic                                       relocation_q;
  logic                                       resync_ready_q;

  logic                                       init_done;

  // operation of the slot, or background work in an idle slot
  logic                                       slot_event_op;
  logic                                       slot_read;
  logic                                       slot_gen_read;
  logic                                       slot_resync;
  logic                                       slot_idle;
  logic                                       reloc_valid;
  logic           [OT_STASH_W-1:0]            reloc_slot;
  vq_ot_key_t                                 reloc_key;
  logic                                       reloc_want;
  logic                                       reloc_offer;
  logic                                       reloc_issue;
  logic                                       scrub_issue;
  logic                                       scrub_both;
  vq_ot_op_t                                  op0;

  assign slot_event_op = slot_i.kind == SLOT_EVENT && slot_i.cause == CAUSE_NONE
      && slot_i.msg.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE, MSG_EXECUTE};
  assign slot_read = slot_i.kind == SLOT_COMMAND && slot_i.cmd.op == CMD_TABLE_READ
      && slot_i.cmd.table_id == TBL_ORDER;
  assign slot_gen_read = slot_i.kind == SLOT_COMMAND && slot_i.cmd.op == CMD_TABLE_READ
      && slot_i.cmd.table_id == TBL_SYMBOL;
  assign slot_resync = slot_i.kind == SLOT_COMMAND && slot_i.cmd.op == CMD_SYMBOL_RESYNC;
  assign slot_idle = !(slot_event_op || slot_read || slot_gen_read || slot_resync);

  // Relocation and the scrubber take idle slots in turn. Relocation's turn
  // goes by whenever it has a candidate, also when that candidate has just
  // been removed, so that every turn moves the relocation pick on.
  assign scrub_both = reloc_want && scrub_pending_q;
  assign reloc_offer = init_done && slot_idle && reloc_want && !(scrub_pending_q && turn_q);
  assign reloc_issue = reloc_offer && reloc_valid;
  assign scrub_issue = init_done && slot_idle && scrub_pending_q && !reloc_issue;

  // The key does not wait for the issue decision, because only keyed
  // operations look at it.
  always_comb begin
    op0 = '0;
    op0.kind = OP_NONE;
    if (slot_event_op) begin
      op0.key = {slot_i.msg.session[SESSION_W-1:0], slot_i.msg.order_id};
    end else if (slot_read) begin
      op0.key = {slot_i.cmd.data[32+:SESSION_W], slot_i.cmd.data[31:0]};
    end else begin
      op0.key = reloc_key;
    end
    op0.rslot = reloc_slot;
    op0.scrub_bucket = scrub_ptr_q[OT_BUCKET_W-1:0];
    op0.tag = scrub_tag_q;
    if (slot_event_op) begin
      if (init_done) begin
        unique case (slot_i.msg.msg_type)
          MSG_ADD:     op0.kind = OP_ADD;
          MSG_CANCEL:  op0.kind = OP_CANCEL;
          MSG_PARTIAL: op0.kind = OP_PARTIAL;
          MSG_REPLACE: op0.kind = OP_REPLACE;
          default:     op0.kind = OP_EXECUTE;
        endcase
      end
    end else if (slot_read) begin
      op0.respond = 1'b1;
      if (init_done && slot_i.cmd.data[39:32] < 8'(SESSIONS)) begin
        op0.kind = OP_READ;
      end
    end else if (slot_gen_read) begin
      op0.respond = 1'b1;
      op0.kind = OP_GEN_READ;
    end else if (slot_resync) begin
      op0.kind = OP_RESYNC;
    end else if (reloc_issue) begin
      op0.kind = OP_RELOC;
    end else if (scrub_issue) begin
      op0.kind = 32'(scrub_ptr_q) < BUCKETS ? OP_SCRUB : OP_CLEAN;
    end
  end

  // hash, and the key compare with the operation ahead
  vq_ot_buckets_t hash_bucket;
  vq_ot_buckets_t bucket3;

  vq_order_hash #(
      .BUCKETS(BUCKETS)
  ) u_hash (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .key_i   (op_q[1].key),
      .bucket_o(hash_bucket)
  );

  assign bucket3 = op_q[3].kind == OP_SCRUB ? {OT_WAYS{op_q[3].scrub_bucket}} : hash_bucket;

  // stage 3 compares its buckets with the four operations ahead
  logic [OT_WAYS-1:0][4:1] same_bucket3;

  always_comb begin
    for (int way = 0; way < OT_WAYS; way++) begin
      for (int ahead = 1; ahead <= 4; ahead++) begin
        same_bucket3[way][ahead] = bucket3[way] == bucket_q[3+ahead][way];
      end
    end
  end

  // way rows and the stash
  vq_ot_rows_t                  x1_rows;
  vq_ot_rows_t                  final_rows;
  logic        [   OT_WAYS-1:0] final_wrote;
  logic        [   OT_WAYS-1:0] x1_same_w;
  logic        [   OT_WAYS-1:0] x1_same_h1;
  logic        [   OT_WAYS-1:0] x1_same_h2;
  logic                         unpark;
  logic                         stash_full;
  logic                         stash_empty;
  logic                         stash_held;
  logic        [OT_STASH_W-1:0] stash_slot;
  vq_ot_srec_t                  stash_rec;
  vq_ot_loc_t                   stash_free1;
  vq_ot_loc_t                   stash_free2;

  always_comb begin
    for (int way = 0; way < OT_WAYS; way++) begin
      x1_same_w[way]  = same_bucket_q5[way][2];
      x1_same_h1[way] = same_bucket_q5[way][3];
      x1_same_h2[way] = same_bucket_q5[way][4];
    end
  end

  vq_order_ways #(
      .BUCKETS(BUCKETS)
  ) u_ways (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_o   (init_done_o),
      .enable_o      (init_done),
      .read_i        (reads_ways(op_q[3].kind)),
      .read_bucket_i (bucket3),
      .x1_same_w_i   (x1_same_w),
      .x1_same_h1_i  (x1_same_h1),
      .x1_same_h2_i  (x1_same_h2),
      .x1_rows_o     (x1_rows),
      .write_i       (wrec_q7),
      .write_rows_i  (rows_q7),
      .write_bucket_i(bucket_q[7]),
      .final_rows_o  (final_rows),
      .final_wrote_o (final_wrote)
  );

  vq_order_stash #(
      .STASH(STASH)
  ) u_stash (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stale_symbol_i(stale_symbol_q),
      .stale_gen_i   (stale_gen_q),
      .reloc_valid_o (reloc_valid),
      .reloc_slot_o  (reloc_slot),
      .reloc_key_o   (reloc_key),
      .reloc_want_o  (reloc_want),
      .reloc_offer_i (reloc_offer),
      .reloc_issue_i (reloc_issue),
      .search_key_i  (op_q[4].key),
      .view_key_i    (op_q[5].key),
      .view_held_o   (stash_held),
      .view_slot_o   (stash_slot),
      .view_rec_o    (stash_rec),
      .view_free1_o  (stash_free1),
      .view_free2_o  (stash_free2),
      .write_i       (wrec_q7),
      .unpark_i      (unpark),
      .full_o        (stash_full),
      .empty_o       (stash_empty)
  );

  // lookup at X1, generation read and resync
  logic        [SYMBOL_W-1:0] gen_symbol;
  logic                       gen_symbol_valid;
  logic        [   GEN_W-1:0] msg_gen;
  logic                       on_stale;
  vq_ot_view_t                view5;

  always_comb begin
    if (op_q[5].kind == OP_ADD) begin
      gen_symbol = slot_q[5].msg.symbol[SYMBOL_W-1:0];
      gen_symbol_valid = 1'b1;
    end else begin
      gen_symbol = slot_q[5].cmd.index[SYMBOL_W-1:0];
      gen_symbol_valid = slot_q[5].cmd.index < 32'(SYMBOLS);
    end
    msg_gen = gen_symbol_valid ? gen_q[gen_symbol] : '0;
  end

  assign on_stale = stale_valid_q && slot_q[5].msg.symbol == 16'(stale_symbol_q);

  vq_order_lookup u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (is_keyed(op_q[5].kind)),
      .key_i         (op_q[5].key),
      .rows_i        (x1_rows),
      .stale_symbol_i(stale_symbol_q),
      .stale_gen_i   (stale_gen_q),
      .msg_gen_i     (msg_gen),
      .on_stale_i    (on_stale),
      .stash_held_i  (stash_held),
      .stash_slot_i  (stash_slot),
      .stash_rec_i   (stash_rec),
      .stash_free1_i (stash_free1),
      .stash_free2_i (stash_free2),
      .view_o        (view5)
  );

  // decision at X2
  vq_ot_wrec_t wrec6;
  vq_ot_rows_t rows6;

  vq_order_decide u_decide (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (op_q[6]),
      .msg_i        (slot_q[6].msg),
      .view_i       (view_q6),
      .rows_i       (rows_q6),
      .same_key_i   (same_key_q[6]),
      .same_bucket_i(same_bucket_q6),
      .random_i     (lfsr_q[3:0]),
      .ahead_i      (wrec_q7),
      .ahead_rows_i (final_rows),
      .ahead_wrote_i(final_wrote),
      .wrec_o       (wrec6),
      .rows_o       (rows6)
  );

  // results into the slot at W
  logic     w_active;
  logic     w_event;
  vq_slot_t slot8;
  logic     replace_ahead;

  // Register 8 of the slot drives the output alone. The slot behind it reads
  // the fields of a replace from a copy, which synthesis must not merge back.
  (* keep *)
  vq_ot_ahead_t ahead_q;

  assign w_active = wrec_q7.kind != OP_NONE;
  assign w_event = wrec_q7.kind inside {OP_ADD, OP_CANCEL, OP_PARTIAL, OP_REPLACE, OP_EXECUTE};
  assign replace_ahead = ahead_q.kind == SLOT_EVENT && ahead_q.msg_type == MSG_REPLACE
      && ahead_q.cause == CAUSE_NONE && ahead_q.op_kind == BOOK_SUB;
  assign unpark = w_active && (wrec_q7.way_freed || wrec_q7.kind == OP_RESYNC
                               || (wrec_q7.kind == OP_SCRUB && wrec_q7.wipe != '0));

  always_comb begin
    slot8 = slot_q[7];
    slot8.ot = '0;
    slot8.op = '0;
    if (w_event) begin
      if (wrec_q7.cause != CAUSE_NONE) begin
        slot8.cause = wrec_q7.cause;
      end
      slot8.ot = wrec_q7.ot;
      slot8.op = wrec_q7.op;
    end
    // the second book operation of a replace goes into the empty slot behind it
    if (replace_ahead && slot_q[7].kind == SLOT_EMPTY) begin
      slot8.op.kind = BOOK_ADD;
      slot8.op.second = 1'b1;
      slot8.op.symbol = ahead_q.symbol;
      slot8.op.side = ahead_q.side;
      slot8.op.price = ahead_q.price;
      slot8.op.qty = ahead_q.qty;
    end
  end

  // pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= LATENCY; stage++) begin
        slot_q[stage] <= '0;
      end
      ahead_q <= '0;
      op_q <= '0;
      bucket_q <= '0;
      same_key_q <= '0;
      same_bucket_q4 <= '0;
      same_bucket_q5 <= '0;
      same_bucket_q6 <= '0;
      view_q6 <= '0;
      rows_q6 <= '0;
      wrec_q7 <= '0;
      rows_q7 <= '0;
      resp_q <= '0;
    end else begin
      slot_q[1] <= slot_i;
      for (int stage = 2; stage <= 7; stage++) begin
        slot_q[stage] <= slot_q[stage-1];
      end
      slot_q[8] <= slot8;
      ahead_q <= '{
          kind: slot8.kind,
          msg_type: slot8.msg.msg_type,
          cause: slot8.cause,
          op_kind: slot8.op.kind,
          symbol: slot8.op.symbol,
          side: slot8.op.side,
          price: slot8.msg.price,
          qty: slot8.msg.qty
      };

      op_q[1]   <= op0;
      for (int stage = 2; stage <= 7; stage++) begin
        op_q[stage] <= op_q[stage-1];
      end

      bucket_q[4] <= bucket3;
      for (int stage = 5; stage <= 7; stage++) begin
        bucket_q[stage] <= bucket_q[stage-1];
      end

      same_key_q[3] <= op_q[2].key == op_q[3].key;
      for (int stage = 4; stage <= 6; stage++) begin
        same_key_q[stage] <= same_key_q[stage-1];
      end

      same_bucket_q4 <= same_bucket3;
      same_bucket_q5 <= same_bucket_q4;
      for (int way = 0; way < OT_WAYS; way++) begin
        same_bucket_q6[way] <= same_bucket_q5[way][1];
      end

      view_q6 <= view5;
      rows_q6 <= x1_rows;
      wrec_q7 <= wrec6;
      rows_q7 <= rows6;

      resp_q.valid <= wrec_q7.respond;
      resp_q.data <= wrec_q7.respond ? wrec_q7.resp : '0;
    end
  end

  // a resync changes the generation at X1, in order with lookups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      stale_symbol_q <= '0;
      stale_gen_q <= '0;
      stale_valid_q <= 1'b0;
    end else if (op_q[5].kind == OP_RESYNC && slot_q[5].cmd.index < 32'(SYMBOLS)) begin
      gen_q[gen_symbol] <= gen_q[gen_symbol] + 1'b1;
      stale_symbol_q <= gen_symbol;
      stale_gen_q <= gen_q[gen_symbol] + 1'b1;
      stale_valid_q <= 1'b1;
    end
  end

  // A resync restarts the scrub pass as it enters. The pass is done when
  // its last step, the stash clean, has written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_pending_q <= 1'b0;
      scrub_ptr_q <= '0;
      scrub_tag_q <= 1'b0;
      scrub_done_q <= 1'b1;
      turn_q <= 1'b0;
    end else begin
      if (init_done && slot_idle && scrub_both) begin
        turn_q <= !turn_q;
      end
      if (scrub_issue) begin
        if (32'(scrub_ptr_q) < BUCKETS) begin
          scrub_ptr_q <= scrub_ptr_q + 1'b1;
        end else begin
          scrub_ptr_q <= '0;
          scrub_pending_q <= 1'b0;
        end
      end
      if (w_active && wrec_q7.kind == OP_CLEAN && wrec_q7.tag == scrub_tag_q) begin
        scrub_done_q <= 1'b1;
      end
      if (slot_resync) begin
        scrub_tag_q <= !scrub_tag_q;
        scrub_pending_q <= 1'b1;
        scrub_ptr_q <= '0;
        scrub_done_q <= 1'b0;
      end
    end
  end

  // status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= 16'hACE1;
      full_q <= 1'b0;
      stash_full_q <= 1'b0;
      relocation_q <= 1'b0;
      resync_ready_q <= 1'b0;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
      full_q <= stash_full;
      stash_full_q <= stash_full && !full_q;
      relocation_q <= w_active && wrec_q7.kind == OP_RELOC && wrec_q7.moved;
      // a cycle behind the scrubber, which is safe because a second resync is
      // offered only after the first has left the whole pipeline
      resync_ready_q <= scrub_done_q && init_done;
    end
  end

  assign slot_o = slot_q[LATENCY];
  assign tbl_resp_o = resp_q;
  assign stash_full_o = stash_full_q;
  assign relocation_o = relocation_q;
  assign resync_ready_o = resync_ready_q;

  // the slot behind an accepted replace is empty, so it can carry the add
  `VQ_ASSERT(a_ahead_copy, clk_i, rst_ni,
             ahead_q.kind == slot_q[8].kind && ahead_q.msg_type == slot_q[8].msg.msg_type
             && ahead_q.cause == slot_q[8].cause && ahead_q.op_kind == slot_q[8].op.kind
             && ahead_q.symbol == slot_q[8].op.symbol && ahead_q.side == slot_q[8].op.side
             && ahead_q.price == slot_q[8].msg.price && ahead_q.qty == slot_q[8].msg.qty)
  `VQ_ASSERT(a_replace_bubble, clk_i, rst_ni, !replace_ahead || slot_q[7].kind == SLOT_EMPTY)
  // events wait for the sweep
  `VQ_ASSERT(a_no_event_in_init, clk_i, rst_ni, init_done || !slot_event_op)
  // the register block holds a symbol resync until the scrubber has passed
  `VQ_ASSERT(a_resync_ready, clk_i, rst_ni, !slot_resync || resync_ready_o)
  `VQ_ASSERT(a_resp_with_command, clk_i, rst_ni, !tbl_resp_o.valid || slot_o.kind == SLOT_COMMAND)
  `VQ_ASSERT_KNOWN(a_slot_kind_known, clk_i, rst_ni, slot_o.kind)
  `VQ_ASSERT_KNOWN(a_resp_known, clk_i, rst_ni, tbl_resp_o.valid)
  `VQ_ASSERT(a_scrub_ptr_range, clk_i, rst_ni, 32'(scrub_ptr_q) <= BUCKETS)
  `VQ_ASSERT(a_stash_empty_after_init, clk_i, rst_ni, init_done || stash_empty)

`ifndef SYNTHESIS
`ifndef VQ_RAM_MACROS
  // One order at a time is followed from its add, and its result and its
  // one place in the table are checked after every operation.
  vq_ot_buckets_t check_bucket;
  vq_ot_rows_t    check_rows;
  logic           check_seen;
  logic           check_ok;

  for (genvar way = 0; way < OT_WAYS; way++) begin : g_check_row
    assign check_rows[way] = u_ways.g_way[way].u_ram.g_flops.mem_q[check_bucket[way]];
  end

  vq_order_check #(
      .BUCKETS  (BUCKETS),
      .STASH    (STASH),
      .LATENCY  (LATENCY),
      .ADOPT_KEY(1'b1)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_i(init_done),
      .key_i      ('0),
      .slot_in_i  (slot_i),
      .slot_out_i (slot_o),
      .bucket_o   (check_bucket),
      .rows_i     (check_rows),
      .stash_i    (u_stash.rec_q),
      .checked_o  (check_seen),
      .ok_o       (check_ok)
  );

  // the checker asserts its own result
  logic unused_check;
  assign unused_check = check_ok;
  `VQ_COVER(c_check_seen, clk_i, rst_ni, check_seen)
`endif

  // wait and step bounds of relocation
  vq_order_reloc_check #(
      .STASH(STASH)
  ) u_reloc_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .idle_i     (init_done && slot_idle),
      .step_i     (reloc_issue),
      .step_slot_i(reloc_slot),
      .stash_i    (u_stash.rec_q),
      .parked_i   (u_stash.parked_q),
      .write_i    (wrec_q7)
  );
`endif

  initial begin
    if (BUCKETS > OT_BUCKETS || (1 << $clog2(BUCKETS)) != BUCKETS) begin
      $fatal(1, "order table buckets must be a power of two up to the configured size");
    end
    if (STASH > OT_STASH || STASH < 2) begin
      $fatal(1, "order table stash must hold 2 to the configured number of entries");
    end
  end

endmodule
