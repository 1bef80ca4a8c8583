`include "vq_assert.svh"

module vq_order_reloc_check
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_order_pkg::*;
#(
    parameter int unsigned STASH = OT_STASH
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         idle_i,
    input logic                         step_i,
    input logic        [OT_STASH_W-1:0] step_slot_i,
    input vq_ot_srec_t [     STASH-1:0] stash_i,
    input logic        [     STASH-1:0] parked_i,
    input vq_ot_wrec_t                  write_i
);

  // idle slots a waiting entry lets pass, and steps in one relocation
  localparam int unsigned WAIT_BOUND = 2 * STASH;
  localparam int unsigned STEP_BOUND = OT_KICK_BOUND + 1;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam int unsigned STEP_W = $clog2(STEP_BOUND + 2);

  logic [STASH-1:0]             flight_q;
  logic [STASH-1:0][WAIT_W-1:0] wait_q;
  logic [STASH-1:0][STEP_W-1:0] steps_q;

  logic [STASH-1:0]             valid;
  logic [STASH-1:0]             waiting;
  logic [STASH-1:0]             issued;
  logic [STASH-1:0]             landed;
  logic [STASH-1:0]             placed;

  always_comb begin
    for (int slot = 0; slot < STASH; slot++) begin
      valid[slot] = stash_i[slot].entry.valid;
      waiting[slot] = valid[slot] && !parked_i[slot] && !flight_q[slot];
      issued[slot] = step_i && step_slot_i == OT_STASH_W'(slot);
      landed[slot] = write_i.kind == OP_RELOC && write_i.rslot == OT_STASH_W'(slot);
      placed[slot] = write_i.kind == OP_ADD && write_i.stash_we
          && write_i.stash_slot == OT_STASH_W'(slot);
    end
  end

  // A relocation counts the steps from the add that placed its entry, or
  // from the end of a park, and it ends when the entry leaves the stash or
  // is parked. A step issued in the cycle of the add's write was meant for
  // the entry it overwrites.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      wait_q   <= '0;
      steps_q  <= '0;
    end else begin
      for (int slot = 0; slot < STASH; slot++) begin
        if (issued[slot]) begin
          flight_q[slot] <= 1'b1;
        end else if (landed[slot]) begin
          flight_q[slot] <= 1'b0;
        end

        if (!waiting[slot] || issued[slot]) begin
          wait_q[slot] <= '0;
        end else if (idle_i && wait_q[slot] != '1) begin
          wait_q[slot] <= wait_q[slot] + 1'b1;
        end

        if (!valid[slot] || parked_i[slot] || placed[slot]) begin
          steps_q[slot] <= '0;
        end else if (issued[slot] && steps_q[slot] != '1) begin
          steps_q[slot] <= steps_q[slot] + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!step_i || waiting[step_slot_i]);
      for (int slot = 0; slot < STASH; slot++) begin
        assert (32'(wait_q[slot]) <= WAIT_BOUND);
        assert (32'(steps_q[slot]) <= STEP_BOUND);
      end
    end
  end
`else
  `VQ_ASSERT(a_reloc_step_waiting, clk_i, rst_ni, !step_i || waiting[step_slot_i])

  for (genvar slot = 0; slot < STASH; slot++) begin : g_slot
    `VQ_ASSERT(a_reloc_wait_bound, clk_i, rst_ni, 32'(wait_q[slot]) <= WAIT_BOUND)
    `VQ_ASSERT(a_reloc_step_bound, clk_i, rst_ni, 32'(steps_q[slot]) <= STEP_BOUND)
  end
`endif

endmodule
