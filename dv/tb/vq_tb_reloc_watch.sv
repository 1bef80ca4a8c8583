module vq_tb_reloc_watch
  import vq_cfg_pkg::*;
  import vq_pkg::*;
#(
    parameter int unsigned STASH = OT_STASH
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       init_done_i,
    input vq_slot_t                                   slot_i,
    input vq_order_pkg::vq_ot_srec_t [     STASH-1:0] stash_i,
    input logic                                       step_i,
    input logic                      [OT_STASH_W-1:0] step_slot_i,
    input vq_order_pkg::vq_ot_wrec_t                  write_i
);

  localparam int unsigned WAIT_BOUND = 2 * STASH;
  localparam int unsigned STEP_BOUND = 13;

  logic        [STASH-1:0] first_pending;
  int unsigned             first_wait    [STASH];
  int unsigned             steps         [STASH];
  int unsigned             placed_count;
  int unsigned             first_steps;
  int unsigned             worst_wait;
  int unsigned             most_steps;

  // the slots that carry a table operation, from the specification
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

  always @(posedge clk_i or negedge rst_ni) begin
    logic idle;
    logic issued;
    if (!rst_ni) begin
      first_pending = '0;
      foreach (steps[j]) begin
        first_wait[j] = 0;
        steps[j] = 0;
      end
    end else begin
      idle = init_done_i && !table_op(slot_i);
      for (int j = 0; j < STASH; j++) begin
        issued = step_i && step_slot_i == OT_STASH_W'(j);

        // first step of an entry that an add placed
        if (!stash_i[j].entry.valid) begin
          first_pending[j] = 1'b0;
        end else if (first_pending[j] && issued) begin
          first_pending[j] = 1'b0;
          first_steps++;
          if (first_wait[j] > worst_wait) worst_wait = first_wait[j];
        end else if (first_pending[j] && idle) begin
          first_wait[j]++;
          if (first_wait[j] == WAIT_BOUND + 1) begin
            $error(
                "relocation watch: stash entry %0d waited past %0d idle slots for its first step",
                j, WAIT_BOUND);
          end
        end

        // steps of one relocation, up to its park or the entry's removal
        if (!stash_i[j].entry.valid) begin
          steps[j] = 0;
        end else if (issued) begin
          steps[j]++;
          if (steps[j] > most_steps) most_steps = steps[j];
          if (steps[j] == STEP_BOUND + 1) begin
            $error("relocation watch: stash entry %0d took more than %0d steps in one relocation",
                   j, STEP_BOUND);
          end
        end
      end

      // an add written into the stash starts the next cycle
      if (write_i.kind == vq_order_pkg::OP_ADD && write_i.stash_we) begin
        placed_count++;
        first_pending[write_i.stash_slot] = 1'b1;
        first_wait[write_i.stash_slot] = 0;
        steps[write_i.stash_slot] = 0;
      end
      if (write_i.kind == vq_order_pkg::OP_RELOC && write_i.park) begin
        steps[write_i.stash_slot] = 0;
      end
    end
  end

  initial begin
    placed_count = 0;
    first_steps  = 0;
    worst_wait   = 0;
    most_steps   = 0;
  end

  final begin
    $display(
        "relocation watch: %0d adds to the stash, %0d first steps, worst wait %0d idle slots (bound %0d), most steps in one relocation %0d (bound %0d)",
        placed_count, first_steps, worst_wait, WAIT_BOUND, most_steps, STEP_BOUND);
  end

endmodule

bind vq_order_table vq_tb_reloc_watch #(
    .STASH(STASH)
) u_reloc_watch (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .init_done_i(init_done),
    .slot_i     (slot_i),
    .stash_i    (u_stash.rec_q),
    .step_i     (op0.kind == vq_order_pkg::OP_RELOC),
    .step_slot_i(op0.rslot),
    .write_i    (wrec_q7)
);
