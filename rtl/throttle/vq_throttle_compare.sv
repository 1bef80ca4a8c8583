`include "vq_assert.svh"

// every time that can stand in a slot's entry, against the slot's stream time
// and new end; halves in stage 5, whole compares in stage 6
module vq_throttle_compare
  import vq_pkg::*;
  import vq_throttle_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // stage 5
    input  logic        [TIME_W-1:0]             time_i,
    input  logic        [TIME_W-1:0]             end_i,
    input  logic        [     FWD:1][TIME_W-1:0] end_ahead_i,
    input  logic        [     FWD:1][TIME_W-1:0] hold_ahead_i,
    input  logic        [TIME_W-1:0]             ram_end_i,
    input  logic        [TIME_W-1:0]             ram_hold_i,
    // stage 7, by time tag
    output vq_thr_tag_t                          end_reached_o,
    output vq_thr_tag_t                          hold_reached_o,
    output vq_thr_tag_t                          end_below_o
);

  typedef struct packed {
    logic high_less;
    logic high_equal;
    logic low;
  } half_t;

  // candidate <= reference, or < when strict
  function automatic half_t compare_half(input logic [TIME_W-1:0] candidate,
                                         input logic [TIME_W-1:0] reference, input logic strict);
    logic [1:0] high;
    logic [1:0] low;
    high = compare_word(candidate[TIME_W-1:HALF_W], reference[TIME_W-1:HALF_W]);
    low  = compare_word(candidate[HALF_W-1:0], reference[HALF_W-1:0]);
    return '{high_less: high[1], high_equal: high[0], low: low[1] | (!strict && low[0])};
  endfunction

  function automatic logic combine(input half_t half);
    return half.high_less | (half.high_equal & half.low);
  endfunction

  // stage 5: halves
  half_t [TAG_W-1:0] end_reached_half_q;
  half_t [TAG_W-1:0] hold_reached_half_q;
  half_t [TAG_W-1:0] end_below_half_q;

  always_ff @(posedge clk_i) begin
    end_reached_half_q[0]  <= '0;
    hold_reached_half_q[0] <= '0;
    end_below_half_q[0]    <= '0;
    for (int d = 1; d <= FWD; d++) begin
      end_reached_half_q[d]  <= compare_half(end_ahead_i[d], time_i, 1'b0);
      hold_reached_half_q[d] <= compare_half(hold_ahead_i[d], time_i, 1'b0);
      end_below_half_q[d]    <= compare_half(end_ahead_i[d], end_i, 1'b1);
    end
    end_reached_half_q[TAG_RAM]  <= compare_half(ram_end_i, time_i, 1'b0);
    hold_reached_half_q[TAG_RAM] <= compare_half(ram_hold_i, time_i, 1'b0);
    end_below_half_q[TAG_RAM]    <= compare_half(ram_end_i, end_i, 1'b1);
  end

  // stage 6: whole compares
  vq_thr_tag_t end_reached_q;
  vq_thr_tag_t hold_reached_q;
  vq_thr_tag_t end_below_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < TAG_W; j++) begin
      end_reached_q[j]  <= combine(end_reached_half_q[j]);
      hold_reached_q[j] <= combine(hold_reached_half_q[j]);
      end_below_q[j]    <= combine(end_below_half_q[j]);
    end
  end

  assign end_reached_o  = end_reached_q;
  assign hold_reached_o = hold_reached_q;
  assign end_below_o    = end_below_q;

`ifndef SYNTHESIS
  logic [TIME_W-1:0] time_q;
  logic [TIME_W-1:0] end_q;
  logic [TIME_W-1:0] ram_end_q;
  logic [TIME_W-1:0] time_k_q;
  logic [TIME_W-1:0] end_k_q;
  logic [TIME_W-1:0] ram_end_k_q;
  logic [TIME_W-1:0] ram_hold_q;
  logic [TIME_W-1:0] ram_hold_k_q;
  logic [1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    time_q       <= time_i;
    end_q        <= end_i;
    ram_end_q    <= ram_end_i;
    ram_hold_q   <= ram_hold_i;
    time_k_q     <= time_q;
    end_k_q      <= end_q;
    ram_end_k_q  <= ram_end_q;
    ram_hold_k_q <= ram_hold_q;
  end

  logic known;

  assign known = live_q[1] && !$isunknown({time_k_q, end_k_q, ram_end_k_q, ram_hold_k_q});

  `VQ_ASSERT(a_compare_ram_end, clk_i, rst_ni,
             !known || end_reached_o[TAG_RAM] == (ram_end_k_q <= time_k_q))
  `VQ_ASSERT(a_compare_ram_hold, clk_i, rst_ni,
             !known || hold_reached_o[TAG_RAM] == (ram_hold_k_q <= time_k_q))
  `VQ_ASSERT(a_compare_ram_below, clk_i, rst_ni,
             !known || end_below_o[TAG_RAM] == (ram_end_k_q < end_k_q))
`endif

endmodule
