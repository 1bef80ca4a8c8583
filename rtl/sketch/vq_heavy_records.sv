`include "vq_assert.svh"

module vq_heavy_records
  import vq_pkg::*, vq_cfg_pkg::*, vq_heavy_pkg::*;
#(
    parameter  int unsigned SLOTS  = HH_SLOTS,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         round_start_i,
    input logic                         stats_i,
    input logic [ SLOTS-1:0]            occupied_i,
    input logic [ SLOTS-1:0][     31:0] key_i,
    input logic [ SLOTS-1:0][AGE_W-1:0] age_i,
    input logic [PANE_W-1:0]            pane_i,
    input logic                         touch_i,
    input logic [SLOT_W-1:0]            touch_slot_i,

    input  logic              port_free_i,
    output logic              issue_o,
    output logic [SLOT_W-1:0] issue_slot_o,
    output logic [ AGE_W-1:0] issue_age_o,
    output logic [PANE_W-1:0] issue_pane_o,
    output logic              issue_touch_o,

    input logic               result_valid_i,
    input logic [ SLOT_W-1:0] result_slot_i,
    input logic [TOTAL_W-1:0] result_total_i,

    output logic       hh_valid_o,
    output vq_hh_rec_t hh_rec_o,
    input  logic       hh_ready_i,
    output logic       hh_dropped_o
);

  localparam int unsigned RECORD_DEPTH = 8;
  localparam int unsigned RECORD_PTR_W = $clog2(RECORD_DEPTH);
  localparam int unsigned CREDIT_W = RECORD_PTR_W + 1;
  localparam int unsigned DEBT_W = 32;

  // round state: the slots still to read, and the keys, ages and advancing
  // event of the round, which later promotions do not touch
  logic [   SLOTS-1:0]            pending_q;
  logic [   SLOTS-1:0][     31:0] record_key_q;
  logic [   SLOTS-1:0][AGE_W-1:0] record_age_q;
  logic [  PANE_W-1:0]            record_pane_q;
  logic                           record_touch_q;
  logic [  SLOT_W-1:0]            record_touch_slot_q;
  logic [  SLOT_W-1:0]            record_slot;
  logic [CREDIT_W-1:0]            credit_q;

  always_comb begin
    record_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (pending_q[s]) record_slot = SLOT_W'(s);
    end
  end

  assign issue_o = port_free_i && !round_start_i && (pending_q != '0) &&
                   (credit_q < CREDIT_W'(RECORD_DEPTH));
  assign issue_slot_o = record_slot;
  assign issue_age_o = record_age_q[record_slot];
  assign issue_pane_o = record_pane_q;
  assign issue_touch_o = record_touch_q && (record_touch_slot_q == record_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (round_start_i) begin
      pending_q <= stats_i ? occupied_i : '0;
    end else if (issue_o) begin
      pending_q[record_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_start_i) begin
      record_key_q        <= key_i;
      record_age_q        <= age_i;
      record_pane_q       <= pane_i;
      record_touch_q      <= touch_i;
      record_touch_slot_q <= touch_slot_i;
    end
  end

  // queue; credits count the records read and not yet on the port
  logic       [RECORD_DEPTH-1:0][ SLOT_W-1:0] queue_slot_q;
  logic       [RECORD_DEPTH-1:0][TOTAL_W-1:0] queue_count_q;
  logic       [RECORD_PTR_W-1:0]              queue_head_q;
  logic       [RECORD_PTR_W-1:0]              queue_tail_q;
  logic       [    CREDIT_W-1:0]              queue_used_q;
  logic                                       pop;
  logic                                       out_valid_q;
  (* keep *)
  logic                                       port_valid_q;
  vq_hh_rec_t                                 out_rec_q;

  assign pop = (queue_used_q != '0) && (!out_valid_q || hh_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_used_q <= '0;
      credit_q     <= '0;
    end else if (round_start_i) begin
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_used_q <= '0;
      credit_q     <= '0;
    end else begin
      if (result_valid_i) queue_tail_q <= queue_tail_q + RECORD_PTR_W'(1);
      if (pop) queue_head_q <= queue_head_q + RECORD_PTR_W'(1);
      queue_used_q <= queue_used_q + CREDIT_W'(result_valid_i) - CREDIT_W'(pop);
      credit_q     <= credit_q + CREDIT_W'(issue_o) - CREDIT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      queue_slot_q[queue_tail_q]  <= result_slot_i;
      queue_count_q[queue_tail_q] <= result_total_i;
    end
  end

  // port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      port_valid_q <= 1'b0;
    end else if (pop) begin
      out_valid_q  <= 1'b1;
      port_valid_q <= 1'b1;
    end else if (hh_ready_i) begin
      out_valid_q  <= 1'b0;
      port_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_rec_q.slot  <= queue_slot_q[queue_head_q];
      out_rec_q.key   <= record_key_q[queue_slot_q[queue_head_q]];
      out_rec_q.count <= queue_count_q[queue_head_q];
      out_rec_q.pane  <= record_pane_q;
    end
  end

  // the port's valid is a copy that nothing in the unit reads
  assign hh_valid_o = port_valid_q;
  assign hh_rec_o   = out_rec_q;

  // dropped records, one pulse each: those not read and those read but not
  // on the port when the round ends
  logic [   SLOTS-1:0] dropped_q;
  logic [CREDIT_W-1:0] dropped_read_q;
  logic [  SLOT_W+1:0] dropped_count_q;
  logic [  SLOT_W+1:0] dropped_count;
  logic [  DEBT_W-1:0] dropped_total_q;
  logic [  DEBT_W-1:0] pulses_q;
  logic                owed;
  logic                dropped_pulse_q;

  always_comb begin
    dropped_count = (SLOT_W + 2)'(dropped_read_q);
    for (int s = 0; s < SLOTS; s++) begin
      dropped_count = dropped_count + (SLOT_W + 2)'(dropped_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q       <= '0;
      dropped_read_q  <= '0;
      dropped_count_q <= '0;
      dropped_total_q <= '0;
      pulses_q        <= '0;
      dropped_pulse_q <= 1'b0;
    end else begin
      dropped_q       <= round_start_i ? pending_q : '0;
      dropped_read_q  <= round_start_i ? credit_q - CREDIT_W'(pop) : '0;
      dropped_count_q <= dropped_count;
      dropped_total_q <= dropped_total_q + DEBT_W'(dropped_count_q);
      if (owed) pulses_q <= pulses_q + DEBT_W'(1);
      dropped_pulse_q <= owed;
    end
  end

  // the drops counted and the pulses given run apart, so that neither loop
  // holds more than one carry chain
  assign owed = (dropped_total_q != pulses_q);
  assign hh_dropped_o = dropped_pulse_q;

  `VQ_ASSERT(a_records_valid_copy, clk_i, rst_ni, port_valid_q == out_valid_q)
  `VQ_ASSERT_KNOWN(a_records_ready_known, clk_i, rst_ni, hh_ready_i)
  `VQ_ASSERT(a_records_stable, clk_i, rst_ni,
             (hh_valid_o && !hh_ready_i) |=> (hh_valid_o && $stable(hh_rec_o)))
  `VQ_ASSERT(a_records_slot, clk_i, rst_ni, hh_valid_o |-> (32'(hh_rec_o.slot) < SLOTS))
  `VQ_ASSERT(a_records_queue_bound, clk_i, rst_ni,
             (queue_used_q <= credit_q) && (credit_q <= CREDIT_W'(RECORD_DEPTH)))
  `VQ_ASSERT_NEVER(a_records_queue_overflow, clk_i, rst_ni,
                   result_valid_i && !pop && (queue_used_q == CREDIT_W'(RECORD_DEPTH)))
  `VQ_ASSERT_NEVER(a_records_result_unasked, clk_i, rst_ni, result_valid_i && (credit_q == '0))
  `VQ_COVER(c_records_drop_read, clk_i, rst_ni, round_start_i && (credit_q != '0))

endmodule
