`include "vq_assert.svh"

module vq_sketch
  import vq_pkg::*, vq_cfg_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vq_cfg_t      cfg_pending_i,
    input  logic         cfg_load_i,
    input  vq_slot_t     slot_i,
    output vq_slot_t     slot_o,
    output vq_tbl_resp_t tbl_resp_o,
    output logic         init_done_o,

    input logic [TOTAL_W-1:0] pre_restart_i
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned TAG_W = PANE_TAG_W;
  localparam int unsigned ROWS = SKETCH_ROWS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  // cycles after slot_i of the bank request, update stage and result
  localparam int unsigned RESULT_AT = LATENCY - 1;
  localparam int unsigned REQUEST_AT = RESULT_AT - 6;
  localparam int unsigned UPDATE_AT = REQUEST_AT + 4;
  localparam int unsigned LINE = RESULT_AT;

  typedef logic [ROWS-1:0][31:0] seeds_t;

  // active configuration, the fields this unit reads
  seeds_t       seed_q;
  vq_key_mode_e key_mode_q;
  seeds_t       seed;
  vq_key_mode_e key_mode;

  assign seed     = slot_i.epoch ? cfg_pending_i.seed : seed_q;
  assign key_mode = slot_i.epoch ? cfg_pending_i.key_mode : key_mode_q;

  // The active copy loads the slot's own selection, so the epoch bit drives
  // only the one multiplexer in front of the hash.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q     <= '0;
      key_mode_q <= KEY_SYMBOL;
    end else if (cfg_load_i) begin
      seed_q     <= cfg_pending_i.seed;
      key_mode_q <= cfg_pending_i.key_mode;
    end else begin
      seed_q     <= seed;
      key_mode_q <= key_mode;
    end
  end

  // slot classes
  logic bank_ready;
  logic counted;
  logic table_read;
  logic column_in_range;

  assign counted = (slot_i.kind == SLOT_EVENT) && (slot_i.cause == CAUSE_NONE) &&
                   (slot_i.msg.msg_type != MSG_HEARTBEAT) && !slot_i.op.second;
  assign table_read = (slot_i.kind == SLOT_COMMAND) && (slot_i.cmd.op == CMD_TABLE_READ) &&
                      (slot_i.cmd.table_id == TBL_SKETCH);
  assign column_in_range = (32'(slot_i.cmd.data[31:16]) < SKETCH_WIDTH);

  // current pane, and the offset that restarts the sketch banks alone; empty
  // slots carry no pane, so they and the scrubbers take the last one
  logic [TAG_W-1:0] pane_q;
  logic [TAG_W-1:0] pane;
  logic             pane_ahead;
  logic [TAG_W-1:0] offset_q;
  logic [TAG_W-1:0] offset;

  assign pane_ahead = TAG_W'(slot_i.pane[TAG_W-1:0] - pane_q) < TAG_W'(1 << (TAG_W - 1));
  assign pane = (slot_i.kind != SLOT_EMPTY) ? slot_i.pane[TAG_W-1:0] : pane_q;
  assign offset = slot_i.restart_sketch ? offset_q + TAG_W'(PANES) : offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pane_q   <= '0;
      offset_q <= '0;
    end else begin
      pane_q   <= pane;
      offset_q <= offset;
    end
  end

  // Column hash over two stages. The odd seeds are taken as radix-4 Booth
  // digits, each adding the key times +1, +2, -1, -2 or nothing at weight
  // 4^j, and the ones that complete the negative multiples make one more
  // partial product. The first stage selects the key and decodes the digits,
  // the second forms the 17 partial products, reduces them to two words and
  // adds them. The lowest digit of an odd seed is +1 or -1.
  localparam int unsigned KEY_W = 32;
  localparam int unsigned DIGITS = KEY_W / 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_W = KEY_W / HALVES;

  logic [KEY_W-1:0]             key;
  logic [ ROWS-1:0][DIGITS-1:0] plus_one;
  logic [ ROWS-1:0][DIGITS-1:1] plus_two;
  logic [ ROWS-1:0][DIGITS-1:0] minus_one;
  logic [ ROWS-1:0][DIGITS-1:1] minus_two;

  assign key = {
    slot_i.msg.participant,
    (key_mode == KEY_SESSION) ? {8'd0, slot_i.msg.session} : slot_i.msg.symbol
  };

  // digit j of an odd seed comes from its bits 2j+1 to 2j-1
  always_comb begin
    logic [KEY_W:0] extended;
    logic [    2:0] window;
    for (int r = 0; r < ROWS; r++) begin
      extended = {seed[r] | 32'd1, 1'b0};
      for (int j = 0; j < DIGITS; j++) begin
        window = extended[2*j+:3];
        plus_one[r][j] = (window == 3'b001) || (window == 3'b010);
        minus_one[r][j] = (window == 3'b101) || (window == 3'b110);
      end
      for (int j = 1; j < DIGITS; j++) begin
        window = extended[2*j+:3];
        plus_two[r][j] = (window == 3'b011);
        minus_two[r][j] = (window == 3'b100);
      end
    end
  end

  logic                h1_valid_q;
  logic                h1_counted_q;
  logic [SKETCH_W-1:0] h1_column_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h1_valid_q   <= 1'b0;
      h1_counted_q <= 1'b0;
    end else begin
      h1_valid_q   <= bank_ready && (counted || (table_read && column_in_range));
      h1_counted_q <= bank_ready && counted;
    end
  end

  always_ff @(posedge clk_i) begin
    h1_column_q <= slot_i.cmd.data[16+:SKETCH_W];
  end

  // A key bit or a digit select meets up to 32 partial product bits in a
  // row, and synthesis leaves such a net unbuffered. Each row therefore
  // takes the key, its complement and the selects from registers of its
  // own, one set for the low and one for the high half of the product, so
  // that no register meets more than 16 bits. The copies are kept apart
  // because synthesis joins equal and complementary registers, and the
  // selects of +1 and -1 are complements in the lowest digit.
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    // key bits and digits that reach this half, and the first digit whose
    // weight lies in it
    localparam int unsigned BITS = (h + 1) * HALF_W;
    localparam int unsigned REACH = BITS / 2;
    localparam int unsigned FIRST = h * HALF_W / 2;

    (* keep *)
    logic [ROWS-1:0][ BITS-1:0] key_q;
    (* keep *)
    logic [ROWS-1:0][ BITS-1:0] key_inverse_q;
    (* keep *)
    logic [ROWS-1:0][REACH-1:0] plus_one_q;
    (* keep *)
    logic [ROWS-1:0][REACH-1:1] plus_two_q;
    (* keep *)
    logic [ROWS-1:0][REACH-1:0] minus_one_q;
    (* keep *)
    logic [ROWS-1:0][REACH-1:1] minus_two_q;

    always_ff @(posedge clk_i) begin
      for (int r = 0; r < ROWS; r++) begin
        key_q[r]         <= key[BITS-1:0];
        key_inverse_q[r] <= ~key[BITS-1:0];
        plus_one_q[r]    <= plus_one[r][REACH-1:0];
        plus_two_q[r]    <= plus_two[r][REACH-1:1];
        minus_one_q[r]   <= minus_one[r][REACH-1:0];
        minus_two_q[r]   <= minus_two[r][REACH-1:1];
      end
    end

    // this half of every partial product
    logic [ROWS-1:0][DIGITS:0][HALF_W-1:0] bits;

    always_comb begin
      logic [ BITS-1:0]           twice;
      logic [ BITS-1:0]           twice_inverse;
      logic [REACH-1:0][BITS-1:0] multiple;
      bits = '0;
      for (int r = 0; r < ROWS; r++) begin
        twice = {key_q[r][BITS-2:0], 1'b0};
        twice_inverse = {key_inverse_q[r][BITS-2:0], 1'b1};
        for (int j = 0; j < REACH; j++) begin
          multiple[j] = ({BITS{plus_one_q[r][j]}} & key_q[r]) |
                        ({BITS{minus_one_q[r][j]}} & key_inverse_q[r]);
        end
        for (int j = 1; j < REACH; j++) begin
          multiple[j] = multiple[j] | ({BITS{plus_two_q[r][j]}} & twice) |
                        ({BITS{minus_two_q[r][j]}} & twice_inverse);
        end
        for (int j = 0; j < REACH; j++) begin
          bits[r][j] = HALF_W'((multiple[j] << (2 * j)) >> (BITS - HALF_W));
        end
        for (int j = FIRST; j < REACH; j++) begin
          bits[r][DIGITS][2*j-h*HALF_W] = minus_one_q[r][j];
        end
        for (int j = (FIRST > 0) ? FIRST : 1; j < REACH; j++) begin
          bits[r][DIGITS][2*j-h*HALF_W] = bits[r][DIGITS][2*j-h*HALF_W] || minus_two_q[r][j];
        end
      end
    end
  end

  logic [ROWS-1:0][SKETCH_W-1:0] column;

  for (genvar r = 0; r < ROWS; r++) begin : g_hash
    logic [ DIGITS:0][KEY_W-1:0] partial;
    logic [KEY_W-1:0]            sum;
    logic [KEY_W-1:0]            carry;
    logic [KEY_W-1:0]            product;
    logic                        carry_out;
    logic                        unused_product;

    for (genvar h = 0; h < HALVES; h++) begin : g_join
      for (genvar j = 0; j <= DIGITS; j++) begin : g_partial
        assign partial[j][h*HALF_W+:HALF_W] = g_half[h].bits[r][j];
      end
    end

    vq_carry_save #(
        .WIDTH(KEY_W),
        .ROWS (DIGITS + 1)
    ) u_reduce (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .rows_i (partial),
        .sum_o  (sum),
        .carry_o(carry)
    );

    vq_prefix_adder #(
        .WIDTH(KEY_W)
    ) u_add (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .left_i (sum),
        .right_i(carry),
        .carry_i(1'b0),
        .sum_o  (product),
        .carry_o(carry_out)
    );

    assign column[r] = h1_counted_q ? product[KEY_W-1-:SKETCH_W] : h1_column_q;
    assign unused_product = ^{carry_out, product[KEY_W-SKETCH_W-1:0]};
  end

  // The pane registers hold the slot's pane and offset in this cycle, so the
  // pane of the bank access is added from them.
  logic [TAG_W-1:0] access_pane;

  assign access_pane = pane_q + offset_q;

  // row banks in lockstep, counting in the offset panes
  logic [   ROWS-1:0][PANE_COUNT_W-1:0] base;
  logic [   ROWS-1:0]                   link;
  logic [   ROWS-1:0]                   inc;
  logic [   ROWS-1:0]                   upd_valid;
  logic [   ROWS-1:0]                   res_valid;
  logic [   ROWS-1:0][       TAG_W-1:0] res_tag;
  logic [   ROWS-1:0][     TOTAL_W-1:0] res_total;
  logic [   ROWS-1:0]                   row_ready;

  // the restart bound joins the totals at the banks' sum stage; table reads
  // and uncounted slots add nothing
  logic [TOTAL_W-1:0]                   bias;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic [0:0][PANES-1:0][PANE_COUNT_W-1:0] upd_pane;

    vq_window_bank #(
        .KEYS (SKETCH_WIDTH),
        .LANES(1)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_valid_i(h1_valid_q),
        .req_key_i  (column[r]),
        .pane_i     (access_pane),
        .base_o     (base[r]),
        .link_o     (link[r]),
        .inc_i      (inc[r]),
        .bias_i     (bias),
        .upd_valid_o(upd_valid[r]),
        .upd_pane_o (upd_pane),
        .res_valid_o(res_valid[r]),
        .res_tag_o  (res_tag[r]),
        .res_total_o(res_total[r]),
        .init_done_o(row_ready[r])
    );
  end

  assign bank_ready = &row_ready;

  // init done, registered a cycle after the banks
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= bank_ready;
    end
  end

  assign init_done_o = init_done_q;

  // conservative update: a row is incremented when its current-pane counter
  // is the smallest; the comparisons are made for both outcomes of the
  // previous event's increment, which is selected one cycle later
  logic [ROWS-1:0][ROWS-1:0] at_most;
  logic [ROWS-1:0][ROWS-1:0] below;
  logic [ROWS-1:0][ROWS-1:0] at_most_plus1;
  logic [ROWS-1:0][ROWS-1:0] at_most_q;
  logic [ROWS-1:0][ROWS-1:0] below_q;
  logic [ROWS-1:0][ROWS-1:0] at_most_plus1_q;
  logic [ROWS-1:0]           link_q;
  logic [ROWS-1:0]           inc_q;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int s = 0; s < ROWS; s++) begin
        at_most[r][s] = (base[r] <= base[s]);
        below[r][s] = (base[r] < base[s]);
        at_most_plus1[r][s] = ({1'b0, base[r]} <= ({1'b0, base[s]} + (PANE_COUNT_W + 1)'(1)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    at_most_q       <= at_most;
    below_q         <= below;
    at_most_plus1_q <= at_most_plus1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= '0;
      inc_q  <= '0;
    end else begin
      link_q <= link;
      inc_q  <= inc;
    end
  end

  // Slot information along the pipeline. The slot line has no reset, so a
  // stage that no slot has reached since reset is passed on as an empty slot.
  logic     [LINE-1:0]              live_line_q;
  logic     [LINE-1:0]              counted_line_q;
  logic     [LINE-1:0]              read_line_q;
  logic     [LINE-1:0]              range_line_q;
  logic     [LINE-1:0][  ROW_W-1:0] row_line_q;
  logic     [LINE-1:0][  TAG_W-1:0] tag_line_q;
  logic     [LINE-1:0][TOTAL_W-1:0] pre_line_q;
  vq_slot_t [LINE-1:0]              slot_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_line_q    <= '0;
      counted_line_q <= '0;
      read_line_q    <= '0;
    end else begin
      live_line_q    <= {live_line_q[LINE-2:0], 1'b1};
      counted_line_q <= {counted_line_q[LINE-2:0], bank_ready && counted};
      read_line_q    <= {read_line_q[LINE-2:0], table_read};
    end
  end

  always_ff @(posedge clk_i) begin
    range_line_q <= {range_line_q[LINE-2:0], bank_ready && column_in_range};
    row_line_q   <= {row_line_q[LINE-2:0], slot_i.cmd.data[ROW_W-1:0]};
    tag_line_q   <= {tag_line_q[LINE-2:0], pane};
    pre_line_q   <= {pre_line_q[LINE-2:0], pre_restart_i};
    slot_line_q  <= {slot_line_q[LINE-2:0], slot_i};
  end

  assign bias = counted_line_q[UPDATE_AT-1] ? pre_line_q[UPDATE_AT-1] : '0;

  // decision, one cycle after the comparisons
  logic [ROWS-1:0] carry;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      carry[r] = link_q[r] && inc_q[r];
    end
    for (int r = 0; r < ROWS; r++) begin
      inc[r] = counted_line_q[UPDATE_AT-1];
      for (int s = 0; s < ROWS; s++) begin
        if (s != r) begin
          if (carry[r] == carry[s]) begin
            inc[r] = inc[r] && at_most_q[r][s];
          end else if (carry[r]) begin
            inc[r] = inc[r] && below_q[r][s];
          end else begin
            inc[r] = inc[r] && at_most_plus1_q[r][s];
          end
        end
      end
    end
  end

  // estimate, the smallest biased total
  logic [ROWS-1:0]    smallest;
  logic [TOTAL_W-1:0] estimate;

  always_comb begin
    estimate = '0;
    for (int r = 0; r < ROWS; r++) begin
      smallest[r] = 1'b1;
      for (int s = 0; s < ROWS; s++) begin
        if (s < r) begin
          smallest[r] = smallest[r] && (res_total[r] < res_total[s]);
        end else if (s > r) begin
          smallest[r] = smallest[r] && (res_total[r] <= res_total[s]);
        end
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      if (smallest[r]) begin
        estimate = res_total[r];
      end
    end
  end

  vq_slot_t                  slot_q;
  logic                      read_valid_q;
  logic     [TBL_DATA_W-1:0] read_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_line_q[RESULT_AT-1];
    end
  end

  // The output slot is loaded empty on the two edges that the reset
  // synchronizer gives before it releases the core. It has no reset of its
  // own, because the library's only flop with one cannot drive the slot's load.
  always_ff @(posedge clk_i) begin
    slot_q               <= live_line_q[LINE-1] ? slot_line_q[LINE-1] : '0;
    slot_q.pair_estimate <= counted_line_q[RESULT_AT-1] ? estimate : '0;
    read_data_q          <= '0;
    if (range_line_q[RESULT_AT-1]) begin
      read_data_q[31:0]  <= res_total[row_line_q[RESULT_AT-1]];
      read_data_q[63:32] <= 32'(tag_line_q[RESULT_AT-1]);
    end
  end

  assign slot_o = slot_q;

  always_comb begin
    tbl_resp_o       = '0;
    tbl_resp_o.valid = read_valid_q;
    tbl_resp_o.data  = read_data_q;
  end

  `VQ_ASSERT_KNOWN(a_sketch_kind_known, clk_i, rst_ni, slot_i.kind)
  `VQ_ASSERT_NEVER(a_sketch_event_in_init, clk_i, rst_ni, counted && !bank_ready)
  `VQ_ASSERT(a_sketch_rows_lockstep, clk_i, rst_ni,
             ((res_valid == '0) || (res_valid == '1)) && ((upd_valid == '0) || (upd_valid == '1)))
  `VQ_ASSERT(
      a_sketch_result_aligned, clk_i, rst_ni,
      res_valid[0] == (counted_line_q[RESULT_AT-1] || (read_line_q[RESULT_AT-1] && range_line_q[RESULT_AT-1])))
  `VQ_ASSERT(
      a_sketch_update_aligned, clk_i, rst_ni,
      upd_valid[0] == (counted_line_q[RESULT_AT-2] || (read_line_q[RESULT_AT-2] && range_line_q[RESULT_AT-2])))
  // at least one row of a counted event is incremented
  `VQ_ASSERT(a_sketch_one_row_counts, clk_i, rst_ni, counted_line_q[UPDATE_AT-1] |-> (inc != '0))
  `VQ_ASSERT_NEVER(a_sketch_pane_behind, clk_i, rst_ni, (slot_i.kind != SLOT_EMPTY) && !pane_ahead)
  // a new seed or key mode must restart the sketch
  `VQ_ASSERT(
      a_sketch_restart_on_new_hash, clk_i, rst_ni,
      (slot_i.epoch && ((cfg_pending_i.seed != seed_q) || (cfg_pending_i.key_mode != key_mode_q))) |-> slot_i.restart_sketch)

endmodule
