module tb_order
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import tb_order_pkg::*;
#(
    parameter int unsigned BUCKETS = OT_BUCKETS,
    parameter int unsigned STASH   = OT_STASH
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS);
  localparam int unsigned WAY_ENTRIES = OT_WAYS * BUCKETS * OT_BUCKET_ENTRIES;

  logic         clk;
  logic         rst_n;
  vq_slot_t     slot_in;
  vq_slot_t     slot_out;
  vq_tbl_resp_t resp;
  logic         init_done;
  logic         stash_full;
  logic         relocation;
  logic         resync_ready;
  vq_cfg_t      cfg;

  assign cfg = '0;

  vq_order_table #(
      .BUCKETS(BUCKETS),
      .STASH  (STASH)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_pending_i (cfg),
      .cfg_load_i    (1'b0),
      .slot_i        (slot_in),
      .slot_o        (slot_out),
      .tbl_resp_o    (resp),
      .init_done_o   (init_done),
      .stash_full_o  (stash_full),
      .relocation_o  (relocation),
      .resync_ready_o(resync_ready)
  );

  // the properties of the formal proof, on the first key made
  key_t                         watch_key;
  logic                         watch_set;
  logic                         watch_checked;
  logic                         watch_ok;
  int unsigned                  watch_count;
  vq_order_pkg::vq_ot_buckets_t watch_bucket;
  vq_order_pkg::vq_ot_rows_t    watch_rows;

  for (genvar way = 0; way < OT_WAYS; way++) begin : g_watch_row
    assign watch_rows[way] = dut.u_ways.g_way[way].u_ram.g_flops.mem_q[watch_bucket[way]];
  end

  vq_order_check #(
      .BUCKETS(BUCKETS),
      .STASH  (STASH),
      .LATENCY(LATENCY)
  ) u_watch_check (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_i(init_done),
      .key_i      (watch_key),
      .slot_in_i  (slot_in),
      .slot_out_i (slot_out),
      .bucket_o   (watch_bucket),
      .rows_i     (watch_rows),
      .stash_i    (dut.u_stash.rec_q),
      .checked_o  (watch_checked),
      .ok_o       (watch_ok)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // reference table
  order_t                         ref_table          [  key_t];
  logic            [   GEN_W-1:0] ref_gen            [SYMBOLS];
  logic                           ref_stale_valid;
  logic            [SYMBOL_W-1:0] ref_stale_symbol;
  int unsigned                    capacity;
  logic                           await_low;
  logic                           await_high;
  logic                           replace_pending;
  vq_book_op_t                    replace_op;

  // stimulus and expectations
  vq_slot_t                       send_q             [      $];
  expect_t                        expect_q           [      $];
  longint unsigned                due_q              [      $];
  longint unsigned                cycle;
  longint unsigned                watchdog;
  int unsigned                    index_count;
  int unsigned                    errors;
  int unsigned                    checked;

  // counts
  int unsigned                    stash_full_pulses;
  int unsigned                    relocations;
  int unsigned                    adds_accepted;
  int unsigned                    adds_to_stash;
  int unsigned                    table_full_count;
  int unsigned                    stale_seen;
  int unsigned                    cover_key_ahead;
  int unsigned                    cover_reloc_ahead;
  int unsigned                    cover_victim_moved;
  int unsigned                    cover_free_taken;
  int unsigned                    cover_way_freed;
  int unsigned                    cover_stash_freed;
  int unsigned                    ready_rises;
  logic                           ready_last;

  // generator's own list of keys it believes live
  key_t                           pool               [      $];
  int unsigned                    pool_at            [  key_t];
  order_t                         shadow             [  key_t];
  logic            [        31:0] next_id;

  // reference

  function automatic logic is_live(input key_t key);
    return ref_table.exists(key) && ref_table[key].gen == ref_gen[ref_table[key].symbol];
  endfunction

  function automatic int unsigned live_count();
    int unsigned count;
    count = 0;
    foreach (ref_table[key]) begin
      if (is_live(key)) count++;
    end
    return count;
  endfunction

  function automatic void purge_stale();
    key_t stale_keys[$];
    foreach (ref_table[key]) begin
      if (!is_live(key)) stale_keys.push_back(key);
    end
    foreach (stale_keys[i]) ref_table.delete(stale_keys[i]);
  endfunction

  function automatic vq_ot_info_t info_of(input order_t order, input logic [31:0] qty_after);
    vq_ot_info_t info;
    info = '0;
    info.found = 1'b1;
    info.participant = order.participant;
    info.add_time = order.add_time;
    info.price = order.price;
    info.qty_before = order.qty;
    info.qty_after = qty_after;
    return info;
  endfunction

  function automatic vq_book_op_t book_of(input vq_book_kind_e kind, input order_t order,
                                          input logic [31:0] price, input logic [31:0] qty);
    vq_book_op_t op;
    op = '0;
    op.kind = kind;
    op.symbol = order.symbol;
    op.side = order.side;
    op.price = price;
    op.qty = qty;
    return op;
  endfunction

  function automatic expect_t predict(input vq_slot_t slot);
    expect_t e;
    vq_msg_t m;
    key_t key;
    order_t order;
    logic held;
    logic live;

    e.slot = slot;
    e.slot.ot = '0;
    e.slot.op = '0;
    e.resp_valid = 1'b0;
    e.resp = '0;
    m = slot.msg;

    if (replace_pending) begin
      if (slot.kind != SLOT_EMPTY) $fatal(1, "tb: slot behind a replace is not empty");
      e.slot.op = replace_op;
      replace_pending = 1'b0;
    end

    if (slot.kind == SLOT_EVENT && slot.cause == CAUSE_NONE
        && m.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE, MSG_EXECUTE}) begin
      key  = make_key(m.session[SESSION_W-1:0], m.order_id);
      held = ref_table.exists(key);
      live = is_live(key);
      if (held) order = ref_table[key];

      if (m.msg_type == MSG_ADD) begin
        if (live) begin
          e.slot.cause = CAUSE_DUP_ORDER;
          e.slot.ot = info_of(order, order.qty);
        end else if (capacity != 0 && live_count() >= capacity) begin
          e.slot.cause = CAUSE_TABLE_FULL;
        end else begin
          order.symbol = m.symbol[SYMBOL_W-1:0];
          order.participant = m.participant[PARTICIPANT_W-1:0];
          order.side = m.side;
          order.price = m.price;
          order.qty = m.qty;
          order.add_time = m.timestamp[31:0];
          order.gen = ref_gen[order.symbol];
          ref_table[key] = order;
          e.slot.ot.participant = order.participant;
          e.slot.ot.add_time = order.add_time;
          e.slot.ot.price = order.price;
          e.slot.ot.qty_after = order.qty;
          e.slot.op = book_of(BOOK_ADD, order, order.price, order.qty);
        end
      end else if (!live) begin
        e.slot.cause = ref_stale_valid && 32'(m.symbol) == 32'(ref_stale_symbol) ?
            CAUSE_STALE_ORDER : CAUSE_UNKNOWN_ORDER;
      end else if (32'(order.participant) != 32'(m.participant) || 32'(order.symbol) != 32'(m.symbol)
                   || order.side != m.side) begin
        e.slot.cause = CAUSE_FIELD_MISMATCH;
        e.slot.ot = info_of(order, order.qty);
      end else if (m.msg_type inside {MSG_PARTIAL, MSG_EXECUTE} && m.qty > order.qty) begin
        e.slot.cause = CAUSE_OVER_RESTING;
        e.slot.ot = info_of(order, order.qty);
      end else if (m.msg_type == MSG_CANCEL) begin
        e.slot.ot = info_of(order, 0);
        e.slot.op = book_of(BOOK_SUB, order, order.price, order.qty);
        ref_table.delete(key);
      end else if (m.msg_type == MSG_REPLACE) begin
        e.slot.ot = info_of(order, m.qty);
        e.slot.op = book_of(BOOK_SUB, order, order.price, order.qty);
        replace_pending = 1'b1;
        replace_op = book_of(BOOK_ADD, order, m.price, m.qty);
        replace_op.second = 1'b1;
        order.price = m.price;
        order.qty = m.qty;
        ref_table[key] = order;
      end else begin
        e.slot.ot = info_of(order, order.qty - m.qty);
        e.slot.op = book_of(BOOK_SUB, order, order.price, m.qty);
        if (order.qty == m.qty) begin
          ref_table.delete(key);
        end else begin
          order.qty = order.qty - m.qty;
          ref_table[key] = order;
        end
      end
    end

    if (slot.kind == SLOT_COMMAND && slot.cmd.op == CMD_TABLE_READ
        && slot.cmd.table_id == TBL_ORDER) begin
      e.resp_valid = 1'b1;
      key = {slot.cmd.data[32+:SESSION_W], slot.cmd.data[31:0]};
      if (slot.cmd.data[39:32] < 8'(SESSIONS) && is_live(key)) begin
        order = ref_table[key];
        e.resp[0] = 1'b1;
        e.resp[15:4] = 12'(order.participant);
        e.resp[31:16] = 16'(order.symbol);
        e.resp[32] = order.side;
        e.resp[95:64] = order.price;
        e.resp[127:96] = order.qty;
        e.resp[159:128] = order.add_time;
      end
    end

    if (slot.kind == SLOT_COMMAND && slot.cmd.op == CMD_TABLE_READ
        && slot.cmd.table_id == TBL_SYMBOL) begin
      e.resp_valid = 1'b1;
      if (slot.cmd.index < SYMBOLS) e.resp[7:4] = ref_gen[slot.cmd.index];
    end

    if (slot.kind == SLOT_COMMAND && slot.cmd.op == CMD_SYMBOL_RESYNC
        && slot.cmd.index < SYMBOLS) begin
      ref_gen[slot.cmd.index] = ref_gen[slot.cmd.index] + 1'b1;
      ref_stale_valid = 1'b1;
      ref_stale_symbol = SYMBOL_W'(slot.cmd.index);
      await_low = 1'b1;
      await_high = 1'b0;
    end
    return e;
  endfunction

  // driver and checker, one slot a cycle

  function automatic string slot_text(input vq_slot_t slot);
    return $sformatf(
        "kind %0d index %0d type %0d cause %0d ot %p op %p",
        slot.kind,
        slot.index,
        slot.msg.msg_type,
        slot.cause,
        slot.ot,
        slot.op
    );
  endfunction

  function automatic void check_out(input expect_t e);
    vq_slot_t got;
    got = slot_out;
    checked++;
    if (got.cause == CAUSE_STALE_ORDER) stale_seen++;
    if (got !== e.slot) begin
      errors++;
      $error("slot mismatch at cycle %0d\n  got    %s\n  expect %s", cycle, slot_text(got),
             slot_text(e.slot));
    end
    if (resp.valid !== e.resp_valid || resp.data !== e.resp) begin
      errors++;
      $error("table response mismatch at cycle %0d: got %0b %h, expect %0b %h", cycle, resp.valid,
             resp.data, e.resp_valid, e.resp);
    end
    if (errors > 20) $fatal(1, "tb: too many errors");
  endfunction

  always @(posedge clk) begin
    vq_slot_t next;
    expect_t  e;
    cycle++;
    if (cycle > watchdog) $fatal(1, "tb: watchdog expired at cycle %0d", cycle);

    if (!rst_n) begin
      slot_in <= '0;
    end else begin
      if (stash_full) stash_full_pulses++;
      if (relocation) relocations++;
      if (resync_ready && !ready_last) ready_rises++;
      ready_last = resync_ready;
      if (watch_checked) watch_count++;
      if (watch_checked && !watch_ok) errors++;
      if (dut.u_decide.cover_key_ahead) cover_key_ahead++;
      if (dut.u_decide.cover_reloc_ahead) cover_reloc_ahead++;
      if (dut.u_decide.cover_victim_moved) cover_victim_moved++;
      if (dut.u_decide.cover_free_taken) cover_free_taken++;
      if (dut.u_decide.cover_way_freed) cover_way_freed++;
      if (dut.u_decide.cover_stash_freed) cover_stash_freed++;
      if (dut.wrec_q7.kind == vq_order_pkg::OP_ADD && dut.wrec_q7.cause == CAUSE_NONE) begin
        adds_accepted++;
        if (dut.wrec_q7.stash_we) adds_to_stash++;
      end
      if (dut.wrec_q7.cause == CAUSE_TABLE_FULL) table_full_count++;

      if (due_q.size() != 0 && due_q[0] == cycle) begin
        void'(due_q.pop_front());
        check_out(expect_q.pop_front());
      end

      // stale orders of a resync are gone once ready has fallen and risen
      // again
      if (await_low && !resync_ready) begin
        await_low  = 1'b0;
        await_high = 1'b1;
      end else if (await_high && resync_ready) begin
        await_high = 1'b0;
        purge_stale();
      end

      next = '0;
      if (send_q.size() != 0 && init_done) next = send_q.pop_front();
      next.index = index_count++;
      e = predict(next);
      expect_q.push_back(e);
      due_q.push_back(cycle + longint'(LATENCY) + 1);
      slot_in <= next;
    end
  end

  // relocation step monitor
  logic        [OT_STASH-1:0] step_flight;
  int unsigned                steps_issued;
  logic        [OT_STASH-1:0] first_pending;
  int unsigned                first_wait       [OT_STASH];
  int unsigned                first_wait_worst;

  // stimulus helpers

  function automatic vq_slot_t event_slot(input vq_msg_type_e msg_type, input key_t key,
                                          input order_t order);
    vq_slot_t slot;
    slot = '0;
    slot.kind = SLOT_EVENT;
    slot.msg.msg_type = msg_type;
    slot.msg.side = order.side;
    slot.msg.session = 8'(key[KEY_W-1:32]);
    slot.msg.participant = 16'(order.participant);
    slot.msg.symbol = 16'(order.symbol);
    slot.msg.order_id = key[31:0];
    slot.msg.price = order.price;
    slot.msg.qty = order.qty;
    slot.msg.timestamp = {32'h0000_0001, order.add_time};
    return slot;
  endfunction

  function automatic order_t random_order();
    order_t order;
    order.symbol = SYMBOL_W'($urandom_range(SYMBOLS - 1));
    order.participant = PARTICIPANT_W'($urandom_range(PARTICIPANTS - 1));
    order.side = vq_side_e'($urandom_range(1));
    order.price = $urandom;
    order.qty = $urandom_range(1000, 1);
    order.add_time = $urandom;
    order.gen = '0;
    return order;
  endfunction

  function automatic key_t fresh_key();
    key_t key;
    next_id = next_id + 32'd7919;
    key = make_key(SESSION_W'($urandom_range(SESSIONS - 1)), next_id);
    if (!watch_set) begin
      watch_key = key;
      watch_set = 1'b1;
    end
    return key;
  endfunction

  task automatic send(input vq_slot_t slot);
    send_q.push_back(slot);
    if (slot.kind == SLOT_EVENT && slot.msg.msg_type == MSG_REPLACE) send_q.push_back('0);
  endtask

  task automatic idle(input int unsigned slots);
    repeat (slots) send_q.push_back('0);
  endtask

  task automatic send_event(input vq_msg_type_e msg_type, input key_t key, input order_t order);
    send(event_slot(msg_type, key, order));
  endtask

  task automatic add_order(input key_t key, input order_t order);
    send_event(MSG_ADD, key, order);
    shadow[key] = order;
  endtask

  task automatic cancel_order(input key_t key);
    send_event(MSG_CANCEL, key, order_for(key));
    shadow.delete(key);
  endtask

  function automatic vq_slot_t command_slot(input vq_cmd_op_e op, input vq_table_e table_id,
                                            input int unsigned index);
    vq_slot_t slot;
    slot = '0;
    slot.kind = SLOT_COMMAND;
    slot.cmd.op = op;
    slot.cmd.table_id = table_id;
    slot.cmd.index = index;
    return slot;
  endfunction

  function automatic vq_slot_t read_slot(input key_t key);
    vq_slot_t slot;
    slot = command_slot(CMD_TABLE_READ, TBL_ORDER, 0);
    slot.cmd.data[31:0] = key[31:0];
    slot.cmd.data[39:32] = 8'(key[KEY_W-1:32]);
    return slot;
  endfunction

  task automatic send_read(input key_t key);
    send(read_slot(key));
  endtask

  task automatic send_command(input vq_cmd_op_e op, input vq_table_e table_id,
                              input int unsigned index);
    send(command_slot(op, table_id, index));
  endtask

  // gap idle slots, then the slot
  task automatic send_spaced(input int unsigned gap, input vq_slot_t slot);
    idle(gap);
    send(slot);
  endtask

  task automatic drain();
    while (send_q.size() != 0) @(posedge clk);
  endtask

  task automatic settle();
    drain();
    repeat (LATENCY + 4) @(posedge clk);
  endtask

  // the register block sends a symbol resync only when the table is ready
  task automatic wait_resync_ready();
    drain();
    while (!resync_ready || await_low || await_high) @(posedge clk);
  endtask

  task automatic resync_symbol(input int unsigned symbol);
    wait_resync_ready();
    send_command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, symbol);
  endtask

  task automatic wait_scrub_pass();
    drain();
    while (await_low || await_high) @(posedge clk);
  endtask

  function automatic void pool_add(input key_t key);
    if (pool_at.exists(key)) return;
    pool_at[key] = pool.size();
    pool.push_back(key);
  endfunction

  function automatic void pool_remove(input key_t key);
    int unsigned at;
    key_t last;
    if (!pool_at.exists(key)) return;
    at = pool_at[key];
    last = pool[pool.size()-1];
    pool[at] = last;
    pool_at[last] = at;
    void'(pool.pop_back());
    pool_at.delete(key);
  endfunction

  // adds and removals of keys the generator keeps in its pool
  task automatic add_pooled(input key_t key, input order_t order);
    add_order(key, order);
    pool_add(key);
  endtask

  task automatic cancel_pooled(input key_t key, input order_t order);
    send_event(MSG_CANCEL, key, order);
    shadow.delete(key);
    pool_remove(key);
  endtask

  // a partial cancel or execute of qty, which removes the order when it
  // takes all of it
  task automatic reduce_pooled(input vq_msg_type_e msg_type, input key_t key, input order_t order,
                               input logic [31:0] qty);
    order_t sent;
    sent = order;
    sent.qty = qty;
    send_event(msg_type, key, sent);
    if (qty < order.qty) begin
      order.qty   = order.qty - qty;
      shadow[key] = order;
    end else begin
      shadow.delete(key);
      pool_remove(key);
    end
  endtask

  // the watched key takes about one pick in ten
  function automatic key_t pool_pick();
    if (watch_set && pool_at.exists(watch_key) && $urandom_range(9) == 0) return watch_key;
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  // the order the generator last sent for a key, so that most events are
  // accepted, while the reference alone decides what is expected
  function automatic order_t order_for(input key_t key);
    if (shadow.exists(key)) return shadow[key];
    if (ref_table.exists(key)) return ref_table[key];
    return random_order();
  endfunction

  // one random event on a key of the pool, or an add of a new key
  task automatic random_event(input int unsigned target, input int unsigned pool_limit);
    key_t key;
    order_t order;
    order_t sent;
    int unsigned choice;
    choice = $urandom_range(99);
    if (pool.size() == 0 || (pool.size() < target && choice < 60)) begin
      if (watch_set && !pool_at.exists(watch_key) && $urandom_range(3) == 0) key = watch_key;
      else key = fresh_key();
      add_pooled(key, random_order());
      return;
    end
    key   = pool_pick();
    order = order_for(key);
    sent  = order;
    if (choice < 30) begin
      cancel_pooled(key, order);
    end else if (choice < 45) begin
      reduce_pooled(MSG_PARTIAL, key, order, $urandom_range(order.qty > 1 ? order.qty - 1 : 1, 1));
    end else if (choice < 60) begin
      reduce_pooled(MSG_EXECUTE, key, order, $urandom_range(order.qty, 1));
    end else if (choice < 72) begin
      sent.price = $urandom;
      sent.qty   = $urandom_range(1000, 1);
      send_event(MSG_REPLACE, key, sent);
      shadow[key] = sent;
    end else if (choice < 80) begin
      send_read(key);
    end else if (choice < 86) begin
      send_event(MSG_ADD, key, order);
    end else if (choice < 90) begin
      sent.participant = order.participant + 1'b1;
      send_event(MSG_CANCEL, key, sent);
    end else if (choice < 94) begin
      sent.qty = order.qty + 1;
      send_event(MSG_EXECUTE, key, sent);
    end else if (pool.size() < pool_limit) begin
      key = fresh_key();
      add_pooled(key, random_order());
    end else begin
      cancel_pooled(key, order);
    end
  endtask

  // keys whose four buckets are those of the first one
  task automatic clique_keys(input int unsigned count, output key_t keys[$]);
    key_t seed;
    key_t key;
    int unsigned target[4];
    logic match;
    keys.delete();
    seed = fresh_key();
    for (int way = 0; way < 4; way++) target[way] = bucket_of(way, seed, BUCKET_BITS);
    keys.push_back(seed);
    while (keys.size() < count) begin
      key   = fresh_key();
      match = 1'b1;
      for (int way = 0; way < 4; way++) begin
        if (bucket_of(way, key, BUCKET_BITS) != target[way]) match = 1'b0;
      end
      if (match) keys.push_back(key);
    end
  endtask

  // tests

  // same-key chains at every spacing from back to back to past the pipeline
  task automatic test_chains();
    key_t   key;
    key_t   other;
    order_t order;
    order_t changed;
    for (int gap = 0; gap <= 10; gap++) begin
      key   = fresh_key();
      order = random_order();
      send_event(MSG_ADD, key, order);
      send_spaced(gap, event_slot(MSG_CANCEL, key, order));
      send_spaced(gap, event_slot(MSG_ADD, key, order));
      send_spaced(gap, event_slot(MSG_CANCEL, key, order));

      key = fresh_key();
      order = random_order();
      order.qty = 100;
      send_event(MSG_ADD, key, order);
      changed = order;
      changed.qty = 10;
      send_spaced(gap, event_slot(MSG_PARTIAL, key, changed));
      changed.qty = 5;
      send_spaced(gap, event_slot(MSG_EXECUTE, key, changed));
      changed.price = order.price + 3;
      changed.qty   = 85;
      send_spaced(gap, event_slot(MSG_REPLACE, key, changed));
      changed.qty = 50;
      send_spaced(gap, event_slot(MSG_REPLACE, key, changed));
      send_spaced(gap, read_slot(key));
      send_spaced(gap, event_slot(MSG_EXECUTE, key, changed));
      send_spaced(gap, event_slot(MSG_PARTIAL, key, changed));
      order.qty = 30;
      send_spaced(gap, event_slot(MSG_ADD, key, order));
      send_spaced(gap, event_slot(MSG_CANCEL, key, order));
      send_spaced(gap, read_slot(key));

      // every reject cause an order can meet
      key = fresh_key();
      order = random_order();
      order.qty = 100;
      send_event(MSG_CANCEL, key, order);
      send_spaced(gap, event_slot(MSG_ADD, key, order));
      send_spaced(gap, event_slot(MSG_ADD, key, order));
      changed = order;
      changed.qty = 101;
      send_spaced(gap, event_slot(MSG_PARTIAL, key, changed));
      send_spaced(gap, event_slot(MSG_EXECUTE, key, changed));
      changed = order;
      changed.participant = order.participant ^ PARTICIPANT_W'(1);
      send_spaced(gap, event_slot(MSG_CANCEL, key, changed));
      changed = order;
      changed.symbol = order.symbol ^ SYMBOL_W'(1);
      send_spaced(gap, event_slot(MSG_REPLACE, key, changed));
      changed = order;
      changed.side = vq_side_e'(!order.side);
      send_spaced(gap, event_slot(MSG_EXECUTE, key, changed));
      send_spaced(gap, event_slot(MSG_CANCEL, key, order));
      send_spaced(gap, event_slot(MSG_PARTIAL, key, order));
      send_spaced(gap, event_slot(MSG_REPLACE, key, order));

      // two keys interleaved
      key   = fresh_key();
      other = fresh_key();
      order = random_order();
      send_event(MSG_ADD, key, order);
      send_event(MSG_ADD, other, order);
      send_spaced(gap, event_slot(MSG_CANCEL, key, order));
      send_event(MSG_ADD, key, order);
      send_event(MSG_CANCEL, other, order);
      send_spaced(gap, event_slot(MSG_CANCEL, key, order));
    end

    // slots that do not touch the table pass unchanged
    key   = fresh_key();
    order = random_order();
    send_event(MSG_ADD, key, order);
    begin
      vq_slot_t slot;
      slot = event_slot(MSG_CANCEL, key, order);
      slot.cause = CAUSE_CRC;
      send(slot);
      slot = event_slot(MSG_REPLACE, key, order);
      slot.cause = CAUSE_DUPLICATE;
      send(slot);
      slot = event_slot(MSG_HEARTBEAT, key, order);
      send(slot);
    end
    send_command(CMD_TABLE_READ, TBL_LIMITS, 3);
    send_command(CMD_SESSION_RESYNC, TBL_SESSION, 1);
    send_read(key);
    send_event(MSG_CANCEL, key, order);
    settle();
  endtask

  // events on keys that relocation is moving, with the table over-full
  task automatic test_relocation(input int unsigned events, input int unsigned keys);
    for (int unsigned n = 0; n < events; n++) begin
      random_event(keys, keys + 8);
      if ($urandom_range(3) == 0) idle($urandom_range(6));
    end
    settle();
  endtask

  // an add with every candidate entry and the stash full
  task automatic test_stash_full();
    key_t keys[$];
    key_t spare[$];
    key_t key;
    int unsigned held;
    int unsigned pick;
    held = OT_WAYS * OT_BUCKET_ENTRIES + STASH;
    clique_keys(held + 40, keys);
    capacity = held;
    for (int i = 0; i < held; i++) begin
      add_order(keys[i], random_order());
      idle($urandom_range(3));
    end
    for (int i = held; i < keys.size(); i++) spare.push_back(keys[i]);
    idle(200);
    send_event(MSG_ADD, spare[0], random_order());
    send_event(MSG_ADD, spare[1], random_order());
    settle();

    // a removal frees a place for the add right behind it, at every spacing
    for (int gap = 0; gap <= 12; gap++) begin
      repeat (3) begin
        pick = $urandom_range(held - 1);
        key  = keys[pick];
        drain();
        cancel_order(key);
        idle(gap);
        keys[pick] = spare.pop_front();
        add_order(keys[pick], random_order());
        send_event(MSG_ADD, spare[0], random_order());
        spare.push_back(key);
        idle($urandom_range(40));
      end
    end
    settle();
    for (int i = 0; i < held; i++) cancel_order(keys[i]);
    idle(400);
    settle();
    capacity = 0;
  endtask

  // Input sequences of the pipeline model's counterexamples, one for each
  // forwarding path taken out of the model. Each step is an add of quantity
  // 2 (a) or a partial cancel of 1 (p) on key 0, 1 or 2, a resync of their
  // symbol (r) or an idle slot (i).
  string traces[$] = '{
      "a1 a0 i p0 a2 p1 i a1 i i a1 i i i",
      "a1 a1 a1 a1 i i i",
      "a1 p1 i a1 i i i",
      "a1 a0 a2 i a2 i i i",
      "a1 p0 a0 a2 i i a2 i i i",
      "a1 a1 p1 i i",
      "a1 a1 a1 i i",
      "a1 a1 a2 a0 p0 p0 i a0 i i i",
      "a1 r i a1 i i i",
      "r i i i a2 a1 a0 r i i a0 i i i",
      "a1 a0 i p0 p0 a1 i i i",
      "a1 a0 a2 r i i i a2 i i i"
  };

  // the three keys share their buckets with fillers that leave the table
  // four places short of full, as in the model
  task automatic test_traces(input int unsigned offsets);
    key_t keys[$];
    key_t fillers[$];
    order_t order;
    int unsigned held;
    logic [SYMBOL_W-1:0] sym_trace;
    sym_trace = SYMBOL_W'(7);
    held = OT_WAYS * OT_BUCKET_ENTRIES + STASH;
    foreach (traces[t]) begin
      for (int unsigned offset = 0; offset < offsets; offset++) begin
        clique_keys(held, fillers);
        keys.delete();
        repeat (3) keys.push_back(fillers.pop_back());
        repeat (1) void'(fillers.pop_back());
        foreach (fillers[i]) begin
          order = random_order();
          order.symbol = SYMBOL_W'(9);
          add_order(fillers[i], order);
        end
        idle(300);
        drain();
        idle(offset);
        for (int i = 0; i < traces[t].len(); i += 3) begin
          int unsigned k;
          k = int'(traces[t].getc(i + 1)) - int'("0");
          case (traces[t].getc(
              i
          ))
            "a": begin
              order = random_order();
              order.symbol = sym_trace;
              order.qty = 2;
              if (shadow.exists(keys[k])) order = shadow[keys[k]];
              add_order(keys[k], order);
            end
            "p": begin
              order = order_for(keys[k]);
              order.qty = 1;
              send_event(MSG_PARTIAL, keys[k], order);
            end
            "r": resync_symbol(32'(sym_trace));
            default: idle(1);
          endcase
        end
        // then events on the three keys while relocation moves them
        repeat (40) begin
          int unsigned k;
          k = $urandom_range(2);
          order = order_for(keys[k]);
          if (!shadow.exists(keys[k])) begin
            order.symbol = sym_trace;
            order.qty = 2;
            add_order(keys[k], order);
          end else if ($urandom_range(1) == 0) begin
            order.qty = 1;
            send_event(MSG_PARTIAL, keys[k], order);
            if (shadow[keys[k]].qty == 1) shadow.delete(keys[k]);
            else shadow[keys[k]].qty = 1;
          end else begin
            send_read(keys[k]);
          end
          idle($urandom_range(10));
        end
        settle();
        foreach (keys[i]) send_read(keys[i]);
        foreach (keys[i]) cancel_order(keys[i]);
        foreach (fillers[i]) cancel_order(fillers[i]);
        wait_scrub_pass();
        settle();
      end
    end
  endtask

  // symbol resync with stale orders, the scrubber and generation wrap
  task automatic test_generations(input int unsigned orders);
    key_t keys_a[$];
    key_t keys_b[$];
    key_t key;
    order_t order;
    logic [SYMBOL_W-1:0] sym_a;
    logic [SYMBOL_W-1:0] sym_b;
    sym_a = SYMBOL_W'(3);
    sym_b = SYMBOL_W'(5);
    for (int i = 0; i < orders; i++) begin
      order = random_order();
      order.symbol = (i % 2 == 0) ? sym_a : sym_b;
      key = fresh_key();
      send_event(MSG_ADD, key, order);
      if (i % 2 == 0) keys_a.push_back(key);
      else keys_b.push_back(key);
      idle($urandom_range(2));
    end
    send_command(CMD_TABLE_READ, TBL_SYMBOL, 32'(sym_a));
    settle();

    // the resync lands between events on the symbol
    resync_symbol(32'(sym_a));
    send_event(MSG_CANCEL, keys_a[0], order_for(keys_a[0]));
    send_event(MSG_PARTIAL, keys_b[0], order_for(keys_b[0]));
    send_read(keys_a[1]);
    send_command(CMD_TABLE_READ, TBL_SYMBOL, 32'(sym_a));
    for (int i = 2; i < keys_a.size(); i += 3) begin
      order = order_for(keys_a[i]);
      send_event(MSG_ADD, keys_a[i], order);
      send_event(MSG_EXECUTE, keys_a[i+1<keys_a.size()?i+1 : i], order);
    end
    for (int i = 1; i < keys_b.size(); i++) begin
      send_event(MSG_EXECUTE, keys_b[i], order_for(keys_b[i]));
    end
    wait_scrub_pass();
    foreach (keys_a[i]) send_event(MSG_CANCEL, keys_a[i], order_for(keys_a[i]));
    settle();

    // an add just ahead of the resync of its symbol, a cancel just behind
    key = fresh_key();
    order = random_order();
    order.symbol = sym_b;
    wait_resync_ready();
    send_event(MSG_ADD, key, order);
    send_command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 32'(sym_b));
    send_event(MSG_CANCEL, key, order);
    send_event(MSG_ADD, key, order);
    send_event(MSG_CANCEL, key, order);
    wait_scrub_pass();

    // sixteen more resyncs take the generation round, and no old order returns
    for (int round = 0; round < 17; round++) begin
      order = random_order();
      order.symbol = sym_a;
      key = fresh_key();
      send_event(MSG_ADD, key, order);
      keys_a.push_back(key);
      resync_symbol(32'(sym_a));
      send_event(MSG_CANCEL, keys_a[$urandom_range(keys_a.size()-1)], order);
      wait_scrub_pass();
      foreach (keys_a[i]) begin
        if ($urandom_range(3) == 0) send_event(MSG_CANCEL, keys_a[i], order_for(keys_a[i]));
      end
      send_command(CMD_TABLE_READ, TBL_SYMBOL, 32'(sym_a));
    end
    foreach (keys_a[i]) send_read(keys_a[i]);
    settle();
  endtask

  // An order stays live across resyncs of other symbols, of a symbol without orders
  // and of one out of range, with each kind of event just behind a resync or just
  // ahead of it. A resync of its own symbol leaves it stale.
  task automatic test_resync_live();
    key_t   key;
    key_t   other;
    order_t order;
    order_t sent;
    order = random_order();
    order.symbol = SYMBOL_W'(3);
    order.qty = 100;
    key = fresh_key();
    add_order(key, order);
    sent = random_order();
    sent.symbol = SYMBOL_W'(5);
    other = fresh_key();
    add_order(other, sent);
    settle();

    resync_symbol(5);
    sent = order;
    sent.qty = 10;
    send_event(MSG_PARTIAL, key, sent);
    order.qty   = 90;
    shadow[key] = order;
    resync_symbol(7);
    sent.qty = 20;
    send_event(MSG_EXECUTE, key, sent);
    order.qty   = 70;
    shadow[key] = order;
    resync_symbol(SYMBOLS + 1);
    order.price = order.price ^ 32'h1;
    order.qty   = 50;
    send_event(MSG_REPLACE, key, order);
    shadow[key] = order;
    resync_symbol(5);
    send_event(MSG_ADD, key, order);
    wait_resync_ready();
    sent = order;
    sent.qty = 5;
    send_event(MSG_PARTIAL, key, sent);
    order.qty   = 45;
    shadow[key] = order;
    send_command(CMD_SYMBOL_RESYNC, TBL_SYMBOL, 7);
    send_read(key);
    resync_symbol(SYMBOLS);
    cancel_order(key);
    send_event(MSG_CANCEL, key, order);
    settle();

    // the order of the resynchronized symbol is stale, and an add of its key takes it back
    key = fresh_key();
    add_order(key, order);
    resync_symbol(3);
    send_event(MSG_CANCEL, key, order);
    wait_scrub_pass();
    send_event(MSG_EXECUTE, key, order);
    add_order(key, order);
    cancel_order(key);
    settle();
  endtask

  // the table at 90% load, events in one slot of three
  task automatic test_load(input int unsigned churn, input bit check_rate);
    int unsigned target;
    int unsigned stash_adds;
    int unsigned all_adds;
    real fraction;
    target = WAY_ENTRIES * 9 / 10;
    while (pool.size() < target) begin
      key_t key;
      key = fresh_key();
      add_pooled(key, random_order());
      idle(2);
    end
    settle();
    $display("load: %0d orders in %0d way entries, stash adds %0d of %0d", pool.size(),
             WAY_ENTRIES, adds_to_stash, adds_accepted);
    stash_adds = adds_to_stash;
    all_adds   = adds_accepted;
    for (int unsigned n = 0; n < churn; n++) begin
      key_t key;
      if (pool.size() >= target) begin
        key = pool_pick();
        cancel_pooled(key, order_for(key));
      end else begin
        key = fresh_key();
        add_pooled(key, random_order());
      end
      idle(2);
    end
    settle();
    fraction = real'(adds_to_stash - stash_adds) / real'(adds_accepted - all_adds);
    $display("load: churn adds to the stash %0.1f%%, relocations %0d, table full %0d",
             100.0 * fraction, relocations, table_full_count);
    if (check_rate && fraction < 0.10) begin
      errors++;
      $error("load: fewer than 10%% of adds went to the stash");
    end
    if (table_full_count != 0) begin
      errors++;
      $error("load: table full at 90%% load");
    end
    repeat (20) begin
      key_t key;
      key = pool_pick();
      send_read(key);
    end
    idle(2000);
    settle();
    if (!dut.u_stash.empty_o) begin
      errors++;
      $error("load: stash not drained after idle slots");
    end
  endtask

  // table operations that leave the stash alone, so no slot is idle
  task automatic busy(input int unsigned slots, input key_t reader);
    repeat (slots) send_read(reader);
  endtask

  // Stash entries of one set of candidate buckets, first freed just ahead of
  // a relocation pick at every spacing, then left with holes between them
  // and a free candidate entry each. Every burst carries no idle slot, so
  // nothing moves until the pattern of idle and busy slots behind it.
  task automatic test_drain(input int unsigned rounds);
    localparam int unsigned CANDIDATES = OT_WAYS * OT_BUCKET_ENTRIES;
    localparam int unsigned DRAIN_BOUND = 100;
    key_t keys[$];
    key_t in_ways[$];
    key_t added[$];
    key_t kept[$];
    key_t reader;
    key_t key;
    int unsigned count;
    int unsigned pick;
    int unsigned start_count;
    int unsigned waited;
    int unsigned longest;

    clique_keys(CANDIDATES + 11 + rounds * 10, keys);
    reader  = fresh_key();
    longest = 0;

    // candidate entries all taken
    repeat (CANDIDATES) begin
      key = keys.pop_front();
      add_order(key, random_order());
      in_ways.push_back(key);
    end
    settle();

    // the only stash entry cancelled just ahead of the first idle slot
    for (int spacing = 0; spacing <= 10; spacing++) begin
      key = keys.pop_front();
      add_order(key, random_order());
      busy(LATENCY + 2, reader);
      cancel_order(key);
      busy(spacing, reader);
      idle(40);
      settle();
    end

    for (int round = 0; round < rounds; round++) begin
      count = 3 + $urandom_range(7);
      added.delete();
      kept.delete();
      // a busy slot between adds, so that each takes the lowest free entry
      repeat (count) begin
        key = keys.pop_front();
        add_order(key, random_order());
        added.push_back(key);
        busy(1, reader);
      end

      // holes, at least one entry kept
      foreach (added[i]) begin
        if ((round == 0 ? i % 2 == 1 : $urandom_range(1) == 1) && i != 0) cancel_order(added[i]);
        else kept.push_back(added[i]);
      end

      // one free candidate entry for every entry kept
      repeat (kept.size()) begin
        pick = $urandom_range(in_ways.size() - 1);
        cancel_order(in_ways[pick]);
        in_ways.delete(pick);
      end
      busy(LATENCY + 2, reader);

      // every pick followed by a busy slot in the first round
      start_count = relocations;
      for (int n = 0; n < 24; n++) begin
        if (round == 0 ? n % 2 == 0 : $urandom_range(1) == 0) idle(1);
        else busy(1, reader);
      end
      drain();
      waited = 0;
      while ((relocations - start_count != kept.size() || !dut.u_stash.empty_o) && waited < DRAIN_BOUND)
      begin
        @(posedge clk);
        waited++;
      end
      settle();
      if (waited > longest) longest = waited;
      if (relocations - start_count != kept.size() || !dut.u_stash.empty_o) begin
        errors++;
        $error(
            "drain: round %0d moved %0d of %0d stash entries with free candidates, stash empty %0b",
            round, relocations - start_count, kept.size(), dut.u_stash.empty_o);
      end
      foreach (kept[i]) begin
        send_read(kept[i]);
        in_ways.push_back(kept[i]);
      end
      settle();
    end
    $display(
        "drain: %0d rounds, %0d relocation steps, stash drained at most %0d cycles after the last slot",
        rounds, steps_issued, longest);
  endtask

  // An entry at the far end of the stash, while orders of its own buckets
  // are added to the stash and cancelled so that the relocation candidate
  // of every idle slot has just been cancelled: cancel, add and idle in turn
  // puts each add's last turn as candidate on the idle slot 10 slots after
  // it. The far entry must still take its first step within the bound.
  task automatic test_starve(input int unsigned rounds);
    localparam int unsigned CANDIDATES = OT_WAYS * OT_BUCKET_ENTRIES;
    key_t keys[$];
    key_t reader;
    key_t filler;
    key_t far;
    key_t previous;
    key_t key;

    clique_keys(CANDIDATES + 2 + rounds, keys);
    reader = fresh_key();
    repeat (CANDIDATES) add_order(keys.pop_front(), random_order());
    settle();

    // back to back, the second add takes the highest free stash entry
    filler = keys.pop_front();
    far = keys.pop_front();
    add_order(filler, random_order());
    add_order(far, random_order());
    busy(LATENCY + 2, reader);
    cancel_order(filler);
    busy(LATENCY + 2, reader);

    // no idle slot before the first add's turn
    for (int round = 0; round < rounds; round++) begin
      if (round == 0) busy(1, reader);
      else cancel_order(previous);
      key = keys.pop_front();
      add_order(key, random_order());
      if (round < 3) busy(1, reader);
      else idle(1);
      previous = key;
    end
    cancel_order(previous);
    settle();

    if (first_pending != '0) begin
      errors++;
      $error("starve: stash entries %b never took their first step", first_pending);
    end
    $display("starve: %0d rounds, %0d relocation steps, first steps after at most %0d idle slots",
             rounds, steps_issued, first_wait_worst);
  endtask

  // reference and generator state, at the start and after a reset
  function automatic void clear_reference();
    ref_table.delete();
    foreach (ref_gen[i]) ref_gen[i] = '0;
    ref_stale_valid = 1'b0;
    pool.delete();
    pool_at.delete();
    shadow.delete();
    await_low = 1'b0;
    await_high = 1'b0;
    replace_pending = 1'b0;
    capacity = 0;
  endfunction

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    send_q.delete();
    expect_q.delete();
    due_q.delete();
    clear_reference();
    rst_n <= 1'b1;
  endtask

  // reset in mid-traffic, then an event in the first cycle after the sweep
  task automatic test_reset();
    longint unsigned start;
    key_t key;
    order_t order;
    for (int n = 0; n < 300; n++) random_event(200, 220);
    repeat (150) @(posedge clk);
    reset_dut();
    start = cycle;
    @(posedge clk);
    if (init_done) begin
      errors++;
      $error("reset: init done during the sweep");
    end
    key   = fresh_key();
    order = random_order();
    send_event(MSG_ADD, key, order);
    send_event(MSG_CANCEL, key, order);
    send_event(MSG_CANCEL, key, order);
    while (!init_done) @(posedge clk);
    if (cycle - start < longint'(BUCKETS)) begin
      errors++;
      $error("reset: sweep shorter than one row a cycle");
    end
    settle();
    for (int n = 0; n < 300; n++) random_event(200, 220);
    settle();
  endtask

  function automatic void show_cover();
    $display(
        "cover: key ahead %0d, relocation ahead %0d, victim moved %0d, free taken %0d, way freed %0d, stash freed %0d",
        cover_key_ahead, cover_reloc_ahead, cover_victim_moved, cover_free_taken, cover_way_freed,
        cover_stash_freed);
  endfunction

  string test;
  int unsigned events;

  initial begin
    rst_n = 1'b0;
    slot_in = '0;
    cycle = 0;
    index_count = 0;
    errors = 0;
    checked = 0;
    next_id = $urandom;
    clear_reference();
    ready_last = 1'b0;
    watch_set = 1'b0;
    watch_key = '0;
    watch_count = 0;
    steps_issued = 0;
    first_wait_worst = 0;
    if (!$value$plusargs("test=%s", test)) test = "chains";
    if (!$value$plusargs("events=%d", events)) events = 4000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);

    case (test)
      "chains": test_chains();
      "relocation": begin
        test_relocation(events, WAY_ENTRIES + STASH / 4);
        show_cover();
        if (cover_reloc_ahead == 0 || cover_victim_moved == 0 || cover_free_taken == 0
            || cover_way_freed == 0) begin
          errors++;
          $error("relocation: a collision with relocation was not reached");
        end
      end
      "stash_full": begin
        test_stash_full();
        $display("stash full: pulses %0d, table full %0d, stash freed %0d", stash_full_pulses,
                 table_full_count, cover_stash_freed);
        if (stash_full_pulses == 0 || table_full_count == 0 || cover_stash_freed == 0) begin
          errors++;
          $error("stash full: the full stash was not reached");
        end
      end
      "generations": begin
        test_generations(events);
        $display("generations: stale rejects %0d, scrub passes %0d", stale_seen, ready_rises);
        if (stale_seen == 0) begin
          errors++;
          $error("generations: no stale order seen");
        end
      end
      "load":   test_load(events, 1'b1);
      "drain":  test_drain(events);
      "starve": test_starve(events);
      "reset":  test_reset();
      "resync": test_resync_live();
      "traces": begin
        test_traces(events);
        show_cover();
      end
      "mixed": begin
        test_chains();
        test_relocation(events, WAY_ENTRIES / 2);
      end
      default:  $fatal(1, "tb: unknown test %s", test);
    endcase

    settle();
    if (expect_q.size() > LATENCY + 2) begin
      errors++;
      $error("tb: %0d slots never came out", expect_q.size());
    end
    $display("%s: %0d slots checked, %0d on the watched key, %0d relocations, %0d errors", test,
             checked, watch_count, relocations, errors);
    if (errors != 0 || checked == 0) $fatal(1, "FAIL order %s", test);
    $display("PASS order_%s", test);
    $finish;
  end

  function automatic logic table_op(input vq_slot_t slot);
    if (slot.kind == SLOT_EVENT) begin
      return slot.cause == CAUSE_NONE
          && slot.msg.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE, MSG_EXECUTE};
    end
    if (slot.kind == SLOT_COMMAND) begin
      return slot.cmd.op == CMD_SYMBOL_RESYNC
          || (slot.cmd.op == CMD_TABLE_READ && slot.cmd.table_id inside {TBL_ORDER, TBL_SYMBOL});
    end
    return 1'b0;
  endfunction

  // relocation steps against the stash registers of their issue cycle, and
  // the idle slots that an add placed in the stash waits for its first step,
  // placed last so that the random stimulus of the other processes keeps its
  // seeds
  always @(posedge clk) begin
    int unsigned                              slot;
    logic                      [OT_STASH-1:0] flight;
    vq_order_pkg::vq_ot_srec_t                rec;
    key_t                                     rec_key;
    logic                                     idle_slot;
    logic                                     stepped;
    if (!rst_n) begin
      step_flight   = '0;
      first_pending = '0;
    end else begin
      idle_slot = init_done && !table_op(slot_in);
      for (int j = 0; j < STASH; j++) begin
        stepped = dut.op0.kind == vq_order_pkg::OP_RELOC && int'(dut.op0.rslot) == j;
        if (!dut.u_stash.rec_q[j].entry.valid) begin
          first_pending[j] = 1'b0;
        end else if (first_pending[j] && stepped) begin
          first_pending[j] = 1'b0;
          if (first_wait[j] > first_wait_worst) first_wait_worst = first_wait[j];
        end else if (first_pending[j] && idle_slot) begin
          first_wait[j]++;
          if (first_wait[j] == 2 * STASH + 1) begin
            errors++;
            $error("stash entry %0d waited past %0d idle slots for its first step at cycle %0d", j,
                   2 * STASH, cycle);
          end
        end
      end
      if (dut.wrec_q7.kind == vq_order_pkg::OP_ADD && dut.wrec_q7.stash_we) begin
        first_pending[dut.wrec_q7.stash_slot] = 1'b1;
        first_wait[dut.wrec_q7.stash_slot] = 0;
      end

      flight = step_flight;
      if (dut.wrec_q7.kind == vq_order_pkg::OP_RELOC) step_flight[dut.wrec_q7.rslot] = 1'b0;
      if (dut.op0.kind == vq_order_pkg::OP_RELOC) begin
        steps_issued++;
        slot = int'(dut.op0.rslot);
        rec = slot < STASH ? dut.u_stash.rec_q[slot] : '0;
        rec_key = vq_order_pkg::entry_key(rec.entry);
        if (!rec.entry.valid || flight[slot] || rec_key != dut.op0.key) begin
          errors++;
          $error(
              "relocation step at cycle %0d for stash entry %0d: valid %0b, in flight %0b, key %h, step key %h",
              cycle, slot, rec.entry.valid, flight[slot], rec_key, dut.op0.key);
        end
        step_flight[slot] = 1'b1;
      end
    end
  end

endmodule
