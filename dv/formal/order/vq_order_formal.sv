module vq_order_formal
  import vq_cfg_pkg::*;
  import vq_pkg::*;
#(
    parameter  int unsigned KEYS   = 8,
    // a fixed start after the sweep: adds of keys FILL - 1 down to 0, which
    // puts the watched key 0 into a full stash, then empty slots up to slot
    // PREFIX
    parameter  int unsigned FILL   = 0,
    parameter  int unsigned PREFIX = 0,
    localparam int unsigned SEL_W  = $clog2(KEYS)
) (
    input logic             clk_i,
    input logic             event_i,
    input logic [      2:0] type_i,
    input logic [SEL_W-1:0] key_sel_i,
    input logic [      1:0] qty_i,
    input logic             side_i
);

  localparam int unsigned KEY_W = SESSION_W + 32;

  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  assign rst_n = reset_count_q != 2'd0;

  // Six keys share both candidate buckets (bucket 0 of each way), one
  // shares way 0's and one way 1's, so the stash fills and relocation has
  // both somewhere to go and entries to displace. Fixed keys keep the hash
  // multipliers out of the solver. Key 0, of the six, is watched.
  localparam logic [KEYS-1:0][KEY_W-1:0] KEY_SET = {
    KEY_W'(6), KEY_W'(5), KEY_W'(20), KEY_W'(18), KEY_W'(12), KEY_W'(10), KEY_W'(4), KEY_W'(2)
  };

  // events only, and the empty slot the merge leaves behind a replace
  logic     init_done;
  logic     replace_q;
  vq_slot_t slot_in;
  vq_slot_t slot_out;
  logic     send;

  assign send = event_i && init_done && !replace_q;

  always_comb begin
    slot_in = '0;
    if (send) begin
      slot_in.kind = SLOT_EVENT;
      slot_in.msg.msg_type = vq_msg_type_e'({1'b0, type_i});
      slot_in.msg.side = vq_side_e'(side_i);
      slot_in.msg.session = 8'(KEY_SET[key_sel_i][KEY_W-1:32]);
      slot_in.msg.order_id = KEY_SET[key_sel_i][31:0];
      slot_in.msg.qty = 32'(qty_i);
    end
  end

  logic [3:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      replace_q <= 1'b0;
      sent_q <= '0;
    end else begin
      replace_q <= send && slot_in.msg.msg_type == MSG_REPLACE;
      if (init_done && sent_q != 4'hF) begin
        sent_q <= sent_q + 4'd1;
      end
    end
  end

  vq_cfg_t      cfg;
  vq_tbl_resp_t resp;
  logic         stash_full;
  logic         relocation;
  logic         resync_ready;
  logic         checked;
  logic         ok;

  assign cfg = '0;

  vq_order_table u_table (
      .clk_i         (clk_i),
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

  // the watched key's results, its one place in the table and its quantity
  vq_order_pkg::vq_ot_buckets_t watch_bucket;
  vq_order_pkg::vq_ot_rows_t    watch_rows;

  for (genvar way = 0; way < OT_WAYS; way++) begin : g_watch_row
    assign watch_rows[way] = u_table.u_ways.g_way[way].u_ram.g_flops.mem_q[watch_bucket[way]];
  end

  vq_order_check #(
      .PROBE_ALL(1'b0)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .init_done_i(init_done),
      .key_i      (KEY_SET[0]),
      .slot_in_i  (slot_in),
      .slot_out_i (slot_out),
      .bucket_o   (watch_bucket),
      .rows_i     (watch_rows),
      .stash_i    (u_table.u_stash.rec_q),
      .checked_o  (checked),
      .ok_o       (ok)
  );

  // wait and step bounds of relocation, with the stash of two entries
  vq_order_reloc_check u_reloc_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .idle_i     (init_done && u_table.slot_idle),
      .step_i     (u_table.reloc_issue),
      .step_slot_i(u_table.reloc_slot),
      .stash_i    (u_table.u_stash.rec_q),
      .parked_i   (u_table.u_stash.parked_q),
      .write_i    (u_table.wrec_q7)
  );

  // the validator passes only known types with a quantity
  am_type :
  assume property (@(posedge clk_i) type_i >= 3'd1 && type_i <= 3'd5);
  am_qty :
  assume property (@(posedge clk_i) qty_i != 2'd0);
  am_key_sel :
  assume property (@(posedge clk_i) 32'(key_sel_i) < KEYS);
  // an optional fixed start that fills the table
  am_fill :
  assume property (@(posedge clk_i) !(rst_n && init_done && 32'(sent_q) < FILL)
                                    || (event_i && type_i == 3'd1
                                        && 32'(key_sel_i) == FILL - 1 - 32'(sent_q)));
  am_wait :
  assume property (@(posedge clk_i) !(rst_n && init_done && 32'(sent_q) >= FILL
                                      && 32'(sent_q) < PREFIX) || !event_i);

  // the watched key's results, through the stash and relocation
  cp_checked_accept :
  cover property (@(posedge clk_i) checked && slot_out.cause == CAUSE_NONE
                                   && slot_out.msg.msg_type == MSG_PARTIAL);
  cp_checked_with_stash :
  cover property (@(posedge clk_i) checked && slot_out.ot.found && !u_table.u_stash.empty_o);
  cp_stash_full :
  cover property (@(posedge clk_i) stash_full);
  cp_relocation :
  cover property (@(posedge clk_i) relocation);
  cp_event_behind_relocation :
  cover property (@(posedge clk_i) u_table.u_decide.cover_reloc_ahead);
  cp_event_finds_displaced :
  cover property (@(posedge clk_i) u_table.u_decide.cover_victim_moved);
  // the longest wait that the stash of two allows without a scrub pass, and
  // a relocation with a second step, which only the filled start reaches
  cp_step_after_two_waits :
  cover property (@(posedge clk_i) u_table.reloc_issue
                                   && u_reloc_check.wait_q[u_table.reloc_slot] == 2);
  if (FILL != 0) begin : g_filled
    cp_second_step :
    cover property (@(posedge clk_i) u_reloc_check.steps_q[0] == 2
                                     || u_reloc_check.steps_q[1] == 2);
  end
  cp_watched_relocated :
  cover property (@(posedge clk_i) u_table.wrec_q7.kind == vq_order_pkg::OP_RELOC
                                   && u_table.wrec_q7.moved && u_table.wrec_q7.key == KEY_SET[0]);

endmodule
