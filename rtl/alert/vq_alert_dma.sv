`include "vq_assert.svh"

module vq_alert_dma
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_alert_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   alert_valid_i,
    input  vq_alert_rec_t          alert_i,
    input  vq_evidence_t           evidence_i,
    output logic                   alert_pop_o,
    input  logic                   stats_valid_i,
    input  vq_stats_entry_t        stats_i,
    output logic                   stats_pop_o,
    output logic            [63:0] dma_tdata_o,
    output logic            [ 7:0] dma_tkeep_o,
    output logic                   dma_tlast_o,
    output logic                   dma_tvalid_o,
    input  logic                   dma_tready_i
);

  localparam int unsigned BEAT_W = 4;

  if (ALERT_BEATS > (1 << BEAT_W)) begin : g_beat_check
    $error("record length beyond the beat counter");
  end

  function automatic logic [63:0] alert_beat(input vq_alert_rec_t rec, input vq_evidence_t evidence,
                                             input logic [BEAT_W-1:0] beat);
    logic [63:0] data;
    data = '0;
    unique case (beat)
      4'd0: begin
        data[63:56] = REC_ALERT;
        data[55:48] = 8'(ALERT_BEATS);
        data[47:40] = rec.mask;
        data[31:16] = rec.participant;
        data[15:0]  = rec.symbol;
      end
      4'd1: begin
        data[63:56] = rec.session;
        data[55:52] = rec.msg_type;
        data[31:0]  = rec.seq;
      end
      4'd2: data = {rec.order_id, rec.pane};
      4'd3: data = rec.timestamp;
      4'd4: data = rec.detect_time;
      4'd5: data = {rec.counts[LANE_MESSAGES], rec.counts[LANE_ADDS]};
      4'd6: data = {rec.counts[LANE_CANCELS], rec.counts[LANE_EXECUTIONS]};
      4'd7: data = {rec.counts[LANE_FLEETING], rec.counts[LANE_AWAY]};
      4'd8: data = {rec.pair_estimate, 32'h0};
      4'd9: data = evidence[0];
      4'd10: data = evidence[1];
      4'd11: data = evidence[2];
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic logic [63:0] stats_beat(input vq_stats_entry_t entry,
                                             input logic [BEAT_W-1:0] beat);
    logic [63:0] data;
    data = '0;
    if (entry.heavy) begin
      unique case (beat)
        4'd0: begin
          data[63:56] = REC_HEAVY;
          data[55:48] = 8'(HEAVY_BEATS);
          data[47:32] = 16'(entry.payload.heavy.rec.slot);
          data[31:0]  = entry.payload.heavy.rec.pane;
        end
        4'd1: data[31:0] = entry.payload.heavy.rec.key;
        4'd2: data[31:0] = entry.payload.heavy.rec.count;
        default: data = '0;
      endcase
    end else begin
      unique case (beat)
        4'd0: begin
          data[63:56] = REC_PANE;
          data[55:48] = 8'(PANE_BEATS);
          data[31:0]  = entry.payload.pane.pane;
        end
        4'd1: data = entry.payload.pane.stream_time;
        4'd2: data[31:0] = entry.payload.pane.window_total;
        4'd3: data = {entry.payload.pane.accepted, entry.payload.pane.rejected};
        default: data = '0;
      endcase
    end
    return data;
  endfunction

  // record in progress; a new record starts with the alert fifo when it has one
  logic              busy_q;
  logic              from_alert_q;
  logic [BEAT_W-1:0] beat_q;
  logic              valid_q;
  (* keep *)
  logic              valid_out_q;
  logic [      63:0] data_q;
  logic              last_q;
  logic              advance;
  logic              have;
  logic              from_alert;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] length;
  logic              last;

  assign advance = !valid_q || dma_tready_i;
  assign have = busy_q || alert_valid_i || stats_valid_i;
  assign from_alert = busy_q ? from_alert_q : alert_valid_i;
  assign beat = busy_q ? beat_q : '0;

  always_comb begin
    if (from_alert) begin
      length = BEAT_W'(ALERT_BEATS);
    end else if (stats_i.heavy) begin
      length = BEAT_W'(HEAVY_BEATS);
    end else begin
      length = BEAT_W'(PANE_BEATS);
    end
  end

  assign last = beat == length - 1'b1;
  assign alert_pop_o = advance && have && last && from_alert;
  assign stats_pop_o = advance && have && last && !from_alert;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      from_alert_q <= 1'b0;
      beat_q <= '0;
      valid_q <= 1'b0;
      valid_out_q <= 1'b0;
      last_q <= 1'b0;
    end else if (advance) begin
      valid_q <= have;
      valid_out_q <= have;
      if (have) begin
        last_q <= last;
        busy_q <= !last;
        from_alert_q <= from_alert;
        beat_q <= beat + 1'b1;
      end
    end
  end

  // The next beat is formed without dma_tready_i, which only enables the
  // register, so the ready input reaches the data through one multiplexer.
  // The beat is kept as a net of its own, because synthesis otherwise moved
  // the enable in front of the beat multiplexer.
  (* keep *)
  logic [63:0] data_next;

  always_comb begin
    if (!have) begin
      data_next = data_q;
    end else if (from_alert) begin
      data_next = alert_beat(alert_i, evidence_i, beat);
    end else begin
      data_next = stats_beat(stats_i, beat);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      data_q <= data_next;
    end
  end

  // the valid output has a copy of its own, because valid_q also steers the stream
  assign dma_tdata_o  = data_q;
  assign dma_tkeep_o  = '1;
  assign dma_tlast_o  = last_q;
  assign dma_tvalid_o = valid_out_q;

  `VQ_ASSERT(a_dma_hold, clk_i, rst_ni, dma_tvalid_o && !dma_tready_i |=> dma_tvalid_o && $stable
                                        (dma_tdata_o) && $stable(dma_tlast_o))
  `VQ_ASSERT_NEVER(a_dma_source_lost, clk_i, rst_ni,
                   busy_q && (from_alert_q ? !alert_valid_i : !stats_valid_i))
  `VQ_ASSERT(a_dma_valid_copy, clk_i, rst_ni, valid_out_q == valid_q)
  `VQ_ASSERT_KNOWN(a_dma_valid_known, clk_i, rst_ni, dma_tvalid_o)
  `VQ_ASSERT_KNOWN(a_dma_data_known, clk_i, rst_ni, dma_tvalid_o ? {dma_tdata_o, dma_tlast_o} : '0)

endmodule
