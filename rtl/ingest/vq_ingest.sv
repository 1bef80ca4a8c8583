`include "vq_assert.svh"

module vq_ingest
  import vq_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [           63:0] tdata_i,
    input  logic [            7:0] tkeep_i,
    input  logic                   tlast_i,
    input  logic                   tuser_i,
    input  logic                   tvalid_i,
    input  logic                   tready_i,
    input  logic                   abort_i,
    input  logic                   core_start_i,
    input  logic                   enable_i,
    input  logic                   core_ready_i,
    input  logic [           47:0] mac_addr_i,
    input  logic                   mac_filter_i,
    input  logic [           31:0] ip_addr_i,
    input  logic [           15:0] udp_port_i,
    output logic                   msg_valid_o,
    output logic [   MSG_BITS-1:0] msg_data_o,
    output logic [PORT_COUNTS-1:0] frame_count_o,
    output logic                   busy_o
);

  localparam int unsigned ETH_LEN = 14;
  localparam int unsigned VLAN_ETH_LEN = 18;
  localparam int unsigned UDP_HDR_LEN = 8;
  localparam int unsigned IP_MIN_IHL = 5;
  localparam logic [15:0] TPID_8021Q = 16'h8100;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [3:0] IP_VERSION = 4'd4;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [15:0] IP_MAX_TOTAL = 16'd1500;
  localparam logic [15:0] CSUM_GOOD = 16'hFFFF;

  localparam int unsigned BEAT_W = 4;
  localparam int unsigned BEAT_MAX = 2 ** BEAT_W - 1;
  localparam int unsigned BYTES_W = 17;
  localparam int unsigned POS_W = 7;
  localparam int unsigned WORD_INDEX_W = 13;
  localparam int unsigned MSG_COUNT_W = WORD_INDEX_W - 2;
  localparam int unsigned ACC_W = 17;
  localparam int unsigned PSEUDO_W = 19;
  localparam int unsigned MIN_UDP_POS = ETH_LEN + 4 * IP_MIN_IHL;
  localparam int unsigned MIN_PAYLOAD_POS = MIN_UDP_POS + UDP_HDR_LEN;
  localparam int unsigned MIN_PAYLOAD_BEAT = (MIN_PAYLOAD_POS - 1) / 8;
  localparam int unsigned MIN_PAYLOAD_LANE = (MIN_PAYLOAD_POS - 1) % 8;

  function automatic logic [7:0] lane(input logic [63:0] beat, input int unsigned idx);
    return beat[8*idx+:8];
  endfunction

  // where byte idx of the ipv4 header arrives, for either ethernet header length
  function automatic logic ip_byte_here(input logic [BEAT_W-1:0] beat, input logic vlan,
                                        input int unsigned idx);
    int unsigned pos;
    pos = (vlan ? VLAN_ETH_LEN : ETH_LEN) + idx;
    return beat == BEAT_W'(pos / 8);
  endfunction

  function automatic logic [7:0] ip_byte(input logic [63:0] beat, input logic vlan,
                                         input int unsigned idx);
    int unsigned pos;
    pos = (vlan ? VLAN_ETH_LEN : ETH_LEN) + idx;
    return beat[8*(pos%8)+:8];
  endfunction

  // one's complement fold of the lazy accumulator
  function automatic logic [15:0] fold(input logic [ACC_W-1:0] acc);
    return acc[15:0] + 16'(acc[ACC_W-1:16]);
  endfunction

  // input register

  logic        in_valid_q;
  logic [63:0] in_data_q;
  logic [ 7:0] in_keep_q;
  logic        in_last_q;
  logic        in_user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_keep_q  <= '0;
      in_last_q  <= 1'b0;
      in_user_q  <= 1'b0;
    end else begin
      in_valid_q <= tvalid_i && tready_i;
      if (tvalid_i && tready_i) begin
        in_keep_q <= tkeep_i;
        in_last_q <= tlast_i;
        in_user_q <= tuser_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tvalid_i && tready_i) begin
      in_data_q <= tdata_i;
    end
  end

  // beat position within the frame

  logic [ BEAT_W-1:0] beat_q;
  logic [BYTES_W-1:0] bytes_q;
  logic [        3:0] keep_count;
  logic [  BYTES_W:0] bytes_sum;
  logic [BYTES_W-1:0] frame_bytes;
  logic               sof;
  logic               eof;
  logic [       63:0] hold_q;

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < 8; i++) begin
      keep_count = keep_count + 4'(in_keep_q[i]);
    end
  end

  assign sof = in_valid_q && (beat_q == '0);
  assign eof = in_valid_q && in_last_q;
  assign bytes_sum = {1'b0, bytes_q} + (BYTES_W + 1)'(keep_count);
  assign frame_bytes = bytes_sum[BYTES_W] ? '1 : bytes_sum[BYTES_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= '0;
      bytes_q <= '0;
    end else if (abort_i) begin
      beat_q  <= '0;
      bytes_q <= '0;
    end else if (in_valid_q) begin
      if (in_last_q) begin
        beat_q  <= '0;
        bytes_q <= '0;
      end else begin
        beat_q  <= (beat_q == BEAT_W'(BEAT_MAX)) ? beat_q : beat_q + 1'b1;
        bytes_q <= frame_bytes;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      hold_q <= in_data_q;
    end
  end

  // frame admission, sampled per beat

  logic disabled_q;
  logic not_ready_q;
  logic disabled_now;
  logic not_ready_now;

  assign disabled_now  = sof ? !enable_i : disabled_q;
  assign not_ready_now = (sof ? 1'b0 : not_ready_q) || !core_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disabled_q  <= 1'b1;
      not_ready_q <= 1'b1;
    end else if (in_valid_q) begin
      disabled_q  <= disabled_now;
      not_ready_q <= not_ready_now;
    end
  end

  // port configuration, taken when the port is enabled

  logic        enable_q;
  logic [47:0] mac_addr_q;
  logic        mac_filter_q;
  logic [31:0] ip_addr_q;
  logic [15:0] udp_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      mac_addr_q   <= '0;
      mac_filter_q <= 1'b0;
      ip_addr_q    <= '0;
      udp_port_q   <= '0;
    end else begin
      enable_q <= enable_i;
      if (enable_i && !enable_q) begin
        mac_addr_q   <= mac_addr_i;
        mac_filter_q <= mac_filter_i;
        ip_addr_q    <= ip_addr_i;
        udp_port_q   <= udp_port_i;
      end
    end
  end

  // header fields

  logic        tag_q;
  logic        tag_now;
  logic [15:0] tpid_now;
  logic [47:0] dst_mac_q;
  logic [15:0] ethertype_q;
  logic [ 7:0] ver_ihl_q;
  logic [15:0] total_len_q;
  logic [13:0] fragment_q;
  logic [ 7:0] protocol_q;
  logic [31:0] src_ip_q;
  logic [31:0] dst_ip_q;

  assign tpid_now = {lane(in_data_q, 4), lane(in_data_q, 5)};
  assign tag_now  = (beat_q == BEAT_W'(1)) ? (tpid_now == TPID_8021Q) : tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q       <= 1'b0;
      dst_mac_q   <= '0;
      ethertype_q <= '0;
      ver_ihl_q   <= '0;
      total_len_q <= '0;
      fragment_q  <= '0;
      protocol_q  <= '0;
      src_ip_q    <= '0;
      dst_ip_q    <= '0;
    end else if (in_valid_q) begin
      if (beat_q == '0) begin
        dst_mac_q <= {
          lane(in_data_q, 0),
          lane(in_data_q, 1),
          lane(in_data_q, 2),
          lane(in_data_q, 3),
          lane(in_data_q, 4),
          lane(in_data_q, 5)
        };
      end
      if (beat_q == BEAT_W'(1)) begin
        tag_q <= tag_now;
        ethertype_q <= tpid_now;
      end
      if (beat_q == BEAT_W'(2) && tag_q) begin
        ethertype_q <= {lane(in_data_q, 0), lane(in_data_q, 1)};
      end
      if (ip_byte_here(beat_q, tag_now, 0)) begin
        ver_ihl_q <= ip_byte(in_data_q, tag_now, 0);
      end
      if (ip_byte_here(beat_q, tag_now, 2)) begin
        total_len_q[15:8] <= ip_byte(in_data_q, tag_now, 2);
      end
      if (ip_byte_here(beat_q, tag_now, 3)) begin
        total_len_q[7:0] <= ip_byte(in_data_q, tag_now, 3);
      end
      if (ip_byte_here(beat_q, tag_now, 6)) begin
        fragment_q[13:8] <= 6'(ip_byte(in_data_q, tag_now, 6));
      end
      if (ip_byte_here(beat_q, tag_now, 7)) begin
        fragment_q[7:0] <= ip_byte(in_data_q, tag_now, 7);
      end
      if (ip_byte_here(beat_q, tag_now, 9)) begin
        protocol_q <= ip_byte(in_data_q, tag_now, 9);
      end
      for (int b = 0; b < 4; b++) begin
        if (ip_byte_here(beat_q, tag_now, 12 + b)) begin
          src_ip_q[31-8*b-:8] <= ip_byte(in_data_q, tag_now, 12 + b);
        end
        if (ip_byte_here(beat_q, tag_now, 16 + b)) begin
          dst_ip_q[31-8*b-:8] <= ip_byte(in_data_q, tag_now, 16 + b);
        end
      end
    end
  end

  // header geometry: udp header at udp_pos, payload from payload_pos. The
  // last udp header byte is in beat payload_beat at lane payload_lane.

  logic [       3:0] ihl;
  logic [       3:0] ihl_used;
  logic [ POS_W-1:0] udp_pos;
  logic [ POS_W-1:0] payload_pos;
  logic [BEAT_W-1:0] payload_beat;
  logic [ POS_W-1:0] payload_last;
  logic [ POS_W-1:0] udp_pos_q;
  logic [ POS_W-1:0] payload_pos_q;
  logic [BEAT_W-1:0] payload_beat_q;
  logic [       2:0] payload_lane_q;

  assign ihl = ver_ihl_q[3:0];
  assign ihl_used = (ihl < 4'(IP_MIN_IHL)) ? 4'(IP_MIN_IHL) : ihl;
  assign udp_pos = POS_W'(tag_q ? VLAN_ETH_LEN : ETH_LEN) + POS_W'({ihl_used, 2'b00});
  assign payload_pos = udp_pos + POS_W'(UDP_HDR_LEN);
  assign payload_last = payload_pos - POS_W'(1);
  assign payload_beat = payload_last[POS_W-1:3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      udp_pos_q <= POS_W'(MIN_UDP_POS);
      payload_pos_q <= POS_W'(MIN_PAYLOAD_POS);
      payload_beat_q <= BEAT_W'(MIN_PAYLOAD_BEAT);
      payload_lane_q <= 3'(MIN_PAYLOAD_LANE);
    end else begin
      udp_pos_q <= udp_pos;
      payload_pos_q <= payload_pos;
      payload_beat_q <= payload_beat;
      payload_lane_q <= payload_last[2:0];
    end
  end

  // realignment: the window holds the previous and the current beat, and the
  // 8 bytes that end at lane payload_lane of the current beat are the udp
  // header in beat payload_beat and payload word j in beat payload_beat + 1 + j

  logic [127:0] window;
  logic [ 63:0] shifted;

  assign window  = {in_data_q, hold_q};
  assign shifted = window[{1'b0, payload_lane_q, 3'b000}+7'd8+:64];

  logic [15:0] udp_dst_port_q;
  logic [15:0] udp_len_q;
  logic        udp_csum_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      udp_dst_port_q <= '0;
      udp_len_q      <= '0;
      udp_csum_set_q <= 1'b0;
    end else if (in_valid_q && beat_q == payload_beat_q) begin
      udp_dst_port_q <= {lane(shifted, 2), lane(shifted, 3)};
      udp_len_q      <= {lane(shifted, 4), lane(shifted, 5)};
      udp_csum_set_q <= |shifted[63:48];
    end
  end

  // message delineation

  logic [ MSG_COUNT_W-1:0]       msg_limit_q;
  logic [            15:0]       payload_len;
  logic [WORD_INDEX_W-1:0]       word_index_q;
  logic [             2:0][63:0] words_q;
  logic                          emit;
  logic                          word_whole;
  logic                          msg_done;
  logic                          msg_valid_q;
  logic [    MSG_BITS-1:0]       msg_data_q;

  assign payload_len = udp_len_q - 16'(UDP_HDR_LEN);
  assign emit = in_valid_q && (beat_q > payload_beat_q);
  assign word_whole = !in_last_q || (keep_count > 4'(payload_lane_q));
  assign msg_done   = emit && (word_index_q[1:0] == 2'd3) && word_whole &&
                      (word_index_q[WORD_INDEX_W-1:2] < msg_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_limit_q  <= '0;
      word_index_q <= '0;
      msg_valid_q  <= 1'b0;
    end else begin
      msg_limit_q <= (udp_len_q < 16'(UDP_HDR_LEN)) ? '0 : payload_len[15:5];
      msg_valid_q <= msg_done;
      if (eof || abort_i) begin
        word_index_q <= '0;
      end else if (emit && word_index_q != '1) begin
        word_index_q <= word_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit && word_index_q[1:0] != 2'd3) begin
      words_q[word_index_q[1:0]] <= shifted;
    end
    if (msg_done) begin
      msg_data_q <= {shifted, words_q[2], words_q[1], words_q[0]};
    end
  end

  // header checks, as the fields stand

  logic [3:0] ip_version;
  logic       not_ip_udp;
  logic       fragment;
  logic       oversize;
  logic       filtered;

  assign ip_version = ver_ihl_q[7:4];
  assign not_ip_udp = (ethertype_q != ETHERTYPE_IPV4) || (ip_version != IP_VERSION) ||
                  (ihl < 4'(IP_MIN_IHL)) || (protocol_q != PROTO_UDP);
  assign fragment = fragment_q != '0;
  assign oversize = total_len_q > IP_MAX_TOTAL;
  assign filtered = (mac_filter_q && (dst_mac_q != mac_addr_q)) || (dst_ip_q != ip_addr_q) ||
                    (udp_dst_port_q != udp_port_q);

  // checksums

  logic [POS_W-1:0] ip_start;
  logic [POS_W-1:0] ip_end;
  logic [ACC_W-1:0] ip_acc;
  logic [ACC_W-1:0] udp_acc;
  logic             ip_ok;

  assign ip_start = POS_W'(tag_q ? VLAN_ETH_LEN : ETH_LEN);
  assign ip_end   = ip_start + POS_W'({ihl_used, 2'b00});

  vq_ingest_csum #(
      .BEAT_W (BEAT_W),
      .BYTES_W(BYTES_W),
      .POS_W  (POS_W),
      .ACC_W  (ACC_W)
  ) u_csum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (in_valid_q),
      .beat_sof_i    (sof),
      .beat_index_i  (beat_q),
      .beat_bytes_i  (bytes_q),
      .beat_data_i   (in_data_q),
      .beat_keep_i   (in_keep_q),
      .ip_start_i    (ip_start),
      .ip_end_i      (ip_end),
      .udp_pos_i     (udp_pos_q),
      .udp_len_i     (udp_len_q),
      .payload_beat_i(payload_beat_q),
      .ip_acc_o      (ip_acc),
      .udp_acc_o     (udp_acc),
      .ip_ok_o       (ip_ok)
  );

  // message gating; the header checks are final before the first message of
  // a frame completes and stay until the next frame's first beat is seen here

  logic pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
    end else begin
      pass_q <= !disabled_q && !not_ip_udp && ip_ok && !fragment && !oversize && !filtered;
    end
  end

  // the message in the register at the core reset's start was cut after
  // the reset was sampled, so it takes no index
  assign msg_valid_o = msg_valid_q && pass_q && !not_ready_q && !core_start_i;
  assign msg_data_o  = msg_data_q;
  assign busy_o      = in_valid_q || msg_valid_q;

  // end of frame: a token follows the last beat down the checksum pipeline,
  // collecting each result in the cycle it is final for this frame. In the
  // cycle that the core reset is seen, the token in stage 1 belongs to the
  // beat that the reset synchronizer first sampled low, so it is kept and
  // marked not ready, and every token beyond it is dropped.

  logic               eof1_valid_q;
  logic [BYTES_W-1:0] eof1_bytes_q;
  logic               eof1_user_q;
  logic               eof1_disabled_q;
  logic               eof1_not_ready_q;
  logic               eof1_runt_q;
  logic               runt_now;

  assign runt_now = (beat_q <= BEAT_W'(4)) || (frame_bytes < BYTES_W'(payload_pos_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eof1_valid_q     <= 1'b0;
      eof1_bytes_q     <= '0;
      eof1_user_q      <= 1'b0;
      eof1_disabled_q  <= 1'b0;
      eof1_not_ready_q <= 1'b0;
      eof1_runt_q      <= 1'b0;
    end else begin
      eof1_valid_q <= eof;
      if (eof) begin
        eof1_bytes_q     <= frame_bytes;
        eof1_user_q      <= in_user_q;
        eof1_disabled_q  <= disabled_now;
        eof1_not_ready_q <= not_ready_now;
        eof1_runt_q      <= runt_now;
      end
    end
  end

  // token stage 1: header checks and lengths

  logic [ BYTES_W-1:0] dgram_end;
  logic [ BYTES_W-1:0] payload_arrived;
  logic [        16:0] udp_end_in_ip;
  logic [PSEUDO_W-1:0] pseudo;

  assign dgram_end = BYTES_W'(udp_pos_q) + BYTES_W'(udp_len_q);
  assign payload_arrived = eof1_bytes_q - BYTES_W'(payload_pos_q);
  assign udp_end_in_ip = 17'(udp_len_q) + 17'({ihl, 2'b00});
  assign pseudo    = PSEUDO_W'(src_ip_q[31:16]) + PSEUDO_W'(src_ip_q[15:0]) +
                     PSEUDO_W'(dst_ip_q[31:16]) + PSEUDO_W'(dst_ip_q[15:0]) +
                     PSEUDO_W'(PROTO_UDP) + PSEUDO_W'(udp_len_q);

  logic                eof2_valid_q;
  logic                eof2_user_q;
  logic                eof2_disabled_q;
  logic                eof2_not_ready_q;
  logic                eof2_runt_q;
  logic                eof2_not_ip_udp_q;
  logic                eof2_fragment_q;
  logic                eof2_oversize_q;
  logic                eof2_filtered_q;
  logic                eof2_short_q;
  logic                eof2_len_bad_q;
  logic                eof2_csum_on_q;
  logic [ BYTES_W-1:0] eof2_arrived_q;
  logic [        15:0] eof2_payload_len_q;
  logic [PSEUDO_W-1:0] eof2_pseudo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eof2_valid_q       <= 1'b0;
      eof2_user_q        <= 1'b0;
      eof2_disabled_q    <= 1'b0;
      eof2_not_ready_q   <= 1'b0;
      eof2_runt_q        <= 1'b0;
      eof2_not_ip_udp_q  <= 1'b0;
      eof2_fragment_q    <= 1'b0;
      eof2_oversize_q    <= 1'b0;
      eof2_filtered_q    <= 1'b0;
      eof2_short_q       <= 1'b0;
      eof2_len_bad_q     <= 1'b0;
      eof2_csum_on_q     <= 1'b0;
      eof2_arrived_q     <= '0;
      eof2_payload_len_q <= '0;
      eof2_pseudo_q      <= '0;
    end else begin
      eof2_valid_q <= eof1_valid_q;
      if (eof1_valid_q) begin
        eof2_user_q        <= eof1_user_q;
        eof2_disabled_q    <= eof1_disabled_q;
        eof2_not_ready_q   <= eof1_not_ready_q || core_start_i;
        eof2_runt_q        <= eof1_runt_q;
        eof2_not_ip_udp_q  <= not_ip_udp;
        eof2_fragment_q    <= fragment;
        eof2_oversize_q    <= oversize;
        eof2_filtered_q    <= filtered;
        eof2_short_q       <= eof1_bytes_q < dgram_end;
        eof2_len_bad_q     <= (udp_len_q < 16'(UDP_HDR_LEN)) || (udp_end_in_ip > 17'(total_len_q));
        eof2_csum_on_q     <= udp_csum_set_q;
        eof2_arrived_q     <= payload_arrived;
        eof2_payload_len_q <= (udp_len_q < 16'(UDP_HDR_LEN)) ? '0 : payload_len;
        eof2_pseudo_q      <= pseudo;
      end
    end
  end

  // causes that the token carries to its last stage
  typedef struct packed {
    logic user;
    logic disabled;
    logic not_ready;
    logic runt;
    logic not_ip_udp;
    logic fragment;
    logic oversize;
    logic filtered;
  } frame_flags_t;

  // token stages 2 and 3: length causes, then wait for the accumulators

  logic [4:0] partial_bytes;

  assign partial_bytes = (BYTES_W'(eof2_payload_len_q) < eof2_arrived_q) ? eof2_payload_len_q[4:0] : eof2_arrived_q[4:0];

  logic                        eof3_valid_q;
  frame_flags_t                eof3_flags_q;
  logic                        eof3_csum_on_q;
  logic                        eof3_csum_short_q;
  logic                        eof3_length_q;
  logic                        eof3_partial_q;
  logic         [PSEUDO_W-1:0] eof3_pseudo_q;
  logic                        eof4_valid_q;
  frame_flags_t                eof4_flags_q;
  logic                        eof4_csum_on_q;
  logic                        eof4_csum_short_q;
  logic                        eof4_length_q;
  logic                        eof4_partial_q;
  logic         [PSEUDO_W-1:0] eof4_pseudo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eof3_valid_q <= 1'b0;
      eof3_flags_q <= '0;
      eof3_csum_on_q <= 1'b0;
      eof3_csum_short_q <= 1'b0;
      eof3_length_q <= 1'b0;
      eof3_partial_q <= 1'b0;
      eof3_pseudo_q <= '0;
      eof4_valid_q <= 1'b0;
      eof4_flags_q <= '0;
      eof4_csum_on_q <= 1'b0;
      eof4_csum_short_q <= 1'b0;
      eof4_length_q <= 1'b0;
      eof4_partial_q <= 1'b0;
      eof4_pseudo_q <= '0;
    end else begin
      eof3_valid_q <= eof2_valid_q && !core_start_i;
      if (eof2_valid_q) begin
        eof3_flags_q <= '{
            user: eof2_user_q,
            disabled: eof2_disabled_q,
            not_ready: eof2_not_ready_q,
            runt: eof2_runt_q,
            not_ip_udp: eof2_not_ip_udp_q,
            fragment: eof2_fragment_q,
            oversize: eof2_oversize_q,
            filtered: eof2_filtered_q
        };
        eof3_csum_on_q <= eof2_csum_on_q;
        eof3_csum_short_q <= eof2_short_q;
        eof3_length_q <= eof2_short_q || eof2_len_bad_q;
        eof3_partial_q <= partial_bytes != '0;
        eof3_pseudo_q <= eof2_pseudo_q;
      end
      eof4_valid_q <= eof3_valid_q && !core_start_i;
      if (eof3_valid_q) begin
        eof4_flags_q <= eof3_flags_q;
        eof4_csum_on_q <= eof3_csum_on_q;
        eof4_csum_short_q <= eof3_csum_short_q;
        eof4_length_q <= eof3_length_q;
        eof4_partial_q <= eof3_partial_q;
        eof4_pseudo_q <= eof3_pseudo_q;
      end
    end
  end

  // token stage 4: the accumulators hold this frame's sums in this cycle only

  logic [PSEUDO_W:0] udp_total;

  assign udp_total = (PSEUDO_W + 1)'(udp_acc) + (PSEUDO_W + 1)'(eof4_pseudo_q);

  logic                     eof5_valid_q;
  frame_flags_t             eof5_flags_q;
  logic                     eof5_csum_on_q;
  logic                     eof5_csum_short_q;
  logic                     eof5_length_q;
  logic                     eof5_partial_q;
  logic         [ACC_W-1:0] eof5_ip_acc_q;
  logic         [ACC_W-1:0] eof5_udp_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eof5_valid_q <= 1'b0;
      eof5_flags_q <= '0;
      eof5_csum_on_q <= 1'b0;
      eof5_csum_short_q <= 1'b0;
      eof5_length_q <= 1'b0;
      eof5_partial_q <= 1'b0;
      eof5_ip_acc_q <= '0;
      eof5_udp_acc_q <= '0;
    end else begin
      eof5_valid_q <= eof4_valid_q && !core_start_i;
      if (eof4_valid_q) begin
        eof5_flags_q <= eof4_flags_q;
        eof5_csum_on_q <= eof4_csum_on_q;
        eof5_csum_short_q <= eof4_csum_short_q;
        eof5_length_q <= eof4_length_q;
        eof5_partial_q <= eof4_partial_q;
        eof5_ip_acc_q <= ip_acc;
        eof5_udp_acc_q <= ACC_W'(udp_total[15:0]) + ACC_W'(udp_total[PSEUDO_W:16]);
      end
    end
  end

  // token stage 5: the frame's causes in the order of the acceptance table

  logic                   ip_bad;
  logic                   udp_bad;
  logic [PORT_COUNTS-1:0] count_d;

  assign ip_bad  = fold(eof5_ip_acc_q) != CSUM_GOOD;
  assign udp_bad = eof5_csum_on_q && (eof5_csum_short_q || (fold(eof5_udp_acc_q) != CSUM_GOOD));

  always_comb begin
    count_d = '0;
    if (eof5_valid_q) begin
      if (eof5_flags_q.disabled) begin
        count_d[PORT_DISABLED] = 1'b1;
      end else if (eof5_flags_q.not_ready) begin
        count_d[PORT_NOT_READY] = 1'b1;
      end else if (eof5_flags_q.runt) begin
        count_d[PORT_RUNT] = 1'b1;
      end else if (eof5_flags_q.not_ip_udp) begin
        count_d[PORT_NOT_IP_UDP] = 1'b1;
      end else if (ip_bad) begin
        count_d[PORT_IP_CHECKSUM] = 1'b1;
      end else if (eof5_flags_q.fragment) begin
        count_d[PORT_FRAGMENT] = 1'b1;
      end else if (eof5_flags_q.oversize) begin
        count_d[PORT_OVERSIZE] = 1'b1;
      end else if (eof5_flags_q.filtered) begin
        count_d[PORT_FILTERED] = 1'b1;
      end else begin
        count_d[PORT_FRAMES]       = 1'b1;
        count_d[PORT_UDP_CHECKSUM] = udp_bad;
        count_d[PORT_FRAME_ERROR]  = eof5_flags_q.user;
        count_d[PORT_LENGTH]       = eof5_length_q;
        count_d[PORT_PARTIAL]      = eof5_partial_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_o <= '0;
    end else begin
      frame_count_o <= core_start_i ? '0 : count_d;
    end
  end

  // assertions

  `VQ_ASSERT(a_keep_full, clk_i, rst_ni, tvalid_i && tready_i && !tlast_i |-> tkeep_i == 8'hFF)
  `VQ_ASSERT(a_keep_contiguous, clk_i, rst_ni,
             tvalid_i && tready_i |-> tkeep_i[0] && ((tkeep_i & (tkeep_i + 8'd1)) == 8'd0))
  `VQ_ASSERT(a_abort_idle, clk_i, rst_ni, abort_i |-> !in_valid_q)
  `VQ_ASSERT(a_msg_spacing, clk_i, rst_ni, msg_valid_q |=> !msg_valid_q [* 3])
  `VQ_ASSERT(a_msg_after_header, clk_i, rst_ni, msg_done |-> beat_q >= BEAT_W'(9))
  `VQ_ASSERT(
      a_one_header_cause, clk_i, rst_ni,
      $onehot0(
          frame_count_o & ~((PORT_COUNTS'(1) << PORT_UDP_CHECKSUM) | (PORT_COUNTS'(1) << PORT_FRAME_ERROR) | (PORT_COUNTS'(1) << PORT_LENGTH) | (PORT_COUNTS'(1) << PORT_PARTIAL))))
  `VQ_ASSERT(a_start_end_not_ready, clk_i, rst_ni, core_start_i && eof |-> not_ready_now)
  `VQ_ASSERT(a_start_keeps_first, clk_i, rst_ni,
             core_start_i && eof1_valid_q |=> eof2_valid_q && eof2_not_ready_q)
  `VQ_ASSERT(
      a_start_drops_rest, clk_i, rst_ni,
      core_start_i |=> !eof3_valid_q && !eof4_valid_q && !eof5_valid_q && (frame_count_o == '0))
  `VQ_ASSERT(a_start_counts_once, clk_i, rst_ni,
             core_start_i && eof1_valid_q ##1 !core_start_i [* 4] |=> $onehot(frame_count_o)
             && (frame_count_o[PORT_DISABLED] || frame_count_o[PORT_NOT_READY]))
  `VQ_ASSERT_KNOWN(a_msg_valid_known, clk_i, rst_ni, msg_valid_o)
  `VQ_ASSERT_KNOWN(a_frame_count_known, clk_i, rst_ni, frame_count_o)

endmodule
