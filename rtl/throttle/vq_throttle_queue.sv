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
    output logic                         release_waiting_o,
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

  // A release-all and a caps command waiting at the head of the line. The
  // first two after reset wait for the initialization sweep. A caps command
  // that finds one waiting merges into it, since the waiting one takes the
  // caps in force when it enters.
  logic                release_wait_q;
  logic                caps_wait_q;
  logic                started_q;
  logic [CREDIT_W-1:0] used_q;

  logic                caps_add;
  logic                release_left;
  logic                caps_left;
  logic [CREDIT_W-1:0] free;
  logic [CREDIT_W-1:0] free_after_release;
  logic [CREDIT_W-1:0] free_after_caps;
  logic                push_release;
  logic                push_caps;
  logic                take;

  // credits after the waiting commands and the beat taken, so that the
  // decision's own push adds last
  logic [CREDIT_W-1:0] used_next;

  assign used_next = used_q + CREDIT_W'(push_release) + CREDIT_W'(push_caps) - CREDIT_W'(take);

  always_comb begin
    caps_add = refresh_i || caps_change_i;
    free = CREDIT_W'(DEPTH) - used_q;
    push_release = start_i && (release_wait_q || release_all_i) && free != '0;
    free_after_release = free - CREDIT_W'(push_release);
    push_caps = start_i && (caps_wait_q || caps_add) && free_after_release != '0;
    free_after_caps = free_after_release - CREDIT_W'(push_caps);
    release_left = (release_wait_q || release_all_i) && !push_release;
    caps_left = (caps_wait_q || caps_add) && !push_caps;
    room_o = start_i && !release_left && !caps_left && free_after_caps != '0;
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
      release_wait_q <= 1'b1;
      caps_wait_q <= 1'b1;
      started_q <= 1'b0;
      used_q <= '0;
      push_count_q <= '0;
    end else begin
      release_wait_q <= release_left;
      caps_wait_q <= caps_left;
      if (start_i && release_left == '0 && caps_left == '0) begin
        started_q <= 1'b1;
      end
      used_q <= push_i ? used_next + 1'b1 : used_next;
      push_count_q <= push_count;
    end
  end

  always_ff @(posedge clk_i) begin
    push_command_q <= push_command;
  end

  assign started_o = started_q;
  assign release_waiting_o = release_wait_q;

  // Store, with one-hot write and read positions so that no pointer is
  // decoded on the way to the entries.
  vq_thr_command_t             store_q     [DEPTH];
  logic            [DEPTH-1:0] write_pos_q;
  logic            [DEPTH-1:0] read_pos_q;
  logic            [  PTR_W:0] stored_q;
  vq_thr_command_t             head;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int k = 0; k < PUSHES; k++) begin
        if (k < 32'(push_count_q) && write_pos_q[(i+DEPTH-k)%DEPTH]) begin
          store_q[i] <= push_command_q[k];
        end
      end
    end
  end

  always_comb begin
    head = '0;
    for (int i = 0; i < DEPTH; i++) begin
      head = head | (read_pos_q[i] ? store_q[i] : '0);
    end
  end

  // Output register; the valid copy inside is kept apart from the port's.
  // The next sequence number is kept ready, so that tready_i only selects.
  logic                 load;
  logic                 full_q;
  logic [         63:0] tdata_q;
  logic                 tvalid_q;
  logic                 tlast_q;
  logic                 taken_q;
  logic [THR_SEQ_W-1:0] seq_q;
  logic [THR_SEQ_W-1:0] seq_next_q;

  assign take = full_q && tready_i;
  assign load = (!full_q || take) && stored_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pos_q <= DEPTH'(1);
      read_pos_q <= DEPTH'(1);
      stored_q <= '0;
      full_q <= 1'b0;
      tvalid_q <= 1'b0;
      tlast_q <= 1'b0;
      taken_q <= 1'b0;
      seq_q <= '0;
      seq_next_q <= THR_SEQ_W'(1);
    end else begin
      unique case (push_count_q)
        PUSH_W'(1): write_pos_q <= {write_pos_q[DEPTH-2:0], write_pos_q[DEPTH-1]};
        PUSH_W'(2): write_pos_q <= {write_pos_q[DEPTH-3:0], write_pos_q[DEPTH-1:DEPTH-2]};
        PUSH_W'(3): write_pos_q <= {write_pos_q[DEPTH-4:0], write_pos_q[DEPTH-1:DEPTH-3]};
        default: ;
      endcase
      stored_q <= stored_q + (PTR_W + 1)'(push_count_q) - (PTR_W + 1)'(load);
      taken_q  <= take;
      if (load) begin
        read_pos_q <= {read_pos_q[DEPTH-2:0], read_pos_q[DEPTH-1]};
        seq_q <= seq_next_q;
        seq_next_q <= seq_next_q + 1'b1;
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
      tdata_q <= {head, seq_q};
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
  `VQ_ASSERT(a_queue_seq_ready, clk_i, rst_ni, seq_next_q == seq_q + 1'b1)
  `VQ_ASSERT(a_queue_valid_copy, clk_i, rst_ni, tvalid_o == full_q)
  `VQ_ASSERT(a_queue_valid_started, clk_i, rst_ni, tvalid_o |-> started_q)
  `VQ_ASSERT(a_queue_no_overflow, clk_i, rst_ni, 32'(stored_q) + 32'(push_count_q) <= DEPTH)
  `VQ_ASSERT(a_queue_no_underflow, clk_i, rst_ni, load |-> stored_q != '0)
  `VQ_ASSERT(a_queue_positions, clk_i, rst_ni, $onehot(write_pos_q) && $onehot(read_pos_q))
  `VQ_ASSERT(a_queue_credit_range, clk_i, rst_ni, used_q <= CREDIT_W'(DEPTH))
  `VQ_ASSERT(a_queue_credits, clk_i, rst_ni,
             32'(used_q) == 32'(push_count_q) + 32'(stored_q) + 32'(full_q))
  `VQ_ASSERT(a_queue_push_room, clk_i, rst_ni, push_i |-> room_o)
  `VQ_ASSERT(a_queue_room_blocked, clk_i, rst_ni, (release_left || caps_left) |-> !room_o)
  `VQ_ASSERT_NEVER(a_queue_release_single, clk_i, rst_ni, release_wait_q && release_all_i)
  `VQ_ASSERT_KNOWN(a_queue_stream_known, clk_i, rst_ni, {tvalid_o, tlast_o,
                                                         tvalid_o ? tdata_o : 64'd0})

endmodule
