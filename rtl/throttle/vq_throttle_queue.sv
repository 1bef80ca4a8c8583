`include "vq_assert.svh"

module vq_throttle_queue
  import vq_pkg::*;
  import vq_throttle_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    output logic                         started_o,
    // decision stage
    input  logic                         release_all_i,
    input  logic                         refresh_i,
    input  logic                         caps_change_i,
    input  logic            [CAPS_W-1:0] caps_i,
    output logic                         room_o,
    input  logic                         push_i,
    input  vq_thr_command_t              command_i,
    // stream
    output logic            [      63:0] tdata_o,
    output logic                         tvalid_o,
    output logic                         tlast_o,
    input  logic                         tready_i,
    output logic                         taken_o
);

  localparam int unsigned DEPTH = THR_FIFO_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned PUSH_W = $clog2(PUSHES + 1);
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  // release-all and caps commands waiting at the head of the line; the first
  // two after reset wait for the initialization sweep
  logic [  WAIT_W-1:0] release_wait_q;
  logic [  WAIT_W-1:0] caps_wait_q;
  logic                started_q;
  logic [CREDIT_W-1:0] used_q;

  logic                caps_add;
  logic [    WAIT_W:0] release_total;
  logic [    WAIT_W:0] caps_total;
  logic [    WAIT_W:0] release_left;
  logic [    WAIT_W:0] caps_left;
  logic [CREDIT_W-1:0] free;
  logic [CREDIT_W-1:0] free_after_release;
  logic [CREDIT_W-1:0] free_after_caps;
  logic                push_release;
  logic                push_caps;
  logic                take;

  always_comb begin
    caps_add = refresh_i || (caps_change_i && started_q);
    release_total = (WAIT_W + 1)'(release_wait_q) + (WAIT_W + 1)'(release_all_i);
    caps_total = (WAIT_W + 1)'(caps_wait_q) + (WAIT_W + 1)'(caps_add);
    free = CREDIT_W'(DEPTH) - used_q;
    push_release = start_i && release_total != '0 && free != '0;
    free_after_release = free - CREDIT_W'(push_release);
    push_caps = start_i && caps_total != '0 && free_after_release != '0;
    free_after_caps = free_after_release - CREDIT_W'(push_caps);
    release_left = release_total - (WAIT_W + 1)'(push_release);
    caps_left = caps_total - (WAIT_W + 1)'(push_caps);
    room_o = start_i && release_left == '0 && caps_left == '0 && free_after_caps != '0;
  end

  // commands on their way into the store, in order
  logic            [PUSH_W-1:0] push_count;
  vq_thr_command_t [PUSHES-1:0] push_command;
  logic            [PUSH_W-1:0] push_count_q;
  vq_thr_command_t [PUSHES-1:0] push_command_q;

  always_comb begin
    push_count   = '0;
    push_command = '0;
    if (push_release) begin
      push_command[push_count] = level_command(THR_KIND_RELEASE_ALL, '0, '0, '0);
      push_count = push_count + 1'b1;
    end
    if (push_caps) begin
      push_command[push_count] = caps_command(caps_i);
      push_count = push_count + 1'b1;
    end
    if (push_i) begin
      push_command[push_count] = command_i;
      push_count = push_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_wait_q <= WAIT_W'(1);
      caps_wait_q <= WAIT_W'(1);
      started_q <= 1'b0;
      used_q <= '0;
      push_count_q <= '0;
    end else begin
      release_wait_q <= (release_left > (WAIT_W + 1)'(WAIT_MAX)) ? WAIT_MAX : WAIT_W'(release_left);
      caps_wait_q <= (caps_left > (WAIT_W + 1)'(WAIT_MAX)) ? WAIT_MAX : WAIT_W'(caps_left);
      if (start_i && release_left == '0 && caps_left == '0) begin
        started_q <= 1'b1;
      end
      used_q <= used_q + CREDIT_W'(push_count) - CREDIT_W'(take);
      push_count_q <= push_count;
    end
  end

  always_ff @(posedge clk_i) begin
    push_command_q <= push_command;
  end

  assign started_o = started_q;

  // store
  vq_thr_command_t           store_q     [DEPTH];
  logic            [PTR_W:0] write_ptr_q;
  logic            [PTR_W:0] read_ptr_q;
  logic            [PTR_W:0] stored;

  assign stored = write_ptr_q - read_ptr_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PUSHES; k++) begin
      if (k < 32'(push_count_q)) begin
        store_q[write_ptr_q[PTR_W-1:0]+PTR_W'(k)] <= push_command_q[k];
      end
    end
  end

  // output register; the valid copy inside is kept apart from the port's
  logic                 load;
  logic                 full_q;
  logic [         63:0] tdata_q;
  logic                 tvalid_q;
  logic                 tlast_q;
  logic                 taken_q;
  logic [THR_SEQ_W-1:0] seq_q;

  assign take = full_q && tready_i;
  assign load = (!full_q || take) && stored != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      full_q <= 1'b0;
      tvalid_q <= 1'b0;
      tlast_q <= 1'b0;
      taken_q <= 1'b0;
      seq_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + (PTR_W + 1)'(push_count_q);
      taken_q <= take;
      if (load) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        seq_q <= seq_q + 1'b1;
        full_q <= 1'b1;
        tvalid_q <= 1'b1;
        tlast_q <= 1'b1;
      end else if (take) begin
        full_q   <= 1'b0;
        tvalid_q <= 1'b0;
        tlast_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      tdata_q <= {store_q[read_ptr_q[PTR_W-1:0]], seq_q};
    end
  end

  assign tdata_o  = tdata_q;
  assign tvalid_o = tvalid_q;
  assign tlast_o  = tlast_q;
  assign taken_o  = taken_q;

`ifndef SYNTHESIS
  logic                 taken_any_q;
  logic [THR_SEQ_W-1:0] next_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_any_q <= 1'b0;
      next_seq_q  <= '0;
    end else if (tvalid_o && tready_i) begin
      taken_any_q <= 1'b1;
      next_seq_q  <= tdata_o[THR_SEQ_W-1:0] + 1'b1;
    end
  end

  `VQ_ASSERT(a_queue_seq_next, clk_i, rst_ni,
             tvalid_o && tready_i |-> tdata_o[THR_SEQ_W-1:0] == (taken_any_q ? next_seq_q : '0))
`endif

  `VQ_ASSERT(a_queue_hold, clk_i, rst_ni, tvalid_o && !tready_i |=> tvalid_o && $stable(tdata_o))
  `VQ_ASSERT(a_queue_last, clk_i, rst_ni, tlast_o == tvalid_o)
  `VQ_ASSERT(a_queue_valid_copy, clk_i, rst_ni, tvalid_o == full_q)
  `VQ_ASSERT(a_queue_valid_started, clk_i, rst_ni, tvalid_o |-> started_q)
  `VQ_ASSERT(a_queue_no_overflow, clk_i, rst_ni, 32'(stored) + 32'(push_count_q) <= DEPTH)
  `VQ_ASSERT(a_queue_no_underflow, clk_i, rst_ni, load |-> stored != '0 && 32'(stored) <= DEPTH)
  `VQ_ASSERT(a_queue_credit_range, clk_i, rst_ni, used_q <= CREDIT_W'(DEPTH))
  `VQ_ASSERT(a_queue_credits, clk_i, rst_ni,
             32'(used_q) == 32'(push_count_q) + 32'(stored) + 32'(full_q))
  `VQ_ASSERT(a_queue_push_room, clk_i, rst_ni, push_i |-> room_o)
  `VQ_ASSERT(a_queue_room_blocked, clk_i, rst_ni,
             (release_left != '0 || caps_left != '0) |-> !room_o)
  `VQ_ASSERT_NEVER(a_queue_release_saturated, clk_i, rst_ni, release_left > (WAIT_W + 1)'(WAIT_MAX))
  `VQ_ASSERT_NEVER(a_queue_caps_saturated, clk_i, rst_ni, caps_left > (WAIT_W + 1)'(WAIT_MAX))
  `VQ_ASSERT_KNOWN(a_queue_stream_known, clk_i, rst_ni, {tvalid_o, tlast_o,
                                                         tvalid_o ? tdata_o : 64'd0})

endmodule
