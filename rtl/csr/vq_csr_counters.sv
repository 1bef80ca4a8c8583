`include "vq_assert.svh"

module vq_csr_counters
  import vq_pkg::*;
  import vq_csr_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    clear_i,
    input  vq_slot_kind_e                           slot_kind_i,
    input  vq_cause_e                               cause_i,
    input  logic          [ EVENT_COUNTS-1:0][ 1:0] event_i,
    input  logic          [  PORT_COUNTS-1:0][15:0] port0_inc_i,
    input  logic          [  PORT_COUNTS-1:0][15:0] port1_inc_i,
    output logic          [COUNTER_WORDS-1:0][31:0] words_o
);

  localparam int unsigned MSG_COUNTS = CAUSES;
  localparam int unsigned COUNTERS = MSG_COUNTS + EVENT_COUNTS + 2 * PORT_COUNTS;
  localparam int unsigned EVENT_BASE = MSG_COUNTS;
  localparam int unsigned PORT0_BASE = EVENT_BASE + EVENT_COUNTS;
  localparam int unsigned PORT1_BASE = PORT0_BASE + PORT_COUNTS;

  // increments registered once, off the other units' outputs
  logic [  MSG_COUNTS-1:0]       message_q;
  logic [EVENT_COUNTS-1:0][ 1:0] event_q;
  logic [ PORT_COUNTS-1:0][15:0] port0_q;
  logic [ PORT_COUNTS-1:0][15:0] port1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_q <= '0;
      event_q   <= '0;
      port0_q   <= '0;
      port1_q   <= '0;
    end else begin
      message_q <= '0;
      if (slot_kind_i == SLOT_EVENT) begin
        message_q[cause_i] <= 1'b1;
      end
      event_q <= event_i;
      port0_q <= port0_inc_i;
      port1_q <= port1_inc_i;
    end
  end

  // The clear is registered once for every counter and the copies are kept
  // apart, because a single flop would drive all 1,920 counter bits.
  (* keep *) logic clear_q[COUNTERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < COUNTERS; i++) begin
        clear_q[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        clear_q[i] <= clear_i;
      end
    end
  end

  // a clear keeps the increment of its own cycle
  logic [  MSG_COUNTS-1:0][31:0] message_count_q;
  logic [EVENT_COUNTS-1:0][31:0] event_count_q;
  logic [ PORT_COUNTS-1:0][31:0] port0_count_q;
  logic [ PORT_COUNTS-1:0][31:0] port1_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_count_q <= '0;
      event_count_q   <= '0;
      port0_count_q   <= '0;
      port1_count_q   <= '0;
    end else begin
      for (int i = 0; i < MSG_COUNTS; i++) begin
        message_count_q[i] <= clear_q[i] ? 32'(message_q[i]) :
            message_count_q[i] + 32'(message_q[i]);
      end
      for (int i = 0; i < EVENT_COUNTS; i++) begin
        event_count_q[i] <= clear_q[EVENT_BASE+i] ? 32'(event_q[i]) :
            event_count_q[i] + 32'(event_q[i]);
      end
      for (int i = 0; i < PORT_COUNTS; i++) begin
        port0_count_q[i] <= clear_q[PORT0_BASE+i] ? 32'(port0_q[i]) :
            port0_count_q[i] + 32'(port0_q[i]);
        port1_count_q[i] <= clear_q[PORT1_BASE+i] ? 32'(port1_q[i]) :
            port1_count_q[i] + 32'(port1_q[i]);
      end
    end
  end

  // counter block as read words, zero in the gaps
  function automatic int unsigned word_of(input logic [11:2] addr);
    logic [11:2] offset;
    offset = addr - ADDR_MSG_COUNTERS[11:2];
    return int'(offset);
  endfunction

  always_comb begin
    words_o = '0;
    for (int i = 0; i < MSG_COUNTS; i++) begin
      words_o[word_of(ADDR_MSG_COUNTERS[11:2])+i] = message_count_q[i];
    end
    for (int i = 0; i < EVENT_COUNTS; i++) begin
      words_o[word_of(ADDR_EVENT_COUNTERS[11:2])+i] = event_count_q[i];
    end
    for (int i = 0; i < PORT_COUNTS; i++) begin
      words_o[word_of(ADDR_PORT0_COUNTERS[11:2])+i] = port0_count_q[i];
      words_o[word_of(ADDR_PORT1_COUNTERS[11:2])+i] = port1_count_q[i];
    end
  end

  `VQ_ASSERT(a_counters_cause_range, clk_i, rst_ni,
             slot_kind_i == SLOT_EVENT |-> int'(cause_i) < MSG_COUNTS)
  `VQ_ASSERT_KNOWN(a_counters_events_known, clk_i, rst_ni, {event_i, clear_i})
  `VQ_ASSERT_KNOWN(a_counters_ports_known, clk_i, rst_ni, {port0_inc_i, port1_inc_i})
  `VQ_ASSERT_KNOWN(a_counters_slot_known, clk_i, rst_ni,
                   slot_kind_i == SLOT_EVENT ? cause_i : CAUSE_NONE)

endmodule
