`include "vq_assert.svh"

module vq_throttle
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_throttle_pkg::*;
#(
    parameter int unsigned ENTRIES = PARTICIPANTS
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  vq_cfg_t             cfg_pending_i,
    input  logic                cfg_load_i,
    input  vq_thr_req_t         req_i,
    output vq_tbl_resp_t        tbl_resp_o,
    output logic                init_done_o,
    output logic                release_ready_o,
    output logic                cmd_done_o,
    output logic                raise_o,
    output logic                release_o,
    output logic                software_o,
    output logic                deferred_o,
    output logic                taken_o,
    output logic         [63:0] thr_tdata_o,
    output logic                thr_tvalid_o,
    output logic                thr_tlast_o,
    input  logic                thr_tready_i
);

  localparam int unsigned ROW_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  if (ENTRIES < 2 || ENTRIES > PARTICIPANTS) begin : g_entries_range
    $error("vq_throttle: ENTRIES must lie between 2 and PARTICIPANTS");
  end

  // inputs registered before any logic
  vq_thr_req_t req_q;
  logic        load_q;
  vq_thr_cfg_t pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= '0;
      load_q <= 1'b0;
    end else begin
      req_q  <= req_i;
      load_q <= cfg_load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pending_q <= '{
        enable: cfg_pending_i.thr_enable,
        max_level: cfg_pending_i.thr_max_level,
        duration_us: cfg_pending_i.thr_duration_us,
        hold_us: cfg_pending_i.thr_hold_us,
        caps: cfg_pending_i.thr_cap
    };
  end

  // active configuration, already seen by the slot that loads it
  logic        load;
  vq_thr_cfg_t active_q;
  vq_thr_cfg_t cfg;

  assign load = load_q || (req_q.kind != SLOT_EMPTY && req_q.epoch);
  assign cfg  = load ? pending_q : active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (load) begin
      active_q <= pending_q;
    end
  end

  // stage 1: what the slot asks, and the sweep's entry for a free slot
  logic                             ready;
  logic                             command;
  logic                             trigger;
  logic                             table_read;
  logic                             controller_command;
  logic                             index_in_range;
  logic                             participant_in_range;
  logic                             free;
  logic         [        ROW_W-1:0] visit_row_q;
  logic         [PARTICIPANT_W-1:0] index;
  vq_thr_slot_t                     slot;
  logic         [         US_W-1:0] end_us;
  logic         [         US_W-1:0] hold_us;

  always_comb begin
    command = req_q.kind == SLOT_COMMAND;
    trigger = req_q.kind == SLOT_EVENT && req_q.mask != '0;
    table_read = command && req_q.cmd.op == CMD_TABLE_READ && req_q.cmd.table_id == TBL_THROTTLE;
    controller_command = command && (req_q.cmd.op == CMD_THR_SET ||
        req_q.cmd.op == CMD_THR_RELEASE || req_q.cmd.op == CMD_THR_REFRESH || table_read);
    index_in_range = req_q.cmd.index < 32'(ENTRIES);
    participant_in_range = 32'(req_q.participant) < ENTRIES;
    free = !trigger && !controller_command;
    index = req_q.cmd.index[PARTICIPANT_W-1:0];

    slot = '0;
    slot.trigger = ready && trigger && participant_in_range;
    slot.set = ready && command && req_q.cmd.op == CMD_THR_SET && index_in_range;
    slot.read = table_read;
    slot.visit = ready && free;
    slot.op = slot.trigger || slot.set || (ready && table_read && index_in_range) || slot.visit;
    slot.release_all = ready && command && req_q.cmd.op == CMD_THR_RELEASE;
    slot.refresh = ready && command && req_q.cmd.op == CMD_THR_REFRESH;
    slot.command = command;
    slot.caps_change = load && pending_q.caps != active_q.caps;
    slot.enable = cfg.enable;
    slot.max_level = cfg.max_level;
    slot.set_level = req_q.cmd.data[THR_LEVEL_W-1:0];
    slot.mask = req_q.mask;
    slot.caps = cfg.caps;
    if (slot.trigger) begin
      slot.row = req_q.participant;
    end else if (slot.visit) begin
      slot.row = PARTICIPANT_W'(visit_row_q);
    end else begin
      slot.row = index;
    end

    end_us  = '0;
    hold_us = '0;
    if (slot.trigger) begin
      end_us  = cfg.duration_us;
      hold_us = cfg.hold_us;
    end else if (slot.set) begin
      end_us  = (slot.set_level != '0) ? req_q.cmd.data[63:32] : '0;
      hold_us = req_q.cmd.data[95:64];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_row_q <= '0;
    end else if (slot.visit) begin
      visit_row_q <= (visit_row_q == ROW_W'(ENTRIES - 1)) ? '0 : visit_row_q + 1'b1;
    end
  end

  // stages 1 to 5: the slot's new end and hold-off
  logic [TIME_W-1:0] time_new;
  logic [TIME_W-1:0] end_new;
  logic [TIME_W-1:0] hold_new;

  vq_throttle_times u_times (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .time_i   (req_q.stream_time),
      .end_us_i (end_us),
      .hold_us_i(hold_us),
      .time_o   (time_new),
      .end_o    (end_new),
      .hold_o   (hold_new)
  );

  // table pipeline
  logic                         clear_done;
  logic                         release_all;
  logic                         refresh;
  logic                         caps_change;
  logic            [CAPS_W-1:0] caps;
  logic                         room;
  logic                         release_waiting;
  logic                         push;
  vq_thr_command_t              push_command;
  logic                         table_release_ready;
  vq_tbl_resp_t                 resp;
  logic                         command_done;

  vq_throttle_table #(
      .ENTRIES(ENTRIES)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_done_o   (clear_done),
      .slot_i         (slot),
      .time_i         (time_new),
      .end_i          (end_new),
      .hold_i         (hold_new),
      .release_all_o  (release_all),
      .refresh_o      (refresh),
      .caps_change_o  (caps_change),
      .caps_o         (caps),
      .room_i         (room),
      .push_o         (push),
      .command_o      (push_command),
      .raise_o        (raise_o),
      .release_o      (release_o),
      .software_o     (software_o),
      .deferred_o     (deferred_o),
      .release_ready_o(table_release_ready),
      .resp_o         (resp),
      .command_done_o (command_done)
  );

  // command queue and stream
  vq_throttle_queue u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (clear_done),
      .started_o        (ready),
      .release_all_i    (release_all),
      .refresh_i        (refresh),
      .caps_change_i    (caps_change),
      .caps_i           (caps),
      .room_o           (room),
      .release_waiting_o(release_waiting),
      .push_i           (push),
      .command_i        (push_command),
      .tdata_o          (thr_tdata_o),
      .tvalid_o         (thr_tvalid_o),
      .tlast_o          (thr_tlast_o),
      .tready_i         (thr_tready_i),
      .taken_o          (taken_o)
  );

  // outputs
  vq_tbl_resp_t resp_q;
  logic         command_done_q;
  logic         init_done_q;
  logic         release_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q <= '0;
      command_done_q <= 1'b0;
      init_done_q <= 1'b0;
      release_ready_q <= 1'b0;
    end else begin
      resp_q <= resp;
      command_done_q <= command_done;
      init_done_q <= ready;
      release_ready_q <= ready && table_release_ready && !release_waiting;
    end
  end

  assign tbl_resp_o = resp_q;
  assign cmd_done_o = command_done_q;
  assign init_done_o = init_done_q;
  assign release_ready_o = release_ready_q;

  `VQ_ASSERT_NEVER(a_throttle_slot_before_init, clk_i, rst_ni, !ready && req_q.kind != SLOT_EMPTY)
  `VQ_ASSERT_NEVER(a_throttle_valid_in_init, clk_i, rst_ni, !init_done_o && thr_tvalid_o)
  `VQ_ASSERT_KNOWN(a_throttle_req_known, clk_i, rst_ni, {req_q.kind, req_q.epoch, load_q})
  `VQ_ASSERT_KNOWN(a_throttle_outputs_known, clk_i, rst_ni, {
                   tbl_resp_o, init_done_o, release_ready_o, cmd_done_o, raise_o, release_o,
                   software_o, deferred_o, taken_o})

endmodule
