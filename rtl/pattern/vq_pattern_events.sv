`include "vq_assert.svh"

module vq_pattern_events
  import vq_pkg::*, vq_cfg_pkg::*, vq_pattern_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic      arrived_i,
    input pat_slot_t slot_i,

    output logic                       req_o,
    output logic       [PAT_SET_W-1:0] set_o,
    output pat_event_t                 event_o,
    output logic                       momentum_req_o,
    output logic       [PAT_SET_W-1:0] momentum_set_o,
    output pat_event_t                 momentum_event_o,
    output logic       [   SPAN_W-1:0] step_o
);

  // stage 2: sets, withdrawn quantity and clock step
  logic                       req;
  logic       [PAT_SET_W-1:0] set;
  pat_event_t                 event_word;
  logic                       momentum_req;
  logic       [PAT_SET_W-1:0] momentum_set;
  pat_event_t                 momentum_event;
  logic       [   SPAN_W-1:0] step;
  logic                       within_old;
  logic                       within_new;
  logic       [         15:0] hash_upper;
  logic       [PAT_SET_W-1:0] pair_set;
  logic                       step_big;

  assign within_old = slot_i.best_valid && (slot_i.best_is_bid ?
      (slot_i.old_plus >= slot_i.best) : (slot_i.old_price <= slot_i.best_plus));
  assign within_new = slot_i.best_valid && (slot_i.best_is_bid ?
      (slot_i.new_plus >= slot_i.best) : (slot_i.new_price <= slot_i.best_plus));
  assign hash_upper = slot_i.hash_symbol_low[31:16] + slot_i.hash_symbol_high +
                      slot_i.hash_participant;
  assign pair_set = hash_upper[15-:PAT_SET_W];
  assign step_big = (slot_i.time_low[32] ? !slot_i.time_high_next : !slot_i.time_high_same) ||
                    (slot_i.time_low[31:30] != 2'b00);

  always_comb begin
    logic [QTY_W-1:0] withdrawn;
    withdrawn = '0;
    if (within_old) begin
      unique case (slot_i.msg_type)
        MSG_CANCEL: withdrawn = slot_i.resting;
        MSG_PARTIAL: withdrawn = slot_i.qty;
        MSG_REPLACE: begin
          if (!within_new) begin
            withdrawn = slot_i.resting;
          end else if (!slot_i.remainder[QTY_W]) begin
            withdrawn = slot_i.remainder[QTY_W-1:0];
          end
        end
        default: ;
      endcase
    end

    // spoofing table, a trade opening and a pull counting
    req = arrived_i && (slot_i.trade || slot_i.pull || slot_i.read || slot_i.scrub);
    if (slot_i.trade || slot_i.pull) begin
      set = pair_set;
    end else if (slot_i.read) begin
      set = slot_i.read_set;
    end else begin
      set = slot_i.scrub_set;
    end
    event_word = '0;
    event_word.opening = arrived_i && slot_i.trade;
    event_word.counted = arrived_i && slot_i.pull;
    event_word.read = arrived_i && slot_i.read;
    event_word.scrub = arrived_i && slot_i.scrub;
    event_word.resync = arrived_i && slot_i.resync;
    event_word.participant = slot_i.participant;
    event_word.symbol = slot_i.symbol;
    event_word.side = slot_i.side;
    event_word.read_way = slot_i.read_way;
    event_word.level = slot_i.level;
    event_word.qty = slot_i.pull ? withdrawn : slot_i.qty;
    event_word.window = slot_i.window;

    // momentum table, a drive opening and an exit counting
    momentum_req = arrived_i && (slot_i.drive || slot_i.trade || slot_i.momentum_read ||
                                 slot_i.scrub);
    if (slot_i.drive || slot_i.trade) begin
      momentum_set = pair_set;
    end else if (slot_i.momentum_read) begin
      momentum_set = slot_i.read_set;
    end else begin
      momentum_set = slot_i.scrub_set;
    end
    momentum_event = '0;
    momentum_event.opening = arrived_i && slot_i.drive;
    momentum_event.counted = arrived_i && slot_i.trade;
    momentum_event.read = arrived_i && slot_i.momentum_read;
    momentum_event.scrub = arrived_i && slot_i.scrub;
    momentum_event.resync = arrived_i && slot_i.resync;
    momentum_event.participant = slot_i.participant;
    momentum_event.symbol = slot_i.symbol;
    momentum_event.side = slot_i.momentum_side;
    momentum_event.read_way = slot_i.read_way;
    momentum_event.qty = slot_i.qty;
    momentum_event.window = slot_i.ignition;

    if (!arrived_i) begin
      step = '0;
    end else begin
      step = step_big ? STEP_MAX : SPAN_W'(slot_i.time_low[29:0]);
    end
  end

  // stage 3 registers
  logic                       req_q;
  logic       [PAT_SET_W-1:0] set_q;
  pat_event_t                 event_q;
  logic                       momentum_req_q;
  logic       [PAT_SET_W-1:0] momentum_set_q;
  pat_event_t                 momentum_event_q;
  logic       [   SPAN_W-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q            <= 1'b0;
      event_q          <= '0;
      momentum_req_q   <= 1'b0;
      momentum_event_q <= '0;
    end else begin
      req_q            <= req;
      event_q          <= event_word;
      momentum_req_q   <= momentum_req;
      momentum_event_q <= momentum_event;
    end
  end

  always_ff @(posedge clk_i) begin
    set_q          <= set;
    momentum_set_q <= momentum_set;
    step_q         <= step;
  end

  assign req_o            = req_q;
  assign set_o            = set_q;
  assign event_o          = event_q;
  assign momentum_req_o   = momentum_req_q;
  assign momentum_set_o   = momentum_set_q;
  assign momentum_event_o = momentum_event_q;
  assign step_o           = step_q;

  // an execute opens in one table and counts in the other, never both in one
  `VQ_ASSERT_NEVER(
      a_events_open_and_count, clk_i, rst_ni,
      (event_q.opening && event_q.counted) || (momentum_event_q.opening && momentum_event_q.counted))
  `VQ_ASSERT(a_events_request, clk_i, rst_ni,
             (event_q.opening || event_q.counted || event_q.read || event_q.scrub) == req_q)

endmodule
