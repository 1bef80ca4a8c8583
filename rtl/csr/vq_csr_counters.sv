`include "vq_assert.svh"

module vq_csr_counters
  import vq_pkg::*;
  import vq_csr_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   clear_i,
    input  vq_slot_kind_e                          slot_kind_i,
    input  vq_cause_e                              cause_i,
    input  logic          [EVENT_COUNTS-1:0]       event_i,
    input  logic          [ PORT_COUNTS-1:0][15:0] port0_inc_i,
    input  logic          [ PORT_COUNTS-1:0][15:0] port1_inc_i,
    input  logic          [            11:0]       read_addr_i,
    output logic          [            31:0]       read_data_o
);

  localparam int unsigned MSG_COUNTS = CAUSES;

  // increments registered once, off the other units' outputs
  logic [  MSG_COUNTS-1:0]       message_q;
  logic [EVENT_COUNTS-1:0]       event_q;
  logic [ PORT_COUNTS-1:0][15:0] port0_q;
  logic [ PORT_COUNTS-1:0][15:0] port1_q;
  logic                          clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_q <= '0;
      event_q   <= '0;
      port0_q   <= '0;
      port1_q   <= '0;
      clear_q   <= 1'b0;
    end else begin
      message_q <= '0;
      if (slot_kind_i == SLOT_EVENT) begin
        message_q[cause_i] <= 1'b1;
      end
      event_q <= event_i;
      port0_q <= port0_inc_i;
      port1_q <= port1_inc_i;
      clear_q <= clear_i;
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
        message_count_q[i] <= (clear_q ? '0 : message_count_q[i]) + 32'(message_q[i]);
      end
      for (int i = 0; i < EVENT_COUNTS; i++) begin
        event_count_q[i] <= (clear_q ? '0 : event_count_q[i]) + 32'(event_q[i]);
      end
      for (int i = 0; i < PORT_COUNTS; i++) begin
        port0_count_q[i] <= (clear_q ? '0 : port0_count_q[i]) + 32'(port0_q[i]);
        port1_count_q[i] <= (clear_q ? '0 : port1_count_q[i]) + 32'(port1_q[i]);
      end
    end
  end

  // read by address
  logic [4:0] word;

  assign word = read_addr_i[6:2];

  always_comb begin
    read_data_o = '0;
    for (int i = 0; i < MSG_COUNTS; i++) begin
      if (in_range(read_addr_i, ADDR_MSG_COUNTERS, MSG_COUNTS) && word == 5'(i)) begin
        read_data_o = message_count_q[i];
      end
    end
    for (int i = 0; i < EVENT_COUNTS; i++) begin
      if (in_range(read_addr_i, ADDR_EVENT_COUNTERS, EVENT_COUNTS) && word == 5'(i)) begin
        read_data_o = event_count_q[i];
      end
    end
    if (in_range(read_addr_i, ADDR_PORT0_COUNTERS, PORT_COUNTS)) begin
      read_data_o = port0_count_q[word[3:0]];
    end else if (in_range(read_addr_i, ADDR_PORT1_COUNTERS, PORT_COUNTS)) begin
      read_data_o = port1_count_q[word[3:0]];
    end
  end

  `VQ_ASSERT(a_counters_cause_range, clk_i, rst_ni,
             slot_kind_i == SLOT_EVENT |-> int'(cause_i) < MSG_COUNTS)
  `VQ_ASSERT_KNOWN(a_counters_events_known, clk_i, rst_ni, {event_i, clear_i})
  `VQ_ASSERT_KNOWN(a_counters_ports_known, clk_i, rst_ni, {port0_inc_i, port1_inc_i})
  `VQ_ASSERT_KNOWN(a_counters_slot_known, clk_i, rst_ni,
                   slot_kind_i == SLOT_EVENT ? cause_i : CAUSE_NONE)

endmodule
