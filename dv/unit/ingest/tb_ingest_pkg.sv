package tb_ingest_pkg;

  import vq_pkg::*;

  typedef logic [7:0] byte_q_t[$];

  localparam int CSUM_GOOD = 0;
  localparam int CSUM_NONE = 1;
  localparam int CSUM_BAD = 2;

  localparam int ETH_MIN_FRAME = 60;
  localparam int IP_MAX_TOTAL = 1500;

  // what the generator builds; a negative length means the natural value
  typedef struct {
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    bit          vlan;
    logic [15:0] tci;
    logic [15:0] ethertype;
    logic [3:0]  version;
    logic [3:0]  ihl;
    int          total_len;
    bit          mf;
    logic [12:0] frag_off;
    logic [7:0]  proto;
    bit          ip_csum_bad;
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    int          udp_len;
    int          udp_csum;
    int          n_msgs;
    int          tail;
    int          extra;
    int          trunc;
    bit          pad;
    bit          user;
  } frame_spec_t;

  // one expected message: its bytes and the frame offset of its last byte
  typedef struct packed {
    logic [MSG_BITS-1:0] data;
    logic [31:0]         last_off;
  } model_msg_t;

  typedef model_msg_t model_msg_q_t[$];

  // crc-16/ccitt-false, bit by bit
  function automatic logic [15:0] crc16(input byte_q_t d, input int from, input int len);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 0; i < len; i++) begin
      crc = crc ^ {d[from+i], 8'h00};
      for (int b = 0; b < 8; b++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  // plain sum of big-endian 16-bit words, an odd last byte padded with zero
  function automatic longint unsigned word_sum(input byte_q_t d, input int from, input int len);
    longint unsigned s;
    s = 0;
    for (int i = 0; i < len; i += 2) begin
      longint unsigned w;
      w = longint'(d[from+i]) << 8;
      if (i + 1 < len) w = w | longint'(d[from+i+1]);
      s = s + w;
    end
    return s;
  endfunction

  function automatic logic [15:0] ones_fold(input longint unsigned s);
    while ((s >> 16) != 0) s = (s & 64'hFFFF) + (s >> 16);
    return s[15:0];
  endfunction

  function automatic void push_be(ref byte_q_t q, input logic [63:0] v, input int n);
    for (int i = n - 1; i >= 0; i--) q.push_back(v[8*i+:8]);
  endfunction

  // 32-byte message: random fields, a serial number in the sequence field, crc
  function automatic void make_message(ref byte_q_t q, input int unsigned serial);
    byte_q_t m;
    for (int i = 0; i < 30; i++) m.push_back(8'($urandom));
    m[0] = {4'($urandom_range(1, 6)), 2'b00, 2'($urandom)};
    m[6] = serial[31:24];
    m[7] = serial[23:16];
    m[8] = serial[15:8];
    m[9] = serial[7:0];
    push_be(m, 64'(crc16(m, 0, 30)), 2);
    foreach (m[i]) q.push_back(m[i]);
  endfunction

  function automatic frame_spec_t good_spec(input vq_port_cfg_t cfg);
    frame_spec_t s;
    s.dst_mac     = cfg.mac_addr;
    s.src_mac     = 48'h02_AB_CD_EF_00_01;
    s.vlan        = 1'b0;
    s.tci         = 16'h0064;
    s.ethertype   = 16'h0800;
    s.version     = 4'd4;
    s.ihl         = 4'd5;
    s.total_len   = -1;
    s.mf          = 1'b0;
    s.frag_off    = '0;
    s.proto       = 8'd17;
    s.ip_csum_bad = 1'b0;
    s.src_ip      = 32'hC0A8_0102;
    s.dst_ip      = cfg.ip_addr;
    s.src_port    = 16'd40000;
    s.dst_port    = cfg.udp_port;
    s.udp_len     = -1;
    s.udp_csum    = CSUM_GOOD;
    s.n_msgs      = 2;
    s.tail        = 0;
    s.extra       = 0;
    s.trunc       = -1;
    s.pad         = 1'b1;
    s.user        = 1'b0;
    return s;
  endfunction

  function automatic void build_frame(input frame_spec_t s, ref int unsigned serial,
                                      output byte_q_t f);
    int hl;
    int ip_at;
    int udp_at;
    int plen;
    int udp_len;
    int total;
    logic [15:0] csum;
    byte_q_t payload;

    for (int m = 0; m < s.n_msgs; m++) begin
      make_message(payload, serial);
      serial++;
    end
    for (int i = 0; i < s.tail; i++) payload.push_back(8'($urandom));
    plen    = payload.size();
    hl      = ((s.ihl < 5) ? 5 : int'(s.ihl)) * 4;
    udp_len = (s.udp_len >= 0) ? s.udp_len : 8 + plen;
    total   = (s.total_len >= 0) ? s.total_len : hl + 8 + plen;

    f       = {};
    push_be(f, 64'(s.dst_mac), 6);
    push_be(f, 64'(s.src_mac), 6);
    if (s.vlan) begin
      push_be(f, 64'h8100, 2);
      push_be(f, 64'(s.tci), 2);
    end
    push_be(f, 64'(s.ethertype), 2);

    ip_at = f.size();
    f.push_back({s.version, s.ihl});
    f.push_back(8'h00);
    push_be(f, 64'(total), 2);
    push_be(f, 64'($urandom_range(0, 65535)), 2);
    f.push_back({2'b00, s.mf, s.frag_off[12:8]});
    f.push_back(s.frag_off[7:0]);
    f.push_back(8'd64);
    f.push_back(s.proto);
    push_be(f, 64'h0, 2);
    push_be(f, 64'(s.src_ip), 4);
    push_be(f, 64'(s.dst_ip), 4);
    for (int i = 20; i < hl; i++) f.push_back(8'($urandom));
    csum = ~ones_fold(word_sum(f, ip_at, hl));
    if (s.ip_csum_bad) csum = csum ^ 16'h0010;
    f[ip_at+10] = csum[15:8];
    f[ip_at+11] = csum[7:0];

    udp_at = f.size();
    push_be(f, 64'(s.src_port), 2);
    push_be(f, 64'(s.dst_port), 2);
    push_be(f, 64'(udp_len), 2);
    push_be(f, 64'h0, 2);
    foreach (payload[i]) f.push_back(payload[i]);
    for (int i = 0; i < s.extra; i++) f.push_back(8'($urandom));
    if (s.pad) while (f.size() < ETH_MIN_FRAME) f.push_back(8'h00);

    if (s.udp_csum != CSUM_NONE) begin
      longint unsigned sum;
      int span;
      span = (udp_at + udp_len <= f.size()) ? udp_len : f.size() - udp_at;
      sum  = (s.src_ip >> 16) + (s.src_ip & 32'hFFFF) + (s.dst_ip >> 16) +
             (s.dst_ip & 32'hFFFF) + 17 + udp_len + word_sum(f, udp_at, span);
      csum = ~ones_fold(sum);
      if (csum == 16'h0000) csum = 16'hFFFF;
      if (s.udp_csum == CSUM_BAD) csum = csum ^ 16'h0100;
      f[udp_at+6] = csum[15:8];
      f[udp_at+7] = csum[7:0];
    end

    if (s.trunc >= 0 && s.trunc < f.size()) f = f[0:s.trunc-1];
  endfunction

  // reference model of frame acceptance, written from the specification:
  // the counters a frame increments and the messages it carries
  function automatic void model_frame(
      input byte_q_t f, input bit user, input bit enabled, input bit ready, input vq_port_cfg_t cfg,
      output logic [PORT_COUNTS-1:0] counts, output model_msg_q_t msgs);
    int n;
    int l;
    int ihl;
    int hl;
    int u;
    int p;
    int total;
    int udp_len;
    int plen;
    int avail;
    int eff;
    bit short_dgram;
    logic [15:0] etype;
    logic [47:0] dst_mac;
    logic [31:0] dst_ip;
    logic [31:0] src_ip;
    logic [15:0] dst_port;

    n    = f.size();
    counts  = '0;
    msgs = {};
    if (!enabled) begin
      counts[PORT_DISABLED] = 1'b1;
      return;
    end
    if (!ready) begin
      counts[PORT_NOT_READY] = 1'b1;
      return;
    end

    l = (n >= 14 && f[12] == 8'h81 && f[13] == 8'h00) ? 18 : 14;
    if (n <= l) begin
      counts[PORT_RUNT] = 1'b1;
      return;
    end
    ihl = int'(f[l][3:0]);
    u   = l + ((ihl < 5) ? 5 : ihl) * 4;
    p   = u + 8;
    if (n < p) begin
      counts[PORT_RUNT] = 1'b1;
      return;
    end

    etype = {f[l-2], f[l-1]};
    if (etype != 16'h0800 || f[l][7:4] != 4'd4 || ihl < 5 || f[l+9] != 8'd17) begin
      counts[PORT_NOT_IP_UDP] = 1'b1;
      return;
    end
    hl = ihl * 4;
    if (ones_fold(word_sum(f, l, hl)) != 16'hFFFF) begin
      counts[PORT_IP_CHECKSUM] = 1'b1;
      return;
    end
    if (f[l+6][5] || f[l+6][4:0] != 0 || f[l+7] != 0) begin
      counts[PORT_FRAGMENT] = 1'b1;
      return;
    end
    total = int'({f[l+2], f[l+3]});
    if (total > IP_MAX_TOTAL) begin
      counts[PORT_OVERSIZE] = 1'b1;
      return;
    end
    dst_mac  = {f[0], f[1], f[2], f[3], f[4], f[5]};
    src_ip   = {f[l+12], f[l+13], f[l+14], f[l+15]};
    dst_ip   = {f[l+16], f[l+17], f[l+18], f[l+19]};
    dst_port = {f[u+2], f[u+3]};
    if ((cfg.mac_filter && dst_mac != cfg.mac_addr) || dst_ip != cfg.ip_addr || dst_port != cfg.udp_port)
    begin
      counts[PORT_FILTERED] = 1'b1;
      return;
    end

    counts[PORT_FRAMES] = 1'b1;
    udp_len = int'({f[u+4], f[u+5]});
    short_dgram = n < u + udp_len;
    if (short_dgram || udp_len < 8 || udp_len > total - hl) counts[PORT_LENGTH] = 1'b1;
    plen  = (udp_len >= 8) ? udp_len - 8 : 0;
    avail = n - p;
    eff   = (plen < avail) ? plen : avail;
    if (eff % 32 != 0) counts[PORT_PARTIAL] = 1'b1;
    if (user) counts[PORT_FRAME_ERROR] = 1'b1;
    // a datagram that did not arrive whole does not verify
    if ({f[u+6], f[u+7]} != 16'h0000) begin
      longint unsigned sum;
      int span;
      span = (udp_len < 8) ? 8 : udp_len;
      if (short_dgram) begin
        counts[PORT_UDP_CHECKSUM] = 1'b1;
      end else begin
        sum = (src_ip >> 16) + (src_ip & 32'hFFFF) + (dst_ip >> 16) + (dst_ip & 32'hFFFF) + 17 + udp_len +
              word_sum(f, u, span);
        if (ones_fold(sum) != 16'hFFFF) counts[PORT_UDP_CHECKSUM] = 1'b1;
      end
    end

    for (int m = 0; m < eff / 32; m++) begin
      model_msg_t mm;
      for (int b = 0; b < 32; b++) mm.data[8*b+:8] = f[p+32*m+b];
      mm.last_off = 32'(p + 32 * m + 31);
      msgs.push_back(mm);
    end
  endfunction

  // the most messages that fit a datagram within the ipv4 length limit
  function automatic int max_msgs(input int ihl);
    return (IP_MAX_TOTAL - 4 * ihl - 8) / 32;
  endfunction

  // a random frame, mostly good, with one fault now and then
  function automatic frame_spec_t random_spec(input vq_port_cfg_t cfg);
    frame_spec_t s;
    int pick;
    s          = good_spec(cfg);
    s.vlan     = $urandom_range(0, 2) == 0;
    s.ihl      = ($urandom_range(0, 1) == 0) ? 4'd5 : 4'($urandom_range(5, 15));
    s.n_msgs   = ($urandom_range(0, 9) == 0) ? max_msgs(int'(s.ihl)) : $urandom_range(0, 8);
    s.tail     = ($urandom_range(0, 7) == 0) ? $urandom_range(1, 31) : 0;
    s.pad      = $urandom_range(0, 7) != 0;
    s.udp_csum = ($urandom_range(0, 4) == 0) ? CSUM_NONE : CSUM_GOOD;
    pick       = $urandom_range(0, 99);
    if (pick < 3) s.ip_csum_bad = 1'b1;
    else if (pick < 6) s.udp_csum = CSUM_BAD;
    else if (pick < 8) s.ethertype = 16'h86DD;
    else if (pick < 9) s.version = 4'd6;
    else if (pick < 10) s.ihl = 4'($urandom_range(0, 4));
    else if (pick < 11) s.proto = 8'd6;
    else if (pick < 13) s.mf = 1'b1;
    else if (pick < 14) s.frag_off = 13'($urandom_range(1, 8191));
    else if (pick < 15) s.total_len = $urandom_range(1501, 65535);
    else if (pick < 16) s.dst_mac = s.dst_mac ^ 48'h1;
    else if (pick < 17) s.dst_ip = s.dst_ip ^ 32'h100;
    else if (pick < 18) s.dst_port = s.dst_port + 16'd1;
    else if (pick < 21) s.user = 1'b1;
    else if (pick < 24) s.trunc = $urandom_range(1, 120);
    else if (pick < 26) s.udp_len = $urandom_range(0, 7);
    else if (pick < 28) s.extra = $urandom_range(1, 40);
    else if (pick < 30) s.udp_len = 8 + 32 * s.n_msgs + $urandom_range(1, 64);
    return s;
  endfunction

endpackage
