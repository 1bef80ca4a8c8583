`include "vq_assert.svh"

module vq_book_header
  import vq_pkg::*;
  import vq_cfg_pkg::*;
  import vq_book_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  vq_hdr_op_t              op_i,
    input  logic       [      31:0] grace_i,
    input  vq_best_t                best_i,
    input  logic                    agg_overflow_i,
    input  logic                    overflow_full_i,
    output vq_bbo_t                 bbo_before_o,
    output vq_bbo_t                 bbo_after_o,
    output logic                    suspect_o,
    output logic                    suspect_pulse_o,
    output logic                    crossed_pulse_o,
    output logic                    agg_overflow_o,
    output logic                    overflow_full_o,
    input  logic                    read_valid_i,
    input  logic       [RESP_W-1:0] read_data_i,
    output logic       [RESP_W-1:0] resp_data_o
);

  localparam int unsigned HDR_BITS = $bits(vq_header_t);

  function automatic vq_header_t merge(
      input vq_header_t base, input logic write, input logic [SYMBOL_W-1:0] write_symbol,
      input vq_header_t written, input logic [SYMBOL_W-1:0] symbol);
    return (write && (write_symbol == symbol)) ? written : base;
  endfunction

  vq_hdr_op_t op1_q;
  vq_hdr_op_t op2_q;
  vq_hdr_op_t op3_q;
  vq_hdr_op_t op4_q;
  vq_hdr_op_t op5_q;
  logic [5:1] live_q;
  vq_hdr_op_t op5;
  logic write6_q;
  logic write7_q;
  logic write8_q;
  logic [SYMBOL_W-1:0] symbol6_q;
  logic [SYMBOL_W-1:0] symbol7_q;
  logic [SYMBOL_W-1:0] symbol8_q;
  vq_header_t hdr3_q;
  vq_header_t hdr4_q;
  vq_header_t hdr5_q;
  vq_header_t new6_q;
  vq_header_t new7_q;
  vq_header_t new8_q;

  function automatic vq_hdr_op_t gate(input vq_hdr_op_t op, input logic live);
    vq_hdr_op_t gated;
    gated = op;
    if (!live) begin
      gated.kind = HDR_NONE;
      gated.report = 1'b0;
      gated.reject = 1'b0;
      gated.symbol_read = 1'b0;
    end
    return gated;
  endfunction

  always_comb begin
    op5 = gate(op5_q, live_q[5]);
  end

  // header ram, written four cycles after its read
  logic [HDR_BITS-1:0] hdr_rdata;

  vq_ram_1r1w #(
      .WIDTH       (HDR_BITS),
      .DEPTH       (SYMBOLS),
      .READ_LATENCY(2)
  ) u_header_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write6_q),
      .waddr_i(symbol6_q),
      .wdata_i(new6_q),
      .re_i   ((op_i.kind == HDR_READ) || (op_i.kind == HDR_OP)),
      .raddr_i(op_i.symbol),
      .rdata_o(hdr_rdata)
  );

  // merge what the ram has not seen yet, oldest first
  vq_header_t hdr2;
  vq_header_t hdr3;
  vq_header_t hdr4;

  always_comb begin
    hdr2 = vq_header_t'(hdr_rdata);
    hdr2 = merge(hdr2, write8_q, symbol8_q, new8_q, op2_q.symbol);
    hdr2 = merge(hdr2, write7_q, symbol7_q, new7_q, op2_q.symbol);
    hdr2 = merge(hdr2, write6_q, symbol6_q, new6_q, op2_q.symbol);
    hdr3 = merge(hdr3_q, write6_q, symbol6_q, new6_q, op3_q.symbol);
    hdr4 = merge(hdr4_q, write6_q, symbol6_q, new6_q, op4_q.symbol);
  end

  // Stream time elapsed since the crossing, against the state before the previous
  // operation and against that operation itself in case it is the one that crossed.
  // The header written at stage 6 next cycle comes from the operation at stage 5 now, so
  // the merge in front of the difference is chosen a cycle early.
  // The select is registered once per slice of the time, so that no single flop drives
  // the whole word. The copies are kept apart, because synthesis merges equal registers.
  localparam int unsigned SINCE_SLICES = 4;
  localparam int unsigned SINCE_SLICE_W = TIME_W / SINCE_SLICES;

  (* keep *)
  logic [SINCE_SLICES-1:0] held_from_write4_q;
  logic [TIME_W-1:0] since4;
  logic [TIME_W:0] elapsed_held5_q;
  logic [TIME_W:0] elapsed_prev5_q;

  always_comb begin
    for (int s = 0; s < SINCE_SLICES; s++) begin
      since4[s*SINCE_SLICE_W+:SINCE_SLICE_W] = held_from_write4_q[s] ?
          new6_q.crossing.since[s*SINCE_SLICE_W+:SINCE_SLICE_W] :
          hdr4_q.crossing.since[s*SINCE_SLICE_W+:SINCE_SLICE_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_from_write4_q <= '0;
    end else begin
      held_from_write4_q <= {SINCE_SLICES{((op5.kind == HDR_OP) || (op5.kind == HDR_CLEAR)) &&
          (op5.symbol == op3_q.symbol)}};
    end
  end

  // stage 5, the operation's own result
  logic prev_writes;
  vq_header_t prior;
  vq_bbo_t after_bbo;
  vq_cross_t after_cross;
  logic [TIME_W:0] elapsed;
  logic crossed;
  logic check;
  logic past_grace;
  logic cross_fault;
  logic cross_new;
  logic [SYMBOLS-1:0] suspect_q;
  logic suspect_write6_q;
  logic suspect_value6_q;
  logic [SUSPECT_GROUPS-1:0] suspect_group6_q;
  logic [SUSPECT_GROUP_W-1:0] suspect_bit6_q;
  (* keep *)
  logic [SUSPECT_GROUPS-1:0] suspect_copy6_q;
  logic suspect_read5_q;
  logic suspect_before;
  logic suspect_after;
  logic causes;
  logic cross_new6_q;

  assign prev_writes = write6_q && (symbol6_q == op5.symbol);
  assign prior = prev_writes ? new6_q : hdr5_q;
  assign elapsed = (prev_writes && cross_new6_q) ? elapsed_prev5_q : elapsed_held5_q;

  always_comb begin
    after_bbo = prior.bbo;
    if (op5.kind == HDR_OP) begin
      if (op5.side == SIDE_BID) begin
        after_bbo.bid_valid = best_i.valid;
        after_bbo.bid = best_i.price;
      end else begin
        after_bbo.ask_valid = best_i.valid;
        after_bbo.ask = best_i.price;
      end
    end
  end

  // the first half of a replace leaves the crossing state alone
  assign crossed = after_bbo.bid_valid && after_bbo.ask_valid && (after_bbo.bid >= after_bbo.ask);
  assign check = (op5.kind == HDR_OP) && !op5.replace_first;
  assign past_grace = !elapsed[TIME_W] && ((elapsed[TIME_W-1:32] != '0) || gt32(
      elapsed[31:0], grace_i
  ));
  assign cross_fault = check && crossed && prior.crossing.valid && past_grace;
  assign cross_new = check && crossed && !prior.crossing.valid;

  always_comb begin
    if (!check) begin
      after_cross = prior.crossing;
    end else if (!crossed) begin
      after_cross = '0;
    end else if (prior.crossing.valid) begin
      after_cross = prior.crossing;
    end else begin
      after_cross = '{valid: 1'b1, since: op5.time_ns};
    end
  end

  // The flag is read a stage early, with the write landing in that cycle forwarded. The
  // flags are written a cycle late, so the flag written last is forwarded again here.
  //
  // The write is registered as a one-hot group of flags, a one-hot flag within the group
  // and a copy of the value for each group, so that no register drives every flag. The
  // copies are kept apart, because synthesis merges equal registers.
  assign suspect_before = (suspect_write6_q && (symbol6_q == op5.symbol)) ? suspect_value6_q :
      suspect_read5_q;
  assign causes = op5.reject || cross_fault ||
      ((op5.kind == HDR_OP) && (agg_overflow_i || overflow_full_i));
  assign suspect_after = (op5.kind == HDR_CLEAR) ? 1'b0 : (suspect_before || causes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suspect_write6_q <= 1'b0;
      suspect_value6_q <= 1'b0;
      suspect_read5_q <= 1'b0;
      suspect_group6_q <= '0;
      suspect_bit6_q <= '0;
      suspect_copy6_q <= '0;
      suspect_q <= '0;
    end else begin
      suspect_write6_q <= op5.kind != HDR_NONE;
      suspect_value6_q <= suspect_after;
      suspect_read5_q <= (suspect_write6_q && (symbol6_q == op4_q.symbol)) ? suspect_value6_q :
          suspect_q[op4_q.symbol];
      suspect_group6_q <= (op5.kind != HDR_NONE) ?
          SUSPECT_GROUPS'(1) << (op5.symbol >> SUSPECT_IDX_W) : '0;
      suspect_bit6_q <= SUSPECT_GROUP_W'(1) << op5.symbol[SUSPECT_IDX_W-1:0];
      suspect_copy6_q <= {SUSPECT_GROUPS{suspect_after}};
      for (int g = 0; g < SUSPECT_GROUPS; g++) begin
        for (int i = 0; i < SUSPECT_GROUP_W; i++) begin
          if (suspect_group6_q[g] && suspect_bit6_q[i]) begin
            suspect_q[SUSPECT_GROUP_W*g+i] <= suspect_copy6_q[g];
          end
        end
      end
    end
  end

  // stage 6 outputs
  vq_header_t new5;
  logic [RESP_W-1:0] symbol_data;

  assign new5 = (op5.kind == HDR_CLEAR) ? '0 : '{bbo: after_bbo, crossing: after_cross};

  always_comb begin
    symbol_data = '0;
    if (op5.symbol_read) begin
      symbol_data[1] = suspect_before;
      symbol_data[8] = prior.bbo.bid_valid;
      symbol_data[9] = prior.bbo.ask_valid;
      symbol_data[63:32] = prior.bbo.bid;
      symbol_data[95:64] = prior.bbo.ask;
      symbol_data[96] = prior.crossing.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      write6_q <= 1'b0;
      write7_q <= 1'b0;
      write8_q <= 1'b0;
      suspect_o <= 1'b0;
      suspect_pulse_o <= 1'b0;
      crossed_pulse_o <= 1'b0;
      agg_overflow_o <= 1'b0;
      overflow_full_o <= 1'b0;
      cross_new6_q <= 1'b0;
    end else begin
      live_q <= {live_q[4:1], op_i.kind != HDR_NONE};
      write6_q <= (op5.kind == HDR_OP) || (op5.kind == HDR_CLEAR);
      write7_q <= write6_q;
      write8_q <= write7_q;
      suspect_o <= op5.report && suspect_after;
      suspect_pulse_o <= (op5.kind != HDR_NONE) && causes && !suspect_before;
      crossed_pulse_o <= cross_fault;
      agg_overflow_o <= (op5.kind == HDR_OP) && agg_overflow_i;
      overflow_full_o <= (op5.kind == HDR_OP) && overflow_full_i;
      cross_new6_q <= cross_new;
    end
  end

  always_ff @(posedge clk_i) begin
    op1_q <= op_i;
    op2_q <= op1_q;
    op3_q <= op2_q;
    op4_q <= op3_q;
    op5_q <= op4_q;
    symbol6_q <= op5.symbol;
    symbol7_q <= symbol6_q;
    symbol8_q <= symbol7_q;
    hdr3_q <= hdr2;
    hdr4_q <= hdr3;
    hdr5_q <= hdr4;
    elapsed_held5_q <= sub64(op4_q.time_ns, since4);
    elapsed_prev5_q <= sub64(op4_q.time_ns, op5.time_ns);
    new6_q <= new5;
    new7_q <= new6_q;
    new8_q <= new7_q;
    bbo_before_o <= op5.report ? prior.bbo : '0;
    bbo_after_o <= op5.report ? after_bbo : '0;
    resp_data_o <= read_valid_i ? (read_data_i | symbol_data) : '0;
  end

`ifndef SYNTHESIS
  logic merge_known;

  // every header that is written or merged belongs to a known symbol
  always_comb begin
    merge_known = 1'b1;
    if (write6_q && $isunknown(symbol6_q)) merge_known = 1'b0;
    if (write7_q && $isunknown(symbol7_q)) merge_known = 1'b0;
    if (write8_q && $isunknown(symbol8_q)) merge_known = 1'b0;
  end

  `VQ_ASSERT(a_merge_known, clk_i, rst_ni, merge_known)
`endif
  `VQ_ASSERT(a_before_known, clk_i, rst_ni,
             ((op5.kind == HDR_OP) || (op5.kind == HDR_READ)) |-> !$isunknown(prior))
  `VQ_ASSERT(a_suspect_write, clk_i, rst_ni, (suspect_group6_q != '0) == suspect_write6_q)
  `VQ_ASSERT(a_time_order, clk_i, rst_ni,
             ((op5.kind == HDR_OP) && prior.crossing.valid) |-> !elapsed[TIME_W])

endmodule
