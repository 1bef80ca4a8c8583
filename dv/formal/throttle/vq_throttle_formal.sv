module vq_throttle_formal
  import vq_pkg::*, vq_cfg_pkg::*, vq_throttle_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    // Bits of the stream time that vary from slot to slot, above a base that
    // is free but fixed for the run, and bits of the durations that are free.
    parameter int unsigned TIME_FREE_W = TIME_W,
    parameter int unsigned US_FREE_W = 32
) (
    input logic                         clk_i,
    // 0 empty, 1 event, 2 command
    input logic       [            1:0] kind_i,
    input logic                         epoch_i,
    input logic       [            1:0] participant_i,
    input logic       [     TIME_W-1:0] time_i,
    input logic       [    CLASSES-1:0] mask_i,
    input vq_cmd_op_e                   op_i,
    input logic                         other_table_i,
    input logic       [            2:0] index_i,
    input logic       [THR_LEVEL_W-1:0] level_i,
    input logic       [           31:0] duration_i,
    input logic       [           31:0] guard_i,
    input logic                         load_i,
    input logic                         enable_i,
    input logic       [THR_LEVEL_W-1:0] max_level_i,
    input logic       [           31:0] duration_us_i,
    input logic       [           31:0] hold_us_i,
    input logic       [     CAPS_W-1:0] caps_i,
    input logic                         tready_i
);

  logic       clk;
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  assign clk = clk_i;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  assign rst_n = reset_count_q != 2'd0;

  // stream time and durations
  logic [TIME_W-1:0] stream_time;

  if (TIME_FREE_W < TIME_W) begin : g_base
    logic [TIME_W-1:0] base_q;

    always_ff @(posedge clk) begin
      base_q <= base_q;
    end

    assign stream_time = base_q + TIME_W'(time_i[TIME_FREE_W-1:0]);
  end else begin : g_free
    assign stream_time = time_i;
  end

  function automatic logic [31:0] us(input logic [31:0] value);
    return 32'(value[US_FREE_W-1:0]);
  endfunction

  // free configuration and loads
  vq_cfg_t cfg_pending;

  always_comb begin
    cfg_pending = '0;
    cfg_pending.thr_enable = enable_i;
    cfg_pending.thr_max_level = max_level_i;
    cfg_pending.thr_duration_us = us(duration_us_i);
    cfg_pending.thr_hold_us = us(hold_us_i);
    cfg_pending.thr_cap = caps_i;
  end

  // Empty slots until the controller is ready, then any slot. Stream time
  // is free in every slot, so it need not rise. As the control unit does, a
  // release-all is offered only while release_ready_o is high and no other
  // release-all is on its way to the decision stage.
  localparam int unsigned RELEASE_TRAVEL = STAGE_WRITE;

  logic                             init_done;
  logic                             release_ready;
  logic        [RELEASE_TRAVEL-1:0] release_sent_q = '0;
  logic                             release_allowed;
  vq_thr_req_t                      req;

  assign release_allowed = release_ready && release_sent_q == '0;

  always_ff @(posedge clk) begin
    release_sent_q <= {
      release_sent_q[RELEASE_TRAVEL-2:0], req.kind == SLOT_COMMAND && req.cmd.op == CMD_THR_RELEASE
    };
  end

  always_comb begin
    req = '0;
    req.kind = (init_done && kind_i != 2'd3) ? vq_slot_kind_e'(kind_i) : SLOT_EMPTY;
    if (req.kind == SLOT_COMMAND && op_i == CMD_THR_RELEASE && !release_allowed) begin
      req.kind = SLOT_EMPTY;
    end
    req.epoch = epoch_i;
    req.participant = PARTICIPANT_W'(participant_i);
    req.stream_time = stream_time;
    if (req.kind == SLOT_EVENT) begin
      req.mask = mask_i;
    end
    if (req.kind == SLOT_COMMAND) begin
      req.cmd.op = op_i;
      req.cmd.table_id = other_table_i ? TBL_ALERT : TBL_THROTTLE;
      req.cmd.index = 32'(index_i);
      req.cmd.data[1:0] = level_i;
      req.cmd.data[63:32] = us(duration_i);
      req.cmd.data[95:64] = us(guard_i);
    end
  end

  vq_tbl_resp_t        tbl_resp;
  logic                cmd_done;
  logic                raise;
  logic                release_end;
  logic                software;
  logic                deferred;
  logic                taken;
  logic         [63:0] tdata;
  logic                tvalid;
  logic                tlast;

  vq_throttle #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_pending_i  (cfg_pending),
      .cfg_load_i     (load_i),
      .req_i          (req),
      .tbl_resp_o     (tbl_resp),
      .init_done_o    (init_done),
      .release_ready_o(release_ready),
      .cmd_done_o     (cmd_done),
      .raise_o        (raise),
      .release_o      (release_end),
      .software_o     (software),
      .deferred_o     (deferred),
      .taken_o        (taken),
      .thr_tdata_o    (tdata),
      .thr_tvalid_o   (tvalid),
      .thr_tlast_o    (tlast),
      .thr_tready_i   (tready_i)
  );

  vq_throttle_check #(
      .ENTRIES(ENTRIES)
  ) u_check (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_pending_i  (cfg_pending),
      .cfg_load_i     (load_i),
      .req_i          (req),
      .ready_i        (u_dut.ready),
      .room_i         (u_dut.room),
      .push_i         (u_dut.push),
      .command_i      (u_dut.push_command),
      .deferred_bit_i (u_dut.u_table.updated.deferred),
      .end_us_i       (u_dut.end_us),
      .hold_us_i      (u_dut.hold_us),
      .end_new_i      (u_dut.end_new),
      .hold_new_i     (u_dut.hold_new),
      .clear_i        (u_dut.u_table.clear_q),
      .write_i        (u_dut.u_table.write),
      .write_row_i    (u_dut.u_table.write_row),
      .write_entry_i  (u_dut.u_table.write_entry),
      .tbl_resp_i     (tbl_resp),
      .cmd_done_i     (cmd_done),
      .release_ready_i(release_ready),
      .raise_i        (raise),
      .release_i      (release_end),
      .software_i     (software),
      .deferred_i     (deferred),
      .init_done_i    (init_done),
      .tdata_i        (tdata),
      .tvalid_i       (tvalid),
      .tready_i       (tready_i)
  );

  // what the depth reaches
  cover property (@(posedge clk) u_dut.u_table.source_q[1]);
  cover property (@(posedge clk) u_dut.u_table.source_q[2]);
  cover property (@(posedge clk) u_dut.u_table.source_q[3]);
  cover property (@(posedge clk) u_dut.u_table.source_q[4]);
  cover property (@(posedge clk) u_dut.u_table.source_q[5]);
  cover property (@(posedge clk) u_dut.u_table.source_q[6]);
  cover property (@(posedge clk) u_dut.u_table.change && !u_dut.u_table.room_i);
  cover property (@(posedge clk) u_dut.u_table.resend && u_dut.u_table.push);
  cover property (@(posedge clk) u_dut.u_table.raise && u_dut.u_table.level == 2'd2);
  cover property (@(posedge clk) u_dut.u_table.slot.visit && u_dut.u_table.ended);
  cover property (@(posedge clk) u_dut.u_table.slot.read && u_dut.u_table.source_q[1]);
  cover property (@(posedge clk) u_dut.u_table.change && u_dut.u_queue.caps_wait_q);
  cover property (@(posedge clk) u_dut.u_queue.caps_wait_q && u_dut.u_table.slot.refresh);
  cover property (@(posedge clk) u_dut.u_queue.release_wait_q && u_dut.u_queue.caps_wait_q &&
                                 u_dut.ready);
  cover property (@(posedge clk) u_dut.u_queue.release_wait_q && u_dut.u_table.release_left_q == '0 &&
                                 u_dut.ready);
  cover property (@(posedge clk) u_dut.u_table.slot.visit && u_dut.u_table.prior.gen != u_dut.u_table.gen_q);

endmodule
