`include "vq_assert.svh"

module vq_sequencer
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_seq_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vq_cfg_t      cfg_pending_i,
    input  logic         cfg_load_i,
    input  vq_slot_t     slot_i,
    output vq_slot_t     slot_o,
    output vq_tbl_resp_t tbl_resp_o,
    output logic         init_done_o,
    input  logic         commit_pending_i,
    output logic         gap_o,
    output logic         accepted_any_o
);

  // pane stage and active configuration
  logic [         31:0] skew_ns;
  logic                 version;
  logic                 pane_accepted;
  logic [   PANE_W-1:0] pane;
  logic [   STEP_W-1:0] pane_step;
  logic [   TIME_W-1:0] stream_time;
  logic                 epoch;
  logic                 restart_all;
  logic                 restart_sketch;

  // map sweep after reset
  logic                 sweep_q;
  logic [SESSION_W-1:0] sweep_index_q;
  logic                 init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b1;
      sweep_index_q <= '0;
      init_done_q   <= 1'b0;
    end else if (sweep_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (32'(sweep_index_q) == SESSIONS - 1) begin
        sweep_q     <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // stage 0: the slot is registered, and so is the pending allowance
  vq_slot_t        s1_q;
  logic     [31:0] pending_skew_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q           <= '0;
      pending_skew_q <= '0;
    end else begin
      s1_q           <= slot_i;
      pending_skew_q <= cfg_pending_i.skew_ns;
    end
  end

  // slot classes
  function automatic logic sequenced(input vq_slot_kind_e kind, input vq_cause_e cause);
    return kind == SLOT_EVENT && cause != CAUSE_CRC && cause != CAUSE_SESSION_RANGE;
  endfunction

  function automatic logic command(input vq_slot_kind_e kind, input vq_cmd_op_e cmd_op,
                                   input vq_cmd_op_e op);
    return kind == SLOT_COMMAND && cmd_op == op;
  endfunction

  // session number of a slot, from the message or the command index
  function automatic logic [SESSION_W-1:0] session_of(input vq_slot_kind_e kind,
                                                      input logic [SESSION_W-1:0] session,
                                                      input logic [SESSION_W-1:0] index);
    return kind == SLOT_EVENT ? session : index;
  endfunction

  // stage 1: session record read
  vq_sess_rec_t [ SESSIONS-1:0] records_q;
  vq_sess_rec_t                 record_d;
  logic                         record_write;
  logic         [SESSION_W-1:0] s2_session;
  vq_sess_rec_t                 s1_record;
  logic         [SESSION_W-1:0] s1_session;

  assign s1_session = session_of(
      s1_q.kind, s1_q.msg.session[SESSION_W-1:0], s1_q.cmd.index[SESSION_W-1:0]
  );

  // the record that stage 2 writes in this cycle is the one stage 1 must see
  always_comb begin
    s1_record = records_q[s1_session];
    if (record_write && s2_session == s1_session) begin
      s1_record = record_d;
    end
  end

  // skew limits as low halves under the active allowance and under the
  // pending one, in case a load comes before the check, and the high half
  // with and without a carry. Each low half is added as two 16-bit quarters,
  // the upper one for both carries, because one 32-bit add missed the clock.
  vq_slot_t             s2_q;
  vq_split_sum_t        s2_low_active_q;
  vq_split_sum_t        s2_low_pending_q;
  logic          [32:0] s2_high_q;
  logic          [32:0] s2_high_carry_q;
  logic                 s2_version_q;
  logic          [31:0] s2_next_seq_q;
  vq_sess_rec_t         s2_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q             <= '0;
      s2_low_active_q  <= '0;
      s2_low_pending_q <= '0;
      s2_high_q        <= '0;
      s2_high_carry_q  <= '0;
      s2_version_q     <= 1'b0;
      s2_next_seq_q    <= '0;
      s2_record_q      <= '0;
    end else begin
      s2_q             <= s1_q;
      s2_low_active_q  <= split_add(s1_q.stream_time[31:0], skew_ns);
      s2_low_pending_q <= split_add(s1_q.stream_time[31:0], pending_skew_q);
      s2_high_q        <= {1'b0, s1_q.stream_time[63:32]};
      s2_high_carry_q  <= {1'b0, s1_q.stream_time[63:32]} + 33'd1;
      s2_version_q     <= version;
      s2_next_seq_q    <= s1_q.msg.seq + 32'd1;
      s2_record_q      <= s1_record;
    end
  end

  // stage 2: sequence rules
  logic              s2_heartbeat;
  logic              s2_sequenced;
  logic              s2_resync;
  vq_resync_t        s2_resync_data;
  logic              s2_gap;
  vq_cause_e         s2_cause;
  logic       [31:0] s2_expected_next;

  assign s2_session = session_of(
      s2_q.kind, s2_q.msg.session[SESSION_W-1:0], s2_q.cmd.index[SESSION_W-1:0]
  );
  assign s2_heartbeat = s2_q.msg.msg_type == MSG_HEARTBEAT;
  assign s2_sequenced = sequenced(s2_q.kind, s2_q.cause);
  assign s2_resync = command(
      s2_q.kind, s2_q.cmd.op, CMD_SESSION_RESYNC
  ) && s2_q.cmd.index < SESSIONS;
  assign s2_resync_data = vq_resync_t'(s2_q.cmd.data[RESYNC_W-1:0]);
  assign s2_expected_next = s2_heartbeat ? s2_q.msg.seq : s2_next_seq_q;

  always_comb begin
    record_d = s2_record_q;
    record_write = 1'b0;
    s2_gap = 1'b0;
    s2_cause = s2_q.cause;
    if (s2_sequenced) begin
      if (s2_record_q.state == SESS_UNSYNC && s2_q.msg.retrans) begin
        // an old number must never synchronize the session
        s2_cause = CAUSE_REPLAY;
      end else if (s2_record_q.state == SESS_UNSYNC) begin
        record_d.state = SESS_IN_SEQ;
        record_d.expected = s2_expected_next;
        record_write = 1'b1;
      end else if (s2_q.msg.seq == s2_record_q.expected) begin
        record_d.expected = s2_expected_next;
        record_write = 1'b1;
      end else if (s2_q.msg.seq > s2_record_q.expected) begin
        s2_gap = 1'b1;
        record_d.state = SESS_GAP;
        record_d.expected = s2_expected_next;
        record_write = 1'b1;
      end else begin
        s2_cause = s2_q.msg.retrans ? CAUSE_REPLAY : CAUSE_DUPLICATE;
      end
    end else if (s2_resync && s2_resync_data.start) begin
      record_d.state = SESS_IN_SEQ;
      record_d.expected = s2_resync_data.number;
      record_write = 1'b1;
    end else if (s2_resync) begin
      record_d.state = SESS_UNSYNC;
      record_d.expected = '0;
      record_write = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < SESSIONS; i++) begin
        records_q[i] <= '{state: SESS_UNSYNC, expected: '0};
      end
    end else if (record_write) begin
      records_q[s2_session] <= record_d;
    end
  end

  // skew checks, both allowances
  logic s2_late_active;
  logic s2_late_pending;

  // timestamp above the limit, compared by halves
  function automatic logic above(input logic [TIME_W-1:0] stamp, input logic [32:0] low,
                                 input logic [32:0] high, input logic [32:0] high_carry);
    logic [32:0] limit_high;
    limit_high = low[32] ? high_carry : high;
    return 33'(stamp[63:32]) > limit_high
        || (33'(stamp[63:32]) == limit_high && stamp[31:0] > low[31:0]);
  endfunction

  assign s2_late_active = above(
      s2_q.msg.timestamp, split_join(s2_low_active_q), s2_high_q, s2_high_carry_q
  );
  assign s2_late_pending = above(
      s2_q.msg.timestamp, split_join(s2_low_pending_q), s2_high_q, s2_high_carry_q
  );

  // session-symbol map, read in stage 2 and written in stage 3
  logic                 map_we;
  logic [SESSION_W-1:0] map_waddr;
  logic [  SYMBOLS-1:0] map_wdata;
  logic [  SYMBOLS-1:0] map_rdata;

  vq_ram_1r1w #(
      .WIDTH       (SYMBOLS),
      .DEPTH       (SESSIONS),
      .READ_LATENCY(1)
  ) u_map (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (map_we),
      .waddr_i(map_waddr),
      .wdata_i(map_wdata),
      .re_i   (s2_sequenced || s2_resync),
      .raddr_i(s2_session),
      .rdata_o(map_rdata)
  );

  vq_slot_t     s3_q;
  logic         s3_gap_q;
  logic         s3_gap_open_q;
  logic         s3_late_active_q;
  logic         s3_late_pending_q;
  logic         s3_version_q;
  vq_sess_rec_t s3_record_q;
  logic         s3_resync_q;
  logic         s3_resync_in_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q               <= '0;
      s3_gap_q           <= 1'b0;
      s3_gap_open_q      <= 1'b0;
      s3_late_active_q   <= 1'b0;
      s3_late_pending_q  <= 1'b0;
      s3_version_q       <= 1'b0;
      s3_record_q        <= '0;
      s3_resync_q        <= 1'b0;
      s3_resync_in_seq_q <= 1'b0;
    end else begin
      s3_q               <= s2_q;
      s3_q.cause         <= s2_cause;
      s3_gap_q           <= s2_gap;
      s3_gap_open_q      <= s2_sequenced && record_d.state == SESS_GAP;
      s3_late_active_q   <= s2_late_active;
      s3_late_pending_q  <= s2_late_pending;
      s3_version_q       <= s2_version_q;
      s3_record_q        <= s2_record_q;
      s3_resync_q        <= s2_resync;
      s3_resync_in_seq_q <= s2_resync && s2_record_q.state == SESS_IN_SEQ;
    end
  end

  // stage 3: time skew, then everything that passes checks 1 to 10
  vq_cause_e                 s3_cause;
  logic                      s3_late;
  logic                      s3_accepted;
  logic                      s3_heartbeat;
  logic                      s3_symbol_ok;
  logic      [ SYMBOL_W-1:0] s3_symbol;
  logic                      s3_marks;
  logic      [SESSION_W-1:0] s3_session;

  assign s3_late = (s3_version_q != version) ? s3_late_pending_q : s3_late_active_q;
  assign s3_cause = (s3_q.cause == CAUSE_NONE && s3_late) ? CAUSE_TIME_SKEW : s3_q.cause;
  assign s3_accepted = s3_q.kind == SLOT_EVENT && s3_cause == CAUSE_NONE;
  assign s3_heartbeat = s3_q.msg.msg_type == MSG_HEARTBEAT;
  assign s3_symbol_ok = 32'(s3_q.msg.symbol) < SYMBOLS;
  assign s3_symbol = s3_q.msg.symbol[SYMBOL_W-1:0];
  assign s3_marks = s3_accepted && !s3_heartbeat;
  assign s3_session = session_of(
      s3_q.kind, s3_q.msg.session[SESSION_W-1:0], s3_q.cmd.index[SESSION_W-1:0]
  );

  // record that a start resync in stage 3 has just written
  vq_resync_t   s3_resync_data;
  vq_sess_rec_t s3_start_record;

  assign s3_resync_data  = vq_resync_t'(s3_q.cmd.data[RESYNC_W-1:0]);
  assign s3_start_record = '{state: SESS_IN_SEQ, expected: s3_resync_data.number};

  // the row written in the cycle before is not yet in the ram's answer
  logic                 last_we_q;
  logic [SESSION_W-1:0] last_session_q;
  logic [  SYMBOLS-1:0] last_row_q;
  logic [  SYMBOLS-1:0] row;
  logic [  SYMBOLS-1:0] row_d;
  logic                 row_write;

  always_comb begin
    row = (last_we_q && last_session_q == s3_session) ? last_row_q : map_rdata;
    row_d = row;
    row_write = 1'b0;
    if (s3_marks) begin
      row_d[s3_symbol] = 1'b1;
      row_write = 1'b1;
    end else if (s3_resync_q) begin
      row_d = '0;
      row_write = 1'b1;
    end
  end

  always_comb begin
    map_we = row_write;
    map_waddr = s3_session;
    map_wdata = row_d;
    if (sweep_q) begin
      map_we = 1'b1;
      map_waddr = sweep_index_q;
      map_wdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_we_q      <= 1'b0;
      last_session_q <= '0;
      last_row_q     <= '0;
    end else begin
      last_we_q      <= row_write;
      last_session_q <= s3_session;
      last_row_q     <= row_d;
    end
  end

  // quarantine vector
  logic [ SYMBOLS-1:0] quarantine_q;
  logic [ SYMBOLS-1:0] quarantine_d;
  logic                symbol_resync;
  logic                symbol_index_ok;
  logic [SYMBOL_W-1:0] symbol_index;

  assign symbol_index_ok = s3_q.cmd.index < SYMBOLS;
  assign symbol_index = s3_q.cmd.index[SYMBOL_W-1:0];
  assign symbol_resync = command(s3_q.kind, s3_q.cmd.op, CMD_SYMBOL_RESYNC) && symbol_index_ok;

  always_comb begin
    quarantine_d = quarantine_q;
    if (s3_gap_q) begin
      quarantine_d = quarantine_d | row_d;
    end

    // a message lost just before the resync would otherwise never show as a gap
    if (s3_resync_in_seq_q) begin
      quarantine_d = quarantine_d | row;
    end
    if (s3_marks && s3_gap_open_q) begin
      quarantine_d[s3_symbol] = 1'b1;
    end
    if (symbol_resync) begin
      quarantine_d[symbol_index] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarantine_q <= '0;
    end else begin
      quarantine_q <= quarantine_d;
    end
  end

  vq_seq_pane u_pane (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_pending_i   (cfg_pending_i),
      .cfg_load_i      (cfg_load_i),
      .commit_pending_i(commit_pending_i),
      .skew_ns_o       (skew_ns),
      .version_o       (version),
      .early_time_i    (s2_q.msg.timestamp),
      .earlier_time_i  (s1_q.msg.timestamp),
      .accepted_i      (pane_accepted),
      .pane_o          (pane),
      .pane_step_o     (pane_step),
      .stream_time_o   (stream_time),
      .epoch_o         (epoch),
      .restart_all_o   (restart_all),
      .restart_sketch_o(restart_sketch),
      .accepted_any_o  (accepted_any_o)
  );

  assign pane_accepted = s3_accepted;

  // table reads: session records and the quarantine bit of the symbol table
  logic [TBL_DATA_W-1:0] read_data;
  logic                  read_valid;

  always_comb begin
    read_data  = '0;
    read_valid = 1'b0;
    if (command(s3_q.kind, s3_q.cmd.op, CMD_TABLE_READ) && s3_q.cmd.table_id == TBL_SESSION) begin
      read_valid = 1'b1;
      if (s3_q.cmd.index < SESSIONS) begin
        read_data[1:0]   = s3_record_q.state;
        read_data[63:32] = s3_record_q.expected;
      end
    end else if (command(
            s3_q.kind, s3_q.cmd.op, CMD_TABLE_READ
        ) && s3_q.cmd.table_id == TBL_SYMBOL) begin
      read_valid   = 1'b1;
      read_data[0] = symbol_index_ok && quarantine_q[symbol_index];
    end
  end

  // output
  vq_slot_t     slot_q;
  vq_tbl_resp_t resp_q;
  logic         gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      resp_q <= '0;
      gap_q  <= 1'b0;
    end else begin
      slot_q <= s3_q;
      slot_q.cause <= s3_cause;
      slot_q.pane <= pane;
      slot_q.pane_step <= pane_step;
      slot_q.stream_time <= stream_time;
      slot_q.epoch <= epoch;
      slot_q.restart_all <= restart_all;
      slot_q.restart_sketch <= restart_sketch;
      slot_q.gap <= s3_gap_q;
      slot_q.quarantined    <= s3_q.kind == SLOT_EVENT && !s3_heartbeat && s3_symbol_ok
                               && quarantine_d[s3_symbol];
      resp_q.valid <= read_valid;
      resp_q.data <= read_data;
      gap_q <= s3_gap_q;
    end
  end

  assign slot_o = slot_q;
  assign tbl_resp_o = resp_q;
  assign gap_o = gap_q;

  `VQ_ASSERT_NEVER(a_seq_slot_in_sweep, clk_i, rst_ni, sweep_q && slot_i.kind != SLOT_EMPTY)
  `VQ_ASSERT(a_seq_gap_event, clk_i, rst_ni, gap_o |-> slot_o.kind == SLOT_EVENT)
  `VQ_ASSERT(a_seq_epoch_advances, clk_i, rst_ni, slot_o.epoch |-> slot_o.pane_step != '0)
  `VQ_ASSERT(a_seq_gap_quarantines_row, clk_i, rst_ni, s3_gap_q |=> (quarantine_q & $past(row)
                                                       ) == $past(row))
  `VQ_ASSERT(a_seq_resync_quarantines_row, clk_i, rst_ni,
             s3_resync_in_seq_q |=> (quarantine_q & $past(row)) == $past(row))
  `VQ_ASSERT(a_seq_replay_never_syncs, clk_i, rst_ni,
             s2_sequenced && s2_q.msg.retrans && s2_record_q.state == SESS_UNSYNC |-> !record_write)
  `VQ_ASSERT(a_seq_resp_with_slot, clk_i, rst_ni, tbl_resp_o.valid |-> slot_o.kind == SLOT_COMMAND)
  `VQ_ASSERT(a_seq_record_state, clk_i, rst_ni, record_write |-> record_d.state != 2'd3)
  `VQ_ASSERT(a_seq_start_resync, clk_i, rst_ni,
             s3_resync_q && s3_resync_data.start |-> records_q[s3_session] == s3_start_record)
  `VQ_ASSERT(a_seq_done_sweep, clk_i, rst_ni, init_done_o == !sweep_q)
  `VQ_ASSERT_KNOWN(a_seq_out_known, clk_i, rst_ni, {slot_o.kind, gap_o, accepted_any_o})

endmodule
