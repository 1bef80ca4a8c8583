`include "vq_assert.svh"

module vq_throttle_table
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_throttle_pkg::*;
#(
    parameter  int unsigned ENTRIES = PARTICIPANTS,
    localparam int unsigned ROW_W   = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    output logic                         clear_done_o,
    // stage 1
    input  vq_thr_slot_t                 slot_i,
    // stage 5
    input  logic            [TIME_W-1:0] time_i,
    input  logic            [TIME_W-1:0] end_i,
    input  logic            [TIME_W-1:0] hold_i,
    // stage 7
    output logic                         release_all_o,
    output logic                         refresh_o,
    output logic                         caps_change_o,
    output logic            [CAPS_W-1:0] caps_o,
    input  logic                         room_i,
    output logic                         push_o,
    output vq_thr_command_t              command_o,
    // stage 8
    output logic                         raise_o,
    output logic                         release_o,
    output logic                         software_o,
    output logic                         deferred_o,
    output logic                         release_ready_o,
    output vq_tbl_resp_t                 resp_o,
    output logic                         command_done_o
);

  localparam int unsigned STAGE_MATCH_LAST = STAGE_COMPARE + FWD;
  localparam int unsigned STAGE_STATE_LAST = STAGE_DECIDE + FWD;

  localparam vq_thr_tag_t TAG_OWN = vq_thr_tag_t'(1);
  localparam vq_thr_tag_t TAG_STORED = vq_thr_tag_t'(1) << TAG_RAM;

  // A time tag of a slot d ahead, seen from this slot. Times of slots that
  // have written the ram by this slot's read are the ram's.
  function automatic vq_thr_tag_t shift_tag(input vq_thr_tag_t tag, input int unsigned distance);
    vq_thr_tag_t shifted;
    shifted = '0;
    for (int unsigned j = 0; j <= FWD; j++) begin
      if (j + distance <= FWD) begin
        shifted[j+distance] = tag[j];
      end else begin
        shifted[TAG_RAM] = shifted[TAG_RAM] | tag[j];
      end
    end
    shifted[TAG_RAM] = shifted[TAG_RAM] | tag[TAG_RAM];
    return shifted;
  endfunction

  // initialization sweep
  logic             clear_q;
  logic [ROW_W-1:0] clear_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b1;
      clear_row_q <= '0;
    end else if (clear_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (clear_row_q == ROW_W'(ENTRIES - 1)) begin
        clear_q <= 1'b0;
      end
    end
  end

  assign clear_done_o = !clear_q;

  // slots in flight
  vq_thr_slot_t                     slot_q[       STAGE_SCALE:STAGE_WRITE];
  logic                             op_q  [STAGE_WRITE+1:STAGE_MATCH_LAST];
  logic         [PARTICIPANT_W-1:0] row_q [STAGE_WRITE+1:STAGE_MATCH_LAST];
  logic                             op    [     STAGE_IN:STAGE_MATCH_LAST];
  logic         [PARTICIPANT_W-1:0] row   [     STAGE_IN:STAGE_MATCH_LAST];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = STAGE_SCALE; k <= STAGE_WRITE; k++) begin
        slot_q[k] <= '0;
      end
      for (int k = STAGE_WRITE + 1; k <= STAGE_MATCH_LAST; k++) begin
        op_q[k]  <= 1'b0;
        row_q[k] <= '0;
      end
    end else begin
      slot_q[STAGE_SCALE] <= slot_i;
      for (int k = STAGE_SCALE + 1; k <= STAGE_WRITE; k++) begin
        slot_q[k] <= slot_q[k-1];
      end
      op_q[STAGE_WRITE+1]  <= slot_q[STAGE_WRITE].op;
      row_q[STAGE_WRITE+1] <= slot_q[STAGE_WRITE].row;
      for (int k = STAGE_WRITE + 2; k <= STAGE_MATCH_LAST; k++) begin
        op_q[k]  <= op_q[k-1];
        row_q[k] <= row_q[k-1];
      end
    end
  end

  always_comb begin
    op[STAGE_IN]  = slot_i.op;
    row[STAGE_IN] = slot_i.row;
    for (int k = STAGE_SCALE; k <= STAGE_WRITE; k++) begin
      op[k]  = slot_q[k].op;
      row[k] = slot_q[k].row;
    end
    for (int k = STAGE_WRITE + 1; k <= STAGE_MATCH_LAST; k++) begin
      op[k]  = op_q[k];
      row[k] = row_q[k];
    end
  end

  // new times of the slots, from stage 5 on
  logic [TIME_W-1:0] end_q    [STAGE_DATA+1:STAGE_TIME_LAST];
  logic [TIME_W-1:0] hold_q   [STAGE_DATA+1:STAGE_TIME_LAST];
  logic [TIME_W-1:0] end_time [  STAGE_DATA:STAGE_TIME_LAST];
  logic [TIME_W-1:0] hold_time[  STAGE_DATA:STAGE_TIME_LAST];

  always_ff @(posedge clk_i) begin
    end_q[STAGE_DATA+1]  <= end_i;
    hold_q[STAGE_DATA+1] <= hold_i;
    for (int k = STAGE_DATA + 2; k <= STAGE_TIME_LAST; k++) begin
      end_q[k]  <= end_q[k-1];
      hold_q[k] <= hold_q[k-1];
    end
  end

  always_comb begin
    end_time[STAGE_DATA]  = end_i;
    hold_time[STAGE_DATA] = hold_i;
    for (int k = STAGE_DATA + 1; k <= STAGE_TIME_LAST; k++) begin
      end_time[k]  = end_q[k];
      hold_time[k] = hold_q[k];
    end
  end

  // table ram, read in stage 3 and written in stage 9
  logic                      write;
  logic          [ROW_W-1:0] write_row;
  vq_thr_entry_t             write_entry;
  vq_thr_entry_t             read_entry;
  vq_thr_entry_t             stored;
  vq_thr_entry_t             write_entry_q;

  vq_ram_1r1w #(
      .WIDTH       ($bits(vq_thr_entry_t)),
      .DEPTH       (ENTRIES),
      .READ_LATENCY(2)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_row),
      .wdata_i(write_entry),
      .re_i   (slot_q[STAGE_READ].op),
      .raddr_i(slot_q[STAGE_READ].row[ROW_W-1:0]),
      .rdata_o(read_entry)
  );

  assign stored = slot_q[STAGE_DATA].op ? read_entry : '0;

  always_comb begin
    if (clear_q) begin
      write = 1'b1;
      write_row = clear_row_q;
      write_entry = '0;
    end else begin
      write = slot_q[STAGE_WRITE].op;
      write_row = slot_q[STAGE_WRITE].row[ROW_W-1:0];
      write_entry = write_entry_q;
    end
  end

  // stage 5: the stored entry, the times checked against the slot's
  logic [FWD:1][TIME_W-1:0] end_ahead;
  logic [FWD:1][TIME_W-1:0] hold_ahead;
  vq_thr_tag_t end_reached;
  vq_thr_tag_t hold_reached;
  vq_thr_tag_t end_below;

  always_comb begin
    for (int d = 1; d <= FWD; d++) begin
      end_ahead[d]  = end_time[STAGE_DATA+d];
      hold_ahead[d] = hold_time[STAGE_DATA+d];
    end
  end

  vq_throttle_compare u_compare (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .end_i         (end_i),
      .end_ahead_i   (end_ahead),
      .hold_ahead_i  (hold_ahead),
      .ram_end_i     (stored.end_time),
      .ram_hold_i    (stored.hold_time),
      .end_reached_o (end_reached),
      .hold_reached_o(hold_reached),
      .end_below_o   (end_below)
  );

  vq_thr_entry_t stored_q[STAGE_COMPARE:STAGE_VALUE];

  always_ff @(posedge clk_i) begin
    stored_q[STAGE_COMPARE] <= stored;
    for (int k = STAGE_COMPARE + 1; k <= STAGE_VALUE; k++) begin
      stored_q[k] <= stored_q[k-1];
    end
  end

  // stage 6: nearest slot ahead on the same entry
  logic [FWD:1] hit;
  logic [FWD:1] source_q;

  always_comb begin
    for (int d = 1; d <= FWD; d++) begin
      hit[d] = op[STAGE_COMPARE] && op[STAGE_COMPARE+d] &&
          row[STAGE_COMPARE+d] == row[STAGE_COMPARE];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= '0;
    end else begin
      source_q <= hit & (~hit + 1'b1);
    end
  end

  // stage 7: the entry before the slot, from the ram or the slot ahead
  vq_thr_state_t state_q[STAGE_VALUE:STAGE_STATE_LAST];
  vq_thr_state_t prior;

  always_comb begin
    if (source_q == '0) begin
      prior = '{
          level: stored_q[STAGE_DECIDE].level,
          classes: stored_q[STAGE_DECIDE].classes,
          deferred: stored_q[STAGE_DECIDE].deferred,
          gen: stored_q[STAGE_DECIDE].gen,
          end_tag: TAG_STORED,
          hold_tag: TAG_STORED
      };
    end else begin
      prior = '0;
      for (int d = 1; d <= FWD; d++) begin
        if (source_q[d]) begin
          prior.level    = prior.level | state_q[STAGE_DECIDE+d].level;
          prior.classes  = prior.classes | state_q[STAGE_DECIDE+d].classes;
          prior.deferred = prior.deferred | state_q[STAGE_DECIDE+d].deferred;
          prior.gen      = prior.gen | state_q[STAGE_DECIDE+d].gen;
          prior.end_tag  = prior.end_tag | shift_tag(state_q[STAGE_DECIDE+d].end_tag, d);
          prior.hold_tag = prior.hold_tag | shift_tag(state_q[STAGE_DECIDE+d].hold_tag, d);
        end
      end
    end
  end

  // stage 7: decision
  vq_thr_slot_t                    slot;
  logic          [ENTRY_GEN_W-1:0] gen_q;
  logic          [    COUNT_W-1:0] refresh_left_q;
  logic          [    COUNT_W-1:0] release_left_q;
  vq_thr_state_t                   entry;
  vq_thr_state_t                   updated;
  logic                            end_passed;
  logic                            hold_passed;
  logic                            end_later;
  logic                            ended;
  logic          [THR_LEVEL_W-1:0] level;
  logic          [THR_LEVEL_W-1:0] max_level;
  logic                            change;
  logic                            resend;
  vq_thr_kind_e                    kind;
  logic          [THR_LEVEL_W-1:0] command_level;
  logic          [    CLASSES-1:0] command_classes;
  logic                            push;
  logic                            raise;
  logic                            release_end;
  logic                            in_refresh;

  assign slot = slot_q[STAGE_DECIDE];
  assign in_refresh = refresh_left_q != '0;

  always_comb begin
    // an entry of an older generation reads as cleared
    entry = prior;
    if (prior.gen != gen_q) begin
      entry = '0;
    end
    entry.gen = gen_q;

    end_passed = (entry.end_tag == '0) || ((entry.end_tag & end_reached) != '0);
    hold_passed = (entry.hold_tag == '0) || ((entry.hold_tag & hold_reached) != '0);
    end_later = (entry.end_tag == '0) || ((entry.end_tag & end_below) != '0);
    ended = entry.level != '0 && end_passed;
    level = ended ? '0 : entry.level;
    max_level = (slot.max_level == '0) ? THR_LEVEL_W'(1) : slot.max_level;

    updated = entry;
    change = 1'b0;
    resend = 1'b0;
    raise = 1'b0;
    release_end = 1'b0;
    kind = THR_KIND_RESEND;
    command_level = level;
    command_classes = entry.classes;

    if (slot.trigger && slot.enable) begin
      if (level == '0) begin
        if (hold_passed) begin
          updated.level = THR_LEVEL_W'(1);
          updated.end_tag = TAG_OWN;
          updated.hold_tag = TAG_OWN;
          updated.classes = slot.mask;
          raise = 1'b1;
        end
      end else begin
        if (end_later) begin
          updated.end_tag = TAG_OWN;
        end
        if (hold_passed && level < max_level) begin
          updated.level = level + 1'b1;
          updated.hold_tag = TAG_OWN;
          updated.classes = slot.mask;
          raise = 1'b1;
        end
      end
      change = raise;
      kind = THR_KIND_RAISE;
      command_level = updated.level;
      command_classes = slot.mask;
    end

    if (slot.set) begin
      updated.level = slot.set_level;
      updated.end_tag = TAG_OWN;
      updated.hold_tag = TAG_OWN;
      updated.classes = '0;
      change = 1'b1;
      kind = THR_KIND_SET;
      command_level = slot.set_level;
      command_classes = '0;
    end

    if (slot.visit) begin
      if (ended) begin
        updated.level = '0;
        change = 1'b1;
        release_end = 1'b1;
        kind = THR_KIND_RELEASE;
        command_level = '0;
        command_classes = '0;
      end else if (entry.deferred || (in_refresh && level != '0)) begin
        resend = 1'b1;
      end
    end

    // A level change that finds no room is applied and deferred. A resend
    // without room leaves a deferred entry as it is and defers the refresh.
    push = (change || resend) && room_i;
    if (change || resend) begin
      updated.deferred = !room_i;
    end
  end

  assign release_all_o = slot.release_all;
  assign refresh_o = slot.refresh;
  assign caps_change_o = slot.caps_change;
  assign caps_o = slot.caps;
  assign push_o = push;
  assign command_o = level_command(kind, command_level, command_classes, slot.row);

  // generation and passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      refresh_left_q <= '0;
      release_left_q <= '0;
    end else begin
      if (slot.release_all) begin
        gen_q <= gen_q + 1'b1;
        release_left_q <= COUNT_W'(ENTRIES);
      end else if (slot.visit && release_left_q != '0) begin
        release_left_q <= release_left_q - 1'b1;
      end
      if (slot.refresh) begin
        refresh_left_q <= COUNT_W'(ENTRIES);
      end else if (slot.visit && in_refresh) begin
        refresh_left_q <= refresh_left_q - 1'b1;
      end
    end
  end

  assign release_ready_o = release_left_q == '0;

  // stage 8: entries after the slots, kept for forwarding
  logic [THR_LEVEL_W-1:0] level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = STAGE_VALUE; k <= STAGE_STATE_LAST; k++) begin
        state_q[k] <= '0;
      end
      level_q <= '0;
      raise_o <= 1'b0;
      release_o <= 1'b0;
      software_o <= 1'b0;
      deferred_o <= 1'b0;
    end else begin
      state_q[STAGE_VALUE] <= updated;
      for (int k = STAGE_VALUE + 1; k <= STAGE_STATE_LAST; k++) begin
        state_q[k] <= state_q[k-1];
      end
      level_q <= level;
      raise_o <= raise;
      release_o <= release_end;
      software_o <= slot.set || slot.release_all || slot.refresh;
      deferred_o <= change && !room_i;
    end
  end

  // stage 8: times named by the tags
  vq_thr_state_t              value_state;
  logic          [TIME_W-1:0] end_value;
  logic          [TIME_W-1:0] hold_value;

  assign value_state = state_q[STAGE_VALUE];

  always_comb begin
    end_value  = value_state.end_tag[TAG_RAM] ? stored_q[STAGE_VALUE].end_time : '0;
    hold_value = value_state.hold_tag[TAG_RAM] ? stored_q[STAGE_VALUE].hold_time : '0;
    for (int j = 0; j <= FWD; j++) begin
      if (value_state.end_tag[j]) begin
        end_value = end_value | end_time[STAGE_VALUE+j];
      end
      if (value_state.hold_tag[j]) begin
        hold_value = hold_value | hold_time[STAGE_VALUE+j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_entry_q <= '{
        level: value_state.level,
        classes: value_state.classes,
        deferred: value_state.deferred,
        gen: value_state.gen,
        end_time: end_value,
        hold_time: hold_value
    };
  end

  // stage 8: table read response, the entry as it reads at the slot
  always_comb begin
    resp_o = '0;
    resp_o.valid = slot_q[STAGE_VALUE].read;
    if (slot_q[STAGE_VALUE].read && slot_q[STAGE_VALUE].op) begin
      resp_o.data[1:0] = level_q;
      resp_o.data[2] = value_state.deferred;
      resp_o.data[15:8] = value_state.classes;
      resp_o.data[127:64] = end_value;
      resp_o.data[191:128] = hold_value;
    end
  end

  assign command_done_o = slot_q[STAGE_VALUE].command;

  `VQ_ASSERT_NEVER(a_table_op_in_clear, clk_i, rst_ni, clear_q && slot_i.op)
  `VQ_ASSERT(a_table_source_onehot, clk_i, rst_ni, $onehot0(source_q))
  `VQ_ASSERT(a_table_end_tag_onehot, clk_i, rst_ni, $onehot0(updated.end_tag))
  `VQ_ASSERT(a_table_hold_tag_onehot, clk_i, rst_ni, $onehot0(updated.hold_tag))
  `VQ_ASSERT(a_table_row_range, clk_i, rst_ni, slot_i.op |-> 32'(slot_i.row) < ENTRIES)
  `VQ_ASSERT(a_table_one_kind, clk_i, rst_ni, $onehot0({slot.trigger, slot.set, slot.visit,
                                                        slot.release_all, slot.refresh}))
  `VQ_ASSERT(a_table_read_not_change, clk_i, rst_ni,
             slot.read |-> !change && !resend && updated == entry)
  `VQ_ASSERT(a_table_entry_op, clk_i, rst_ni, (slot.trigger || slot.set || slot.visit) |-> slot.op)
  `VQ_ASSERT(a_table_command_kinds, clk_i, rst_ni,
             (slot.set || slot.read || slot.release_all || slot.refresh) |-> slot.command)
  `VQ_ASSERT_NEVER(a_table_change_and_resend, clk_i, rst_ni, change && resend)
  `VQ_ASSERT(a_table_deferred_rule, clk_i, rst_ni,
             change |-> (push != updated.deferred) && (push == room_i))
  `VQ_ASSERT_KNOWN(a_table_write_known, clk_i, rst_ni, write ? {write_row, write_entry} : '0)
  `VQ_ASSERT_KNOWN(a_table_push_known, clk_i, rst_ni, {push, push ? command_o : '0})

endmodule
