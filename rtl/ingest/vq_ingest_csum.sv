`include "vq_assert.svh"

module vq_ingest_csum
  import vq_pkg::*;
#(
    parameter int unsigned BEAT_W  = 4,
    parameter int unsigned BYTES_W = 17,
    parameter int unsigned POS_W   = 7,
    parameter int unsigned ACC_W   = 17
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               beat_valid_i,
    input  logic               beat_sof_i,
    input  logic [ BEAT_W-1:0] beat_index_i,
    input  logic [BYTES_W-1:0] beat_bytes_i,
    input  logic [       63:0] beat_data_i,
    input  logic [        7:0] beat_keep_i,
    input  logic [  POS_W-1:0] ip_start_i,
    input  logic [  POS_W-1:0] ip_end_i,
    input  logic [  POS_W-1:0] udp_pos_i,
    input  logic [       15:0] udp_len_i,
    input  logic [ BEAT_W-1:0] payload_beat_i,
    output logic [  ACC_W-1:0] ip_acc_o,
    output logic [  ACC_W-1:0] udp_acc_o,
    output logic               ip_ok_o
);

  localparam int unsigned DGRAM_POS_W = BYTES_W + 1;
  localparam int unsigned SUM_W = 18;
  localparam int unsigned UDP_HDR_LEN = 8;
  localparam logic [15:0] CSUM_GOOD = 16'hFFFF;

  // beats 0 to 3 end before byte 32, inside any ipv4 header that has begun;
  // no udp byte comes before beat 4 and no ipv4 byte after beat 9
  localparam int unsigned IP_BASE_LAST_BEAT = 3;
  localparam int unsigned UDP_FIRST_BEAT = 4;
  localparam int unsigned IP_LAST_BEAT = 9;

  function automatic logic [7:0] lane(input logic [63:0] beat, input int unsigned idx);
    return beat[8*idx+:8];
  endfunction

  // stage 1: the beat, and its first byte's position in the udp datagram

  logic                          csum1_valid_q;
  logic                          csum1_sof_q;
  logic        [     BEAT_W-1:0] csum1_beat_q;
  logic        [           63:0] csum1_data_q;
  logic        [            7:0] csum1_keep_q;
  logic signed [DGRAM_POS_W-1:0] csum1_dgram_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csum1_valid_q     <= 1'b0;
      csum1_sof_q       <= 1'b0;
      csum1_beat_q      <= '0;
      csum1_keep_q      <= '0;
      csum1_dgram_pos_q <= '0;
    end else begin
      csum1_valid_q <= beat_valid_i;
      if (beat_valid_i) begin
        csum1_sof_q       <= beat_sof_i;
        csum1_beat_q      <= beat_index_i;
        csum1_keep_q      <= beat_keep_i;
        csum1_dgram_pos_q <= $signed({1'b0, beat_bytes_i}) - $signed(DGRAM_POS_W'(udp_pos_i));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      csum1_data_q <= beat_data_i;
    end
  end

  // byte masks; the udp datagram covers at least its header

  logic        [            3:0] ip_word_in;
  logic        [            7:0] udp_byte_in;
  logic signed [DGRAM_POS_W-1:0] udp_span;

  assign udp_span = $signed(
      DGRAM_POS_W'((udp_len_i < 16'(UDP_HDR_LEN)) ? 16'(UDP_HDR_LEN) : udp_len_i)
  );

  always_comb begin
    for (int w = 0; w < 4; w++) begin
      logic [POS_W-1:0] pos;
      pos = POS_W'({csum1_beat_q, 3'b000}) + POS_W'(2 * w);
      ip_word_in[w] = (csum1_beat_q <= BEAT_W'(IP_LAST_BEAT)) && (pos >= ip_start_i) &&
                      ((csum1_beat_q <= BEAT_W'(IP_BASE_LAST_BEAT)) || (pos < ip_end_i));
    end
    for (int l = 0; l < 8; l++) begin
      logic signed [DGRAM_POS_W-1:0] pos;
      pos = csum1_dgram_pos_q + DGRAM_POS_W'(l);
      udp_byte_in[l] = (csum1_beat_q >= BEAT_W'(UDP_FIRST_BEAT)) && csum1_keep_q[l] &&
                       (pos >= 0) && ((csum1_beat_q < payload_beat_i) || (pos < udp_span));
    end
  end

  // stage 2: masked beats

  logic        csum2_valid_q;
  logic        csum2_sof_q;
  logic [63:0] csum2_ip_q;
  logic [63:0] csum2_udp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csum2_valid_q <= 1'b0;
      csum2_sof_q   <= 1'b0;
    end else begin
      csum2_valid_q <= csum1_valid_q;
      csum2_sof_q   <= csum1_sof_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < 8; l++) begin
      csum2_ip_q[8*l+:8]  <= ip_word_in[l/2] ? lane(csum1_data_q, l) : 8'h00;
      csum2_udp_q[8*l+:8] <= udp_byte_in[l] ? lane(csum1_data_q, l) : 8'h00;
    end
  end

  // stage 3: the four words of each beat

  logic             csum3_valid_q;
  logic             csum3_sof_q;
  logic [SUM_W-1:0] csum3_ip_q;
  logic [SUM_W-1:0] csum3_udp_q;
  logic [SUM_W-1:0] ip_beat_sum;
  logic [SUM_W-1:0] udp_beat_sum;

  always_comb begin
    ip_beat_sum  = '0;
    udp_beat_sum = '0;
    for (int w = 0; w < 4; w++) begin
      ip_beat_sum = ip_beat_sum + SUM_W'({lane(csum2_ip_q, 2 * w), lane(csum2_ip_q, 2 * w + 1)});
      udp_beat_sum = udp_beat_sum +
          SUM_W'({lane(csum2_udp_q, 2 * w), lane(csum2_udp_q, 2 * w + 1)});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csum3_valid_q <= 1'b0;
      csum3_sof_q   <= 1'b0;
      csum3_ip_q    <= '0;
      csum3_udp_q   <= '0;
    end else begin
      csum3_valid_q <= csum2_valid_q;
      csum3_sof_q   <= csum2_sof_q;
      csum3_ip_q    <= ip_beat_sum;
      csum3_udp_q   <= udp_beat_sum;
    end
  end

  // accumulators, folding the carries back each cycle

  logic [ACC_W+1:0] ip_acc_sum;
  logic [ACC_W+1:0] udp_acc_sum;
  logic [     15:0] ip_folded;

  assign ip_acc_sum  = (ACC_W + 2)'(csum3_sof_q ? '0 : ip_acc_o) + (ACC_W + 2)'(csum3_ip_q);
  assign udp_acc_sum = (ACC_W + 2)'(csum3_sof_q ? '0 : udp_acc_o) + (ACC_W + 2)'(csum3_udp_q);
  assign ip_folded   = ip_acc_o[15:0] + 16'(ip_acc_o[ACC_W-1:16]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ip_acc_o  <= '0;
      udp_acc_o <= '0;
      ip_ok_o   <= 1'b0;
    end else begin
      if (csum3_valid_q) begin
        ip_acc_o  <= ACC_W'(ip_acc_sum[15:0]) + ACC_W'(ip_acc_sum[ACC_W+1:16]);
        udp_acc_o <= ACC_W'(udp_acc_sum[15:0]) + ACC_W'(udp_acc_sum[ACC_W+1:16]);
      end
      ip_ok_o <= ip_folded == CSUM_GOOD;
    end
  end

  // with a carry folded back each beat the accumulators stay below 0x10008
  `VQ_ASSERT(a_ip_acc_range, clk_i, rst_ni, ip_acc_o < ACC_W'(17'h10008))
  `VQ_ASSERT(a_udp_acc_range, clk_i, rst_ni, udp_acc_o < ACC_W'(17'h10008))
  `VQ_ASSERT_KNOWN(a_ip_ok_known, clk_i, rst_ni, ip_ok_o)

endmodule
