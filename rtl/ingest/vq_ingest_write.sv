`include "vq_assert.svh"

module vq_ingest_write
  import vq_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             wr_rst_ni,
    input  logic                             abort_i,
    input  logic                             core_start_i,
    input  logic                             msg_valid_i,
    input  logic           [   MSG_BITS-1:0] msg_data_i,
    input  logic           [PORT_COUNTS-1:0] frame_count_i,
    input  logic                             fifo_full_i,
    output logic                             fifo_valid_o,
    output vq_fifo_entry_t                   fifo_entry_o,
    output logic                             fifo_drop_o,
    output logic                             busy_o
);

  localparam int unsigned ACC_W = 32;
  localparam int unsigned FIELD_W = MSG_BITS / PORT_COUNTS;
  localparam logic [FIELD_W-1:0] FIELD_HALF = FIELD_W'(1) << (FIELD_W - 1);

  // counters kept on the core side and never sent in a status entry
  localparam logic [PORT_COUNTS-1:0] CORE_COUNTS = (PORT_COUNTS'(1) << PORT_MESSAGES) |
                                                   (PORT_COUNTS'(1) << PORT_FIFO_FULL) |
                                                   (PORT_COUNTS'(1) << PORT_RESET);

  // message index. The abort comes after the last message of the port
  // reset's drain has taken its index, so the index restarts only for frames
  // taken after the reset.

  logic [31:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (abort_i) begin
      index_q <= '0;
    end else if (msg_valid_i) begin
      index_q <= index_q + 32'd1;
    end
  end

  // landing registers. The write stage is reset by the core reset and the
  // parser is not, so every bit from the parser passes one register before
  // it is used. A core reset near a clock edge can then make a message late
  // or lost, but never feed a changing value into the arbitration.

  logic                   land_valid_q;
  logic [   MSG_BITS-1:0] land_data_q;
  logic [           31:0] land_index_q;
  logic [PORT_COUNTS-1:0] land_count_q;

  always_ff @(posedge clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      land_valid_q <= 1'b0;
    end else begin
      land_valid_q <= msg_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_count_q <= '0;
    end else if (core_start_i) begin
      land_count_q <= '0;
    end else begin
      land_count_q <= frame_count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    land_data_q  <= msg_data_i;
    land_index_q <= index_q;
  end

  // frame counts waiting for room in the fifo. A status entry carries a
  // count whole, or 0x8000 of a larger one, so taking it off needs no wide
  // subtraction. The entry is taken off in the cycle it is written, one
  // cycle after the decision, so no status entry is decided in that cycle.

  logic [PORT_COUNTS-1:0][  ACC_W-1:0] acc_q;
  logic [PORT_COUNTS-1:0]              count_prev_q;
  logic [PORT_COUNTS-1:0][FIELD_W-1:0] field;
  logic [PORT_COUNTS-1:0][FIELD_W-1:0] sent;
  logic                                pending;
  logic                                status_out;
  logic                                write_msg;
  logic                                write_status;
  logic                                drop;

  always_comb begin
    pending = 1'b0;
    for (int i = 0; i < PORT_COUNTS; i++) begin
      field[i] = (acc_q[i][ACC_W-1:FIELD_W-1] != '0) ? FIELD_HALF : {1'b0, acc_q[i][FIELD_W-2:0]};
      pending  = pending || (acc_q[i] != '0);
    end
  end

  assign status_out   = fifo_valid_o && fifo_entry_o.is_status;
  assign sent         = fifo_entry_o.data;
  assign write_msg    = land_valid_q && !fifo_full_i;
  assign drop         = land_valid_q && fifo_full_i;
  assign write_status = !land_valid_q && pending && !status_out && !fifo_full_i;

  // The counts stay out of the core reset, so a count made while the core is
  // in reset waits here until the write stage runs again. Every count that
  // has left the parser when the reset is seen belongs to a frame that ended
  // before it, and is cleared like the core's counters. A whole count leaves
  // only what arrived since the decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q        <= '0;
      count_prev_q <= '0;
    end else begin
      count_prev_q <= land_count_q;
      for (int i = 0; i < PORT_COUNTS; i++) begin
        if (!CORE_COUNTS[i]) begin
          logic [ACC_W-1:0] kept;
          logic [ACC_W-1:0] taken;
          kept = acc_q[i] + ACC_W'(land_count_q[i]);
          if (sent[i][FIELD_W-1]) begin
            taken = {kept[ACC_W-1:FIELD_W-1] - 1'b1, kept[FIELD_W-2:0]};
          end else begin
            taken = ACC_W'(land_count_q[i]) + ACC_W'(count_prev_q[i]);
          end
          if (core_start_i) begin
            acc_q[i] <= '0;
          end else begin
            acc_q[i] <= status_out ? taken : kept;
          end
        end
      end
    end
  end

  // write stage

  always_ff @(posedge clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      fifo_valid_o <= 1'b0;
      fifo_drop_o  <= 1'b0;
    end else begin
      fifo_valid_o <= write_msg || write_status;
      fifo_drop_o  <= drop;
    end
  end

  // the entry is loaded whether or not the fifo has room, so the full check
  // drives only the valid bit
  always_ff @(posedge clk_i) begin
    if (land_valid_q) begin
      fifo_entry_o.is_status <= 1'b0;
      fifo_entry_o.index     <= land_index_q;
      fifo_entry_o.data      <= land_data_q;
    end else if (pending) begin
      fifo_entry_o.is_status <= 1'b1;
      fifo_entry_o.index     <= '0;
      fifo_entry_o.data      <= field;
    end
  end

  assign busy_o = land_valid_q || fifo_valid_o;

  `VQ_ASSERT(a_no_core_counts, clk_i, rst_ni, (frame_count_i & CORE_COUNTS) == '0)
  `VQ_ASSERT(a_count_kept_in_reset, clk_i, rst_ni,
             !wr_rst_ni && !core_start_i && (pending || land_count_q != '0) |=> pending)
  `VQ_ASSERT(
      a_core_fields_zero, clk_i, rst_ni,
      (acc_q[PORT_MESSAGES] == '0) && (acc_q[PORT_FIFO_FULL] == '0) && (acc_q[PORT_RESET] == '0))
  `VQ_ASSERT(a_start_clears, clk_i, rst_ni, core_start_i |=> !pending && (land_count_q == '0))
  `VQ_ASSERT(a_status_nonzero, clk_i, wr_rst_ni, write_status |-> field != '0)
  `VQ_ASSERT_KNOWN(a_fifo_valid_known, clk_i, wr_rst_ni, fifo_valid_o)
  `VQ_ASSERT_KNOWN(a_fifo_drop_known, clk_i, wr_rst_ni, fifo_drop_o)

endmodule
