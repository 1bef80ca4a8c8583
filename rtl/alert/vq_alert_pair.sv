`include "vq_assert.svh"

module vq_alert_pair
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // stage 1
    input  logic                        event_i,
    input  logic                        read_i,
    input  vq_pair_index_t              index_i,
    input  logic                        restart_i,
    // stage 6
    output logic           [PAIR_FWD:1] source_o,
    output logic                        bit_o,
    // stage 8
    input  logic                        bit_i,
    output logic                        init_done_o
);

  typedef struct packed {
    logic                  live;
    logic                  write;
    logic                  event_op;
    vq_pair_index_t        index;
    logic [PAIR_TAG_W-1:0] tag;
    logic [PAIR_FWD:1]     key_source;
    logic [PAIR_FWD:1]     row_source;
  } lane_t;

  typedef struct packed {
    logic [PAIR_TAG_W-1:0]    tag;
    logic [PAIR_ROW_BITS-1:0] bits;
  } word_t;

  // initialization sweep and background scrubber
  logic                  sweep_q;
  logic [PAIR_ROW_W-1:0] sweep_row_q;
  logic [PAIR_ROW_W-1:0] scrub_row_q;
  logic                  scrub;

  assign scrub = !sweep_q && !event_i && !read_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_row_q <= '0;
      scrub_row_q <= '0;
    end else begin
      if (sweep_q) begin
        sweep_row_q <= sweep_row_q + 1'b1;
        if (sweep_row_q == PAIR_ROW_W'(PAIR_ROWS - 1)) begin
          sweep_q <= 1'b0;
        end
      end
      if (scrub) begin
        scrub_row_q <= scrub_row_q + 1'b1;
      end
    end
  end

  assign init_done_o = !sweep_q;

  // row generation, advanced by every sketch restart. A row whose tag differs
  // from the slot's tag reads as all zero, so a restart clears every bit at once;
  // the scrubber rewrites each row well before the tag can wrap.
  logic [PAIR_TAG_W-1:0] tag_q;
  logic [PAIR_TAG_W-1:0] tag;

  assign tag = restart_i ? tag_q + 1'b1 : tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= tag;
    end
  end

  // stage 1: nearest older slot on the same key and on the same row
  lane_t                       lane_q  [STAGE_READ+1:STAGE_QUEUE];
  vq_pair_index_t              index;
  logic           [PAIR_FWD:1] key_hit;
  logic           [PAIR_FWD:1] row_hit;
  lane_t                       lane;

  assign index = scrub ? '{row: scrub_row_q, offset: '0} : index_i;

  always_comb begin
    for (int d = 1; d <= PAIR_FWD; d++) begin
      key_hit[d] = lane_q[STAGE_READ+d].event_op && lane_q[STAGE_READ+d].index == index &&
          lane_q[STAGE_READ+d].tag == tag;
      row_hit[d] = lane_q[STAGE_READ+d].write && lane_q[STAGE_READ+d].index.row == index.row &&
          lane_q[STAGE_READ+d].tag == tag;
    end
    lane.live = !sweep_q;
    lane.write = event_i || scrub;
    lane.event_op = event_i;
    lane.index = index;
    lane.tag = tag;
    lane.key_source = key_hit & (~key_hit + 1'b1);
    lane.row_source = row_hit & (~row_hit + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = STAGE_READ + 1; k <= STAGE_QUEUE; k++) begin
        lane_q[k] <= '0;
      end
    end else begin
      lane_q[STAGE_READ+1] <= lane;
      for (int k = STAGE_READ + 2; k <= STAGE_QUEUE; k++) begin
        lane_q[k] <= lane_q[k-1];
      end
    end
  end

  // bit ram
  logic write;
  logic [PAIR_ROW_W-1:0] write_row;
  word_t write_word;
  word_t read_word;

  vq_ram_1r1w #(
      .WIDTH       (PAIR_WORD_W),
      .DEPTH       (PAIR_ROWS),
      .READ_LATENCY(2)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_row),
      .wdata_i(write_word),
      .re_i   (!sweep_q),
      .raddr_i(index.row),
      .rdata_o(read_word)
  );

  // stage 3: tag check and bit select
  localparam int unsigned STAGE_DATA = STAGE_READ + 2;

  logic [PAIR_ROW_BITS-1:0] ram_row;
  logic [PAIR_ROW_BITS-1:0] ram_row_q[ STAGE_DATA+1:STAGE_QUEUE];
  logic                     ram_bit_q[STAGE_DATA+1:STAGE_GATHER];

  assign ram_row = (lane_q[STAGE_DATA].live && read_word.tag == lane_q[STAGE_DATA].tag) ?
      read_word.bits : '0;

  always_ff @(posedge clk_i) begin
    ram_row_q[STAGE_DATA+1] <= ram_row;
    ram_bit_q[STAGE_DATA+1] <= ram_row[lane_q[STAGE_DATA].index.offset];
    for (int k = STAGE_DATA + 2; k <= STAGE_GATHER; k++) begin
      ram_bit_q[k] <= ram_bit_q[k-1];
    end
    for (int k = STAGE_DATA + 2; k <= STAGE_QUEUE; k++) begin
      ram_row_q[k] <= ram_row_q[k-1];
    end
  end

  assign source_o = lane_q[STAGE_GATHER].key_source;
  assign bit_o = ram_bit_q[STAGE_GATHER];

  // stage 8: row forwarded from the nearest older writer, then written back
  logic [PAIR_ROW_BITS-1:0] row_out_q[STAGE_QUEUE+1:STAGE_QUEUE+PAIR_FWD];
  logic [PAIR_ROW_BITS-1:0] row_in;
  logic [PAIR_ROW_BITS-1:0] row_out;

  always_comb begin
    row_in = (|lane_q[STAGE_QUEUE].row_source) ? '0 : ram_row_q[STAGE_QUEUE];
    for (int d = 1; d <= PAIR_FWD; d++) begin
      if (lane_q[STAGE_QUEUE].row_source[d]) begin
        row_in = row_in | row_out_q[STAGE_QUEUE+d];
      end
    end
    row_out = row_in;
    if (lane_q[STAGE_QUEUE].event_op) begin
      row_out[lane_q[STAGE_QUEUE].index.offset] = bit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    row_out_q[STAGE_QUEUE+1] <= row_out;
    for (int k = STAGE_QUEUE + 2; k <= STAGE_QUEUE + PAIR_FWD; k++) begin
      row_out_q[k] <= row_out_q[k-1];
    end
  end

  always_comb begin
    if (sweep_q) begin
      write = 1'b1;
      write_row = sweep_row_q;
      write_word = '0;
    end else begin
      write = lane_q[STAGE_QUEUE].write;
      write_row = lane_q[STAGE_QUEUE].index.row;
      write_word = '{tag: lane_q[STAGE_QUEUE].tag, bits: row_out};
    end
  end

  `VQ_ASSERT_NEVER(a_pair_write_in_sweep, clk_i, rst_ni, sweep_q && lane_q[STAGE_QUEUE].write)
  `VQ_ASSERT_NEVER(a_pair_event_in_sweep, clk_i, rst_ni, sweep_q && event_i)
  `VQ_ASSERT(a_pair_key_source_onehot, clk_i, rst_ni, $onehot0(lane.key_source))
  `VQ_ASSERT(a_pair_row_source_onehot, clk_i, rst_ni, $onehot0(lane.row_source))
  `VQ_ASSERT_KNOWN(a_pair_bit_known, clk_i, rst_ni, lane_q[STAGE_GATHER].event_op ? bit_o : 1'b0)
  `VQ_ASSERT_KNOWN(a_pair_write_known, clk_i, rst_ni, write ? write_word : '0)

endmodule
