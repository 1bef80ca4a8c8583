// Reference of the throttle table: each slot is applied in slot order to a
// plain array, with release-all clearing every entry at once, and the
// controller's decisions, counter pulses, ram writes and read responses are
// compared with it. A queue of its own holds the commands in the order they
// enter, with one waiting release-all and one waiting caps command at most,
// and gives the room and every beat on the stream.
module vq_throttle_check
  import vq_pkg::*, vq_cfg_pkg::*, vq_throttle_pkg::*;
#(
    parameter  int unsigned ENTRIES = 4,
    localparam int unsigned ROW_W   = $clog2(ENTRIES)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    // inputs of the controller
    input vq_cfg_t                      cfg_pending_i,
    input logic                         cfg_load_i,
    input vq_thr_req_t                  req_i,
    // the controller's stage 1 may start the sweep
    input logic                         ready_i,
    // decision stage
    input logic                         room_i,
    input logic                         push_i,
    input vq_thr_command_t              command_i,
    input logic                         deferred_bit_i,
    // times: stage 1 figures and stage 5 sums
    input logic            [  US_W-1:0] end_us_i,
    input logic            [  US_W-1:0] hold_us_i,
    input logic            [TIME_W-1:0] end_new_i,
    input logic            [TIME_W-1:0] hold_new_i,
    // ram write port
    input logic                         clear_i,
    input logic                         write_i,
    input logic            [ ROW_W-1:0] write_row_i,
    input vq_thr_entry_t                write_entry_i,
    // outputs
    input vq_tbl_resp_t                 tbl_resp_i,
    input logic                         cmd_done_i,
    input logic                         release_ready_i,
    input logic                         raise_i,
    input logic                         release_i,
    input logic                         software_i,
    input logic                         deferred_i,
    input logic                         init_done_i,
    input logic            [      63:0] tdata_i,
    input logic                         tvalid_i,
    input logic                         tready_i
);

  localparam int unsigned DELAY = STAGE_DECIDE;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned DEPTH = THR_FIFO_DEPTH;
  localparam int unsigned SPACE_W = $clog2(DEPTH) + 1;

  typedef struct packed {
    logic [THR_LEVEL_W-1:0] level;
    logic [CLASSES-1:0]     classes;
    logic                   deferred;
    logic [TIME_W-1:0]      end_time;
    logic [TIME_W-1:0]      hold_time;
  } ref_entry_t;

  // the slot and configuration as the decision stage sees them
  vq_thr_req_t req_q  [1:DELAY];
  logic        load_q [1:DELAY];
  vq_cfg_t     cfg_q  [1:DELAY];
  logic        ready_q[2:DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 1; k <= DELAY; k++) begin
        req_q[k]  <= '0;
        load_q[k] <= 1'b0;
        cfg_q[k]  <= '0;
      end
      for (int k = 2; k <= DELAY; k++) begin
        ready_q[k] <= 1'b0;
      end
    end else begin
      req_q[1]   <= req_i;
      load_q[1]  <= cfg_load_i;
      cfg_q[1]   <= cfg_pending_i;
      ready_q[2] <= ready_i;
      for (int k = 2; k <= DELAY; k++) begin
        req_q[k]  <= req_q[k-1];
        load_q[k] <= load_q[k-1];
        cfg_q[k]  <= cfg_q[k-1];
      end
      for (int k = 3; k <= DELAY; k++) begin
        ready_q[k] <= ready_q[k-1];
      end
    end
  end

  // New times: the figures that the controller's stage 1 hands its times
  // module are checked here against the slot and the configuration that it
  // sees, and the sums t + 1000 x that come back in stage 5 are taken as
  // they are, since the times task proves them.
  vq_cfg_t                                    arrival_cfg_q;
  vq_cfg_t                                    arrival_cfg;
  logic                                       arrival_load;
  logic    [            US_W-1:0]             arrival_end_us;
  logic    [            US_W-1:0]             arrival_hold_us;
  logic    [DELAY-STAGE_DATA-1:0][TIME_W-1:0] end_new_q;
  logic    [DELAY-STAGE_DATA-1:0][TIME_W-1:0] hold_new_q;

  always_comb begin
    arrival_load = load_q[1] || (req_q[1].kind != SLOT_EMPTY && req_q[1].epoch);
    arrival_cfg = arrival_load ? cfg_q[1] : arrival_cfg_q;
    arrival_end_us = '0;
    arrival_hold_us = '0;
    if (ready_i && req_q[1].kind == SLOT_EVENT && req_q[1].mask != '0 &&
        32'(req_q[1].participant) < ENTRIES) begin
      arrival_end_us  = arrival_cfg.thr_duration_us;
      arrival_hold_us = arrival_cfg.thr_hold_us;
    end else if (ready_i && req_q[1].kind == SLOT_COMMAND && req_q[1].cmd.op == CMD_THR_SET &&
                 req_q[1].cmd.index < 32'(ENTRIES)) begin
      arrival_end_us  = (req_q[1].cmd.data[1:0] != '0) ? req_q[1].cmd.data[63:32] : '0;
      arrival_hold_us = req_q[1].cmd.data[95:64];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_cfg_q <= '0;
    end else if (arrival_load) begin
      arrival_cfg_q <= cfg_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    end_new_q  <= {end_new_q[DELAY-STAGE_DATA-2:0], end_new_i};
    hold_new_q <= {hold_new_q[DELAY-STAGE_DATA-2:0], hold_new_i};
  end

  // reference state
  ref_entry_t                        table_q         [ENTRIES];
  vq_cfg_t                           active_q;
  logic            [      ROW_W-1:0] visit_row_q;
  logic            [    COUNT_W-1:0] refresh_left_q;
  logic            [    COUNT_W-1:0] release_left_q;

  // reference queue
  vq_thr_command_t                   fifo_q          [  DEPTH];
  logic            [    SPACE_W-2:0] head_q;
  logic            [    SPACE_W-2:0] tail_q;
  logic            [    SPACE_W-1:0] count_q;
  logic                              release_wait_q;
  logic                              caps_wait_q;
  logic                              started_q;
  logic                              release_due;
  logic                              caps_due;
  logic            [    SPACE_W-1:0] space;
  logic                              enter_release;
  logic                              enter_caps;
  logic                              room;
  logic                              take;

  // one slot
  vq_thr_req_t                       req;
  logic                              load;
  vq_cfg_t                           cfg;
  logic                              command;
  logic                              trigger;
  logic                              controller;
  logic                              table_read;
  logic                              in_range;
  logic                              entry_slot;
  logic                              visit;
  logic                              set;
  logic            [      ROW_W-1:0] row;
  ref_entry_t                        entry;
  ref_entry_t                        updated;
  logic            [     TIME_W-1:0] t;
  logic            [     TIME_W-1:0] end_new;
  logic            [     TIME_W-1:0] hold_new;
  logic                              ended;
  logic            [THR_LEVEL_W-1:0] level;
  logic            [THR_LEVEL_W-1:0] max_level;
  logic                              change;
  logic                              resend;
  logic                              raise;
  logic                              release_end;
  vq_thr_kind_e                      kind;
  logic            [THR_LEVEL_W-1:0] command_level;
  logic            [    CLASSES-1:0] command_classes;
  logic                              push;
  vq_tbl_resp_t                      resp;

  always_comb begin
    req = req_q[DELAY];
    load = load_q[DELAY] || (req.kind != SLOT_EMPTY && req.epoch);
    cfg = load ? cfg_q[DELAY] : active_q;
    t = req.stream_time;
    end_new = end_new_q[DELAY-STAGE_DATA-1];
    hold_new = hold_new_q[DELAY-STAGE_DATA-1];
    command = req.kind == SLOT_COMMAND;
    trigger = req.kind == SLOT_EVENT && req.mask != '0;
    table_read = command && req.cmd.op == CMD_TABLE_READ && req.cmd.table_id == TBL_THROTTLE;
    controller = command && (req.cmd.op == CMD_THR_SET || req.cmd.op == CMD_THR_RELEASE ||
                             req.cmd.op == CMD_THR_REFRESH || table_read);
    in_range = req.cmd.index < 32'(ENTRIES);
    set = ready_q[DELAY] && command && req.cmd.op == CMD_THR_SET && in_range;
    visit = ready_q[DELAY] && !trigger && !controller;
    row = trigger ? ROW_W'(req.participant) : visit ? visit_row_q : ROW_W'(req.cmd.index);
    entry_slot = ready_q[DELAY] && ((trigger && 32'(req.participant) < ENTRIES) || set ||
                                    (table_read && in_range) || visit);
    entry = table_q[row];
    ended = entry.level != '0 && entry.end_time <= t;
    level = ended ? '0 : entry.level;
    max_level = (cfg.thr_max_level == '0) ? THR_LEVEL_W'(1) : cfg.thr_max_level;

    // a release-all first, then a caps command, then the slot's own
    release_due = release_wait_q || (ready_q[DELAY] && command && req.cmd.op == CMD_THR_RELEASE);
    caps_due = caps_wait_q || (ready_q[DELAY] && command && req.cmd.op == CMD_THR_REFRESH) ||
        (load && cfg_q[DELAY].thr_cap != active_q.thr_cap);
    space = SPACE_W'(DEPTH) - count_q;
    enter_release = !clear_i && release_due && space != '0;
    enter_caps = !clear_i && caps_due && space - SPACE_W'(enter_release) != '0;
    room = !clear_i && release_due == enter_release && caps_due == enter_caps &&
        space - SPACE_W'(enter_release) - SPACE_W'(enter_caps) != '0;

    updated = entry;
    change = 1'b0;
    resend = 1'b0;
    raise = 1'b0;
    release_end = 1'b0;
    kind = THR_KIND_RESEND;
    command_level = level;
    command_classes = entry.classes;

    if (ready_q[DELAY] && trigger && 32'(req.participant) < ENTRIES && cfg.thr_enable) begin
      if (level == '0) begin
        if (entry.hold_time <= t) begin
          updated.level = THR_LEVEL_W'(1);
          updated.end_time = end_new;
          updated.hold_time = hold_new;
          updated.classes = req.mask;
          raise = 1'b1;
        end
      end else begin
        if (entry.end_time < end_new) begin
          updated.end_time = end_new;
        end
        if (entry.hold_time <= t && level < max_level) begin
          updated.level = level + 1'b1;
          updated.hold_time = hold_new;
          updated.classes = req.mask;
          raise = 1'b1;
        end
      end
      change = raise;
      kind = THR_KIND_RAISE;
      command_level = updated.level;
      command_classes = req.mask;
    end

    if (set) begin
      updated.level = req.cmd.data[1:0];
      updated.end_time = end_new;
      updated.hold_time = hold_new;
      updated.classes = '0;
      change = 1'b1;
      kind = THR_KIND_SET;
      command_level = req.cmd.data[1:0];
      command_classes = '0;
    end

    if (visit) begin
      if (ended) begin
        updated.level = '0;
        change = 1'b1;
        release_end = 1'b1;
        kind = THR_KIND_RELEASE;
        command_level = '0;
        command_classes = '0;
      end else if (entry.deferred || (refresh_left_q != '0 && level != '0)) begin
        resend = 1'b1;
      end
    end

    push = (change || resend) && room;
    if (change || resend) begin
      updated.deferred = !room;
    end

    resp = '0;
    resp.valid = table_read;
    if (ready_q[DELAY] && table_read && in_range) begin
      resp.data[1:0] = level;
      resp.data[2] = entry.deferred;
      resp.data[15:8] = entry.classes;
      resp.data[127:64] = entry.end_time;
      resp.data[191:128] = entry.hold_time;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ENTRIES; i++) begin
        table_q[i] <= '0;
      end
      active_q <= '0;
      visit_row_q <= '0;
      refresh_left_q <= '0;
      release_left_q <= '0;
    end else begin
      if (load) begin
        active_q <= cfg_q[DELAY];
      end
      if (entry_slot) begin
        table_q[row] <= updated;
      end
      if (visit) begin
        visit_row_q <= visit_row_q + 1'b1;
        if (refresh_left_q != '0) begin
          refresh_left_q <= refresh_left_q - 1'b1;
        end
        if (release_left_q != '0) begin
          release_left_q <= release_left_q - 1'b1;
        end
      end
      if (ready_q[DELAY] && command && req.cmd.op == CMD_THR_REFRESH) begin
        refresh_left_q <= COUNT_W'(ENTRIES);
      end
      if (ready_q[DELAY] && command && req.cmd.op == CMD_THR_RELEASE) begin
        for (int i = 0; i < ENTRIES; i++) begin
          table_q[i] <= '0;
        end
        release_left_q <= COUNT_W'(ENTRIES);
      end
    end
  end

  // reference queue, a command counted from the cycle it enters until its
  // beat is taken
  logic [SPACE_W-2:0] caps_position;
  logic [SPACE_W-2:0] push_position;

  assign take = tvalid_i && tready_i;
  assign caps_position = tail_q + (SPACE_W - 1)'(enter_release);
  assign push_position = caps_position + (SPACE_W - 1)'(enter_caps);

  always_ff @(posedge clk_i) begin
    if (enter_release) begin
      fifo_q[tail_q] <= level_command(THR_KIND_RELEASE_ALL, '0, '0, '0);
    end
    if (enter_caps) begin
      fifo_q[caps_position] <= caps_command(cfg.thr_cap);
    end
    if (push) begin
      fifo_q[push_position] <=
          level_command(kind, command_level, command_classes, PARTICIPANT_W'(row));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      release_wait_q <= 1'b1;
      caps_wait_q <= 1'b1;
      started_q <= 1'b0;
    end else begin
      tail_q <= push_position + (SPACE_W - 1)'(push);
      if (take) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + SPACE_W'(enter_release) + SPACE_W'(enter_caps) + SPACE_W'(push) -
          SPACE_W'(take);
      release_wait_q <= release_due && !enter_release;
      caps_wait_q <= caps_due && !enter_caps;
      if (!clear_i && release_due == enter_release && caps_due == enter_caps) begin
        started_q <= 1'b1;
      end
    end
  end

  // results a cycle and two cycles after the decision
  logic                     raise_q;
  logic                     release_q;
  logic                     software_q;
  logic                     deferred_q;
  logic                     write_q         [1:2];
  logic         [ROW_W-1:0] row_q           [1:2];
  ref_entry_t               updated_q       [1:2];
  vq_tbl_resp_t             resp_q          [1:2];
  logic                     command_q       [1:2];
  logic                     release_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_q <= 1'b0;
      release_q <= 1'b0;
      software_q <= 1'b0;
      deferred_q <= 1'b0;
      release_ready_q <= 1'b0;
      for (int k = 1; k <= 2; k++) begin
        write_q[k] <= 1'b0;
        row_q[k] <= '0;
        updated_q[k] <= '0;
        resp_q[k] <= '0;
        command_q[k] <= 1'b0;
      end
    end else begin
      raise_q <= raise;
      release_q <= release_end;
      software_q <= set || (ready_q[DELAY] && command &&
                            (req.cmd.op == CMD_THR_RELEASE || req.cmd.op == CMD_THR_REFRESH));
      deferred_q <= change && !room;
      release_ready_q <= ready_i && release_left_q == '0 && !release_wait_q;
      write_q[1] <= entry_slot;
      row_q[1] <= row;
      updated_q[1] <= updated;
      resp_q[1] <= resp;
      command_q[1] <= command;
      write_q[2] <= write_q[1];
      row_q[2] <= row_q[1];
      updated_q[2] <= updated_q[1];
      resp_q[2] <= resp_q[1];
      command_q[2] <= command_q[1];
    end
  end

  // stream: data held while waiting, and sequence numbers from 0 without a gap
  logic                 hold_q;
  logic [         63:0] tdata_q;
  logic [THR_SEQ_W-1:0] next_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      tdata_q <= '0;
      next_seq_q <= '0;
    end else begin
      hold_q  <= tvalid_i && !tready_i;
      tdata_q <= tdata_i;
      if (tvalid_i && tready_i) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
    end
  end

  logic times_ok;
  logic decision_ok;
  logic kept_ok;
  logic pulses_ok;
  logic write_ok;
  logic resp_ok;
  logic ready_ok;
  logic stream_ok;
  logic queue_ok;

  assign times_ok = end_us_i == arrival_end_us && hold_us_i == arrival_hold_us;
  assign decision_ok = push_i == push && (!push || command_i == level_command(
      kind, command_level, command_classes, PARTICIPANT_W'(row)
  ));
  assign kept_ok = !change || push_i || deferred_bit_i;
  assign pulses_ok = raise_i == raise_q && release_i == release_q && software_i == software_q &&
      deferred_i == deferred_q;
  assign write_ok = clear_i || (write_i == write_q[2] && (!write_i || (write_row_i == row_q[2] &&
      write_entry_i.level == updated_q[2].level && write_entry_i.classes == updated_q[2].classes &&
      write_entry_i.deferred == updated_q[2].deferred &&
      write_entry_i.end_time == updated_q[2].end_time &&
      write_entry_i.hold_time == updated_q[2].hold_time)));
  assign resp_ok = tbl_resp_i == resp_q[2] && cmd_done_i == command_q[2];
  assign ready_ok = release_ready_i == release_ready_q;
  assign queue_ok = room_i == room && ready_i == started_q &&
      (!tvalid_i || (count_q != '0 && tdata_i[63:THR_SEQ_W] == fifo_q[head_q]));
  assign stream_ok = (!hold_q || (tvalid_i && tdata_i == tdata_q)) &&
      (!tvalid_i || (init_done_i && tdata_i[THR_SEQ_W-1:0] == next_seq_q));

`ifdef FORMAL
  ap_times :
  assert property (@(posedge clk_i) !rst_ni || times_ok);
  ap_decision :
  assert property (@(posedge clk_i) !rst_ni || decision_ok);
  ap_kept :
  assert property (@(posedge clk_i) !rst_ni || kept_ok);
  ap_pulses :
  assert property (@(posedge clk_i) !rst_ni || pulses_ok);
  ap_write :
  assert property (@(posedge clk_i) !rst_ni || write_ok);
  ap_resp :
  assert property (@(posedge clk_i) !rst_ni || resp_ok);
  ap_ready :
  assert property (@(posedge clk_i) !rst_ni || ready_ok);
  ap_stream :
  assert property (@(posedge clk_i) !rst_ni || stream_ok);
  ap_queue :
  assert property (@(posedge clk_i) !rst_ni || queue_ok);
`else
  ap_times :
  assert property (@(posedge clk_i) disable iff (!rst_ni) times_ok)
  else $error("%m: durations handed to the sums differ from the reference");
  ap_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_ok)
  else $error("%m: command or its queueing differs from the reference");
  ap_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_ok)
  else $error("%m: a level change was neither queued nor deferred");
  ap_pulses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pulses_ok)
  else $error("%m: counter pulses differ from the reference");
  ap_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_ok)
  else $error("%m: table write differs from the reference");
  ap_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_ok)
  else $error("%m: read response or command done differs from the reference");
  ap_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_ok)
  else $error("%m: release-all readiness differs from the reference");
  ap_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_ok)
  else $error("%m: stream beat not held or out of sequence");
  ap_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok)
  else $error("%m: room, start or beat differs from the reference queue");
`endif

endmodule
