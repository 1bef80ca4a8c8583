`include "vq_assert.svh"

module vq_order_table
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_ot_pkg::*;
(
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

  localparam int unsigned SCRUB_COUNT_W = OT_BUCKET_W + 1;

  // configuration is not used by the table
  logic unused_cfg;
  assign unused_cfg = (^cfg_pending_i) ^ cfg_load_i;

  // table state
  vq_ot_entry_t  [   OT_STASH-1:0]                stash_q;
  logic          [   OT_STASH-1:0]                stash_live_q;
  logic          [   OT_STASH-1:0][OT_KICK_W-1:0] stash_kicks_q;
  logic          [   OT_STASH-1:0]                busy_q;
  logic          [    SYMBOLS-1:0][    GEN_W-1:0] generation_q;
  logic          [  OT_SLOT_W-1:0]                victim_q;

  // decide stage results used ahead of it
  logic          [    OT_WAYS-1:0]                way_we;
  vq_ot_bucket_t [    OT_WAYS-1:0]                way_data;
  logic                                           stash_we;
  logic          [ OT_STASH_W-1:0]                stash_index;
  vq_ot_entry_t                                   stash_entry;
  logic                                           stash_live;
  logic          [  OT_KICK_W-1:0]                stash_kicks;
  logic                                           settled;
  logic                                           kicked;
  logic                                           freed;
  logic                                           resync;
  logic                                           relocate_done;
  logic                                           scrub_done;
  vq_cause_e                                      cause;
  vq_ot_info_t                                    ot_info;
  vq_book_op_t                                    book_op;
  vq_book_op_t                                    second_op;
  logic          [ TBL_DATA_W-1:0]                resp_data;

  // reset sweep
  logic                                           init_active_q;
  logic          [OT_BUCKET_W-1:0]                init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_addr_q   <= '0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == OT_BUCKETS - 1) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // slot decode
  vq_ot_op_t request;

  always_comb begin
    request = '0;
    if ((slot_i.kind == SLOT_EVENT) && (slot_i.cause == CAUSE_NONE)) begin
      request.key = {slot_i.msg.session[SESSION_W-1:0], slot_i.msg.order_id};
      unique case (slot_i.msg.msg_type)
        MSG_ADD:     request.kind = OT_ADD;
        MSG_CANCEL:  request.kind = OT_CANCEL;
        MSG_PARTIAL: request.kind = OT_PARTIAL;
        MSG_REPLACE: request.kind = OT_REPLACE;
        MSG_EXECUTE: request.kind = OT_EXECUTE;
        default:     request.kind = OT_NONE;
      endcase
    end else if (slot_i.kind == SLOT_COMMAND) begin
      if ((slot_i.cmd.op == CMD_SYMBOL_RESYNC) && (slot_i.cmd.index < SYMBOLS)) begin
        request.kind = OT_RESYNC;
      end else if (slot_i.cmd.op == CMD_TABLE_READ) begin
        if ((slot_i.cmd.table_id == TBL_ORDER) && (32'(slot_i.cmd.data[39:32]) < SESSIONS)) begin
          request.kind = OT_READ_ORDER;
          request.key  = {slot_i.cmd.data[32+:SESSION_W], slot_i.cmd.data[31:0]};
        end else if ((slot_i.cmd.table_id == TBL_SYMBOL) && (slot_i.cmd.index < SYMBOLS)) begin
          request.kind = OT_READ_SYMBOL;
        end
      end
    end
  end

  // background steps take idle slots: relocation first, else one scrub step
  logic      [   OT_STASH-1:0] candidate;
  logic      [ OT_STASH_W-1:0] candidate_index;
  logic                        idle;
  vq_ot_op_t                   issue;
  logic      [OT_BUCKET_W-1:0] scrub_ptr_q;

  always_comb begin
    for (int j = 0; j < OT_STASH; j++) begin
      candidate[j] = stash_live_q[j] && !busy_q[j] && (32'(stash_kicks_q[j]) < OT_KICK_LIMIT);
    end
    candidate_index = '0;
    for (int j = OT_STASH - 1; j >= 0; j--) begin
      if (candidate[j]) begin
        candidate_index = OT_STASH_W'(j);
      end
    end
  end

  assign idle = init_done_o && (slot_i.kind != SLOT_COMMAND) && (request.kind == OT_NONE);

  always_comb begin
    issue = '0;
    if (init_done_o) begin
      issue = request;
    end
    if (idle) begin
      if (|candidate) begin
        issue.kind        = OT_RELOCATE;
        issue.key         = stash_q[candidate_index].key;
        issue.stash_index = candidate_index;
      end else begin
        issue.kind         = OT_SCRUB;
        issue.scrub_bucket = scrub_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_ptr_q <= '0;
    end else if (issue.kind == OT_SCRUB) begin
      scrub_ptr_q <= scrub_ptr_q + 1'b1;
    end
  end

  // stages 1 to 3: hash
  vq_slot_t  p1_slot_q;
  vq_slot_t  p2_slot_q;
  vq_slot_t  p3_slot_q;
  vq_slot_t  p4_slot_q;
  vq_slot_t  p5_slot_q;
  vq_slot_t  p6_slot_q;
  vq_ot_op_t p1_op_q;
  vq_ot_op_t p2_op_q;
  vq_ot_op_t p3_op_q;
  vq_ot_op_t p4_op_q;
  vq_ot_op_t p5_op_q;
  vq_ot_op_t p6_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_slot_q <= '0;
      p2_slot_q <= '0;
      p3_slot_q <= '0;
      p4_slot_q <= '0;
      p5_slot_q <= '0;
      p6_slot_q <= '0;
      p1_op_q   <= '0;
      p2_op_q   <= '0;
      p3_op_q   <= '0;
      p4_op_q   <= '0;
      p5_op_q   <= '0;
      p6_op_q   <= '0;
    end else begin
      p1_slot_q <= slot_i;
      p2_slot_q <= p1_slot_q;
      p3_slot_q <= p2_slot_q;
      p4_slot_q <= p3_slot_q;
      p5_slot_q <= p4_slot_q;
      p6_slot_q <= p5_slot_q;
      p1_op_q   <= issue;
      p2_op_q   <= p1_op_q;
      p3_op_q   <= p2_op_q;
      p4_op_q   <= p3_op_q;
      p5_op_q   <= p4_op_q;
      p6_op_q   <= p5_op_q;
    end
  end

  // relocations in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (relocate_done) begin
        busy_q[p6_op_q.stash_index] <= 1'b0;
      end
      if (issue.kind == OT_RELOCATE) begin
        busy_q[issue.stash_index] <= 1'b1;
      end
    end
  end

  logic [31:0] p1_hash_key;

  assign p1_hash_key = ot_hash_key(p1_op_q.key);

  vq_ot_addr_t [OT_WAYS-1:0] p4_bucket;

  vq_ot_hash u_hash (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .key_i   (p1_hash_key),
      .bucket_o(p4_bucket)
  );

  // stage 4: way reads and stash compare
  vq_ot_addr_t [ OT_WAYS-1:0] p4_addr;
  logic                       p4_read;
  logic        [OT_STASH-1:0] p4_match;

  always_comb begin
    for (int w = 0; w < OT_WAYS; w++) begin
      p4_addr[w] = (p4_op_q.kind == OT_SCRUB) ? p4_op_q.scrub_bucket : p4_bucket[w];
    end
    for (int j = 0; j < OT_STASH; j++) begin
      p4_match[j] = stash_q[j].valid && (stash_q[j].key == p4_op_q.key);
    end
  end

  assign p4_read = (p4_op_q.kind != OT_NONE) && (p4_op_q.kind != OT_RESYNC) &&
      (p4_op_q.kind != OT_READ_SYMBOL);

  // A stash entry written by the decide stage in this cycle is compared again, so the
  // match vector stays exact up to the decide stage.
  function automatic logic [OT_STASH-1:0] match_update(input logic [OT_STASH-1:0] match,
                                                       input vq_ot_key_t key);
    logic [OT_STASH-1:0] result;
    result = match;
    if (stash_we) begin
      result[stash_index] = stash_entry.valid && (stash_entry.key == key);
    end
    return result;
  endfunction

  vq_ot_addr_t [ OT_WAYS-1:0] p5_addr_q;
  vq_ot_addr_t [ OT_WAYS-1:0] p6_addr_q;
  logic        [OT_STASH-1:0] p5_match_q;
  logic        [OT_STASH-1:0] p6_match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_addr_q  <= '0;
      p6_addr_q  <= '0;
      p5_match_q <= '0;
      p6_match_q <= '0;
    end else begin
      p5_addr_q  <= p4_addr;
      p6_addr_q  <= p5_addr_q;
      p5_match_q <= match_update(p4_match, p4_op_q.key);
      p6_match_q <= match_update(p5_match_q, p5_op_q.key);
    end
  end

  // way RAMs
  vq_ot_bucket_t [OT_WAYS-1:0] ram_rdata;

  for (genvar w = 0; w < OT_WAYS; w++) begin : g_way
    logic          we;
    vq_ot_addr_t   waddr;
    vq_ot_bucket_t wdata;

    assign we    = init_active_q || way_we[w];
    assign waddr = init_active_q ? init_addr_q : p6_addr_q[w];
    assign wdata = init_active_q ? '0 : way_data[w];

    vq_ram_1r1w #(
        .WIDTH       (OT_BUCKET_BITS),
        .DEPTH       (OT_BUCKETS),
        .READ_LATENCY(OT_READ_LATENCY)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (p4_read),
        .raddr_i(p4_addr[w]),
        .rdata_o(ram_rdata[w])
    );
  end

  // Writes of the last OT_READ_LATENCY cycles are missing from the RAM data that reaches
  // the decide stage, so they are kept per way and override it, newest first.
  vq_ot_write_t  [OT_WAYS-1:0][OT_READ_LATENCY-1:0] history_q;
  vq_ot_bucket_t [OT_WAYS-1:0]                      merged;

  always_comb begin
    for (int w = 0; w < OT_WAYS; w++) begin
      merged[w] = ram_rdata[w];
      for (int h = OT_READ_LATENCY - 1; h >= 0; h--) begin
        if (history_q[w][h].valid && (history_q[w][h].addr == p6_addr_q[w])) begin
          merged[w] = history_q[w][h].data;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      for (int w = 0; w < OT_WAYS; w++) begin
        for (int h = OT_READ_LATENCY - 1; h > 0; h--) begin
          history_q[w][h] <= history_q[w][h-1];
        end
        history_q[w][0] <= '{valid: way_we[w], addr: p6_addr_q[w], data: way_data[w]};
      end
    end
  end

  // stage 6: decide and write
  vq_ot_decide u_decide (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (p6_op_q),
      .msg_i        (p6_slot_q.msg),
      .cmd_symbol_i (p6_slot_q.cmd.index[SYMBOL_W-1:0]),
      .bucket_i     (merged),
      .stash_i      (stash_q),
      .stash_live_i (stash_live_q),
      .stash_kicks_i(stash_kicks_q),
      .match_i      (p6_match_q),
      .generation_i (generation_q),
      .victim_i     (victim_q),
      .way_we_o     (way_we),
      .way_data_o   (way_data),
      .stash_we_o   (stash_we),
      .stash_index_o(stash_index),
      .stash_entry_o(stash_entry),
      .stash_live_o (stash_live),
      .stash_kicks_o(stash_kicks),
      .cause_o      (cause),
      .ot_o         (ot_info),
      .book_op_o    (book_op),
      .second_o     (second_op),
      .resp_data_o  (resp_data),
      .settled_o    (settled),
      .kicked_o     (kicked),
      .freed_o      (freed)
  );

  assign resync = p6_op_q.kind == OT_RESYNC;
  assign relocate_done = p6_op_q.kind == OT_RELOCATE;
  assign scrub_done = p6_op_q.kind == OT_SCRUB;

  // stash
  logic [SYMBOL_W-1:0] resync_symbol;

  assign resync_symbol = p6_slot_q.cmd.index[SYMBOL_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < OT_STASH; j++) begin
        stash_q[j] <= '0;
      end
      stash_live_q  <= '0;
      stash_kicks_q <= '0;
    end else begin
      if (resync) begin
        for (int j = 0; j < OT_STASH; j++) begin
          if (stash_q[j].symbol == resync_symbol) begin
            stash_live_q[j] <= 1'b0;
          end
        end
      end
      if (freed) begin
        stash_kicks_q <= '0;
      end
      if (stash_we) begin
        stash_q[stash_index]       <= stash_entry;
        stash_live_q[stash_index]  <= stash_live;
        stash_kicks_q[stash_index] <= stash_kicks;
      end
    end
  end

  // generations and victim rotation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
      victim_q     <= '0;
    end else begin
      if (resync) begin
        generation_q[resync_symbol] <= generation_q[resync_symbol] + 1'b1;
      end
      if (kicked) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

  // scrubber pass after a resync
  logic [SCRUB_COUNT_W-1:0] scrub_count_q;
  logic                     resync_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_count_q  <= '0;
      resync_ready_q <= 1'b1;
    end else if (resync) begin
      scrub_count_q  <= '0;
      resync_ready_q <= 1'b0;
    end else if (scrub_done && !resync_ready_q) begin
      scrub_count_q <= scrub_count_q + 1'b1;
      if (32'(scrub_count_q) == OT_BUCKETS - 1) begin
        resync_ready_q <= 1'b1;
      end
    end
  end

  assign resync_ready_o = resync_ready_q;

  // stage 7: output
  vq_book_op_t  second_q;
  vq_slot_t     slot_d;
  vq_tbl_resp_t resp_d;
  logic         event_op;

  assign event_op = (p6_op_q.kind == OT_ADD) || (p6_op_q.kind == OT_CANCEL) ||
      (p6_op_q.kind == OT_PARTIAL) || (p6_op_q.kind == OT_REPLACE) ||
      (p6_op_q.kind == OT_EXECUTE);

  always_comb begin
    slot_d = p6_slot_q;
    if (event_op) begin
      slot_d.cause = cause;
      slot_d.ot    = ot_info;
      slot_d.op    = book_op;
    end
    if (second_q.kind != BOOK_NONE) begin
      slot_d.op = second_q;
    end
    resp_d.valid = (p6_slot_q.kind == SLOT_COMMAND) && (p6_slot_q.cmd.op == CMD_TABLE_READ) &&
        ((p6_slot_q.cmd.table_id == TBL_ORDER) || (p6_slot_q.cmd.table_id == TBL_SYMBOL));
    resp_d.data = resp_d.valid ? resp_data : '0;
  end

  logic stash_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_o       <= '0;
      tbl_resp_o   <= '0;
      second_q     <= '0;
      relocation_o <= 1'b0;
      stash_full_q <= 1'b0;
    end else begin
      slot_o       <= slot_d;
      tbl_resp_o   <= resp_d;
      second_q     <= (event_op && (cause == CAUSE_NONE)) ? second_op : '0;
      relocation_o <= settled;
      stash_full_q <= &stash_live_q;
    end
  end

  assign stash_full_o = (&stash_live_q) && !stash_full_q;

  logic [OT_STASH-1:0] stash_valid;

  always_comb begin
    for (int j = 0; j < OT_STASH; j++) begin
      stash_valid[j] = stash_q[j].valid;
    end
  end

  // interface rules
  `VQ_ASSERT_NEVER(a_ot_event_in_sweep, clk_i, rst_ni,
                   init_active_q && (slot_i.kind == SLOT_EVENT) && (request.kind != OT_NONE))
  `VQ_ASSERT(a_ot_second_in_empty, clk_i, rst_ni,
             (second_q.kind != BOOK_NONE) |-> (p6_slot_q.kind == SLOT_EMPTY))
  `VQ_ASSERT(a_ot_resync_ready, clk_i, rst_ni, resync |-> resync_ready_q)
  `VQ_ASSERT(a_ot_relocate_busy, clk_i, rst_ni, relocate_done |-> busy_q[p6_op_q.stash_index])
  `VQ_ASSERT(a_ot_live_valid, clk_i, rst_ni, (stash_live_q & ~stash_valid) == '0)
  `VQ_ASSERT_KNOWN(a_ot_way_we_known, clk_i, rst_ni, way_we)
  `VQ_ASSERT_KNOWN(a_ot_slot_kind_known, clk_i, rst_ni, slot_o.kind)
  `VQ_COVER(c_ot_stash_full, clk_i, rst_ni, stash_full_o)
  `VQ_COVER(c_ot_kick, clk_i, rst_ni, kicked)
  `VQ_COVER(c_ot_settle, clk_i, rst_ni, settled)

endmodule
