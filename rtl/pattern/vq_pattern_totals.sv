`include "vq_assert.svh"

module vq_pattern_totals
  import vq_pkg::*, vq_cfg_pkg::*, vq_pattern_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pat_access_t access_i,
    input pat_limits_t limits_i,

    output logic        [PATTERN_CLASSES-1:0] raised_o,
    output vq_side_e                          trade_side_o,
    output pat_totals_t                       totals_o,
    output logic        [       LEVELS_W-1:0] levels_o,
    output logic        [               31:0] since_trade_o,
    output logic        [     TBL_DATA_W-1:0] read_data_o
);

  // stages are counted from the slot's entry into the tracker, as in the
  // control word; this module takes the access at stage 8
  localparam int unsigned FIRST = 8;
  localparam int unsigned UPDATE = 10;
  localparam int unsigned FIRE = 14;
  localparam int unsigned LAST = FIRE + 2;

  typedef logic [PAT_EPISODE_W-1:0] episode_id_t;

  function automatic logic [QTY_W-1:0] saturating_add(input logic [QTY_W-1:0] a,
                                                      input logic [QTY_W-1:0] b);
    logic [QTY_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[QTY_W] ? '1 : sum[QTY_W-1:0];
  endfunction

  function automatic logic writes(input pat_action_e action);
    return (action == ACT_RESTART) || (action == ACT_EXTEND) || (action == ACT_PULL);
  endfunction

  // episode of the access at each stage that looks one up
  episode_id_t id8;
  episode_id_t id9;
  episode_id_t id10;
  episode_id_t id12;
  episode_id_t id13;
  episode_id_t id14;

  // slot line; since_trade is C - L, the age less L - S
  pat_access_t [LAST:FIRST+1] access_q;
  pat_limits_t [FIRE:FIRST+1] limits_q;
  logic [31:0] since_trade9;
  logic [FIRE:FIRST+2][31:0] since_q;

  assign since_trade9 = 32'(access_q[FIRST+1].age) - 32'(access_q[FIRST+1].last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
    end else begin
      access_q <= {access_q[LAST-1:FIRST+1], access_i};
    end
  end

  always_ff @(posedge clk_i) begin
    limits_q <= {limits_q[FIRE-1:FIRST+1], limits_i};
    since_q  <= {since_q[FIRE-1:FIRST+2], since_trade9};
  end

  assign id8  = {access_i.set, access_i.way, access_i.side};
  assign id9  = {access_q[FIRST+1].set, access_q[FIRST+1].way, access_q[FIRST+1].side};
  assign id10 = {access_q[UPDATE].set, access_q[UPDATE].way, access_q[UPDATE].side};
  assign id12 = {access_q[FIRE-2].set, access_q[FIRE-2].way, access_q[FIRE-2].side};
  assign id13 = {access_q[FIRE-1].set, access_q[FIRE-1].way, access_q[FIRE-1].side};
  assign id14 = {access_q[FIRE].set, access_q[FIRE].way, access_q[FIRE].side};

  // episode totals
  logic        [PAT_TOTALS_BITS-1:0] totals_rdata;
  logic                              totals_write_q;
  episode_id_t                       totals_id_q;
  pat_totals_t                       totals_q;

  vq_ram_1r1w #(
      .WIDTH       (PAT_TOTALS_BITS),
      .DEPTH       (PAT_EPISODES),
      .READ_LATENCY(2)
  ) u_totals (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (totals_write_q),
      .waddr_i(totals_id_q),
      .wdata_i(PAT_TOTALS_BITS'(totals_q)),
      .re_i   (access_i.action != ACT_NONE),
      .raddr_i(id8),
      .rdata_o(totals_rdata)
  );

  // stage 9: the newer totals of the two accesses after this one's read
  // and before the one ahead, which is taken at stage 10
  pat_totals_t [UPDATE+2:UPDATE+1] line_q;
  logic        [UPDATE+2:UPDATE+1] line_write_q;
  episode_id_t [UPDATE+2:UPDATE+1] line_id_q;
  logic                            pre_hit10_q;
  pat_totals_t                     pre10_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_hit10_q <= 1'b0;
    end else begin
      pre_hit10_q <= (line_write_q[UPDATE+1] &&
                      (line_id_q[UPDATE+1] == id9)) ||
                     (line_write_q[UPDATE+2] &&
                      (line_id_q[UPDATE+2] == id9));
    end
  end

  always_ff @(posedge clk_i) begin
    pre10_q <= (line_write_q[UPDATE+1] && (line_id_q[UPDATE+1] == id9)) ?
               line_q[UPDATE+1] : line_q[UPDATE+2];
  end

  // stage 10: accumulate
  pat_access_t access10;
  logic        link10;
  pat_totals_t base10;
  pat_totals_t totals10;

  assign access10 = access_q[UPDATE];
  assign link10   = line_write_q[UPDATE+1] && (line_id_q[UPDATE+1] == id10);

  always_comb begin
    if (link10) begin
      base10 = line_q[UPDATE+1];
    end else if (pre_hit10_q) begin
      base10 = pre10_q;
    end else begin
      base10 = pat_totals_t'(totals_rdata);
    end
    totals10 = base10;
    unique case (access10.action)
      ACT_RESTART: begin
        totals10 = '0;
        totals10.traded = access10.qty;
      end
      ACT_EXTEND: totals10.traded = saturating_add(base10.traded, access10.qty);
      ACT_PULL: begin
        totals10.pulled = saturating_add(base10.pulled, access10.qty);
        totals10.orders = (base10.orders == '1) ? base10.orders : base10.orders + COUNT_W'(1);
        totals10.level_map[access10.level] = 1'b1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_write_q <= '0;
    end else begin
      line_write_q <= {line_write_q[UPDATE+1], writes(access10.action)};
    end
  end

  always_ff @(posedge clk_i) begin
    line_q    <= {line_q[UPDATE+1], totals10};
    line_id_q <= {line_id_q[UPDATE+1], id10};
  end

  assign totals_write_q = line_write_q[UPDATE+1];
  assign totals_id_q    = line_id_q[UPDATE+1];
  assign totals_q       = line_q[UPDATE+1];

  // stage 11: the spoof margin in carry-save form, the level count and the
  // quantity floors
  pat_totals_t [FIRE:UPDATE+2] result_q;
  pat_margin_t                 margin12_q;
  logic        [ LEVELS_W-1:0] levels12_q;
  logic                        spoof_floor12_q;
  logic                        layer_floor12_q;

  always_ff @(posedge clk_i) begin
    result_q <= {result_q[FIRE-1:UPDATE+2], line_q[UPDATE+1]};
    margin12_q <= spoof_margin(
        line_q[UPDATE+1].pulled,
        limits_q[UPDATE+1].spoof_den,
        line_q[UPDATE+1].traded,
        limits_q[UPDATE+1].spoof_num
    );
    levels12_q <= LEVELS_W'($countones(line_q[UPDATE+1].level_map));
    spoof_floor12_q <= line_q[UPDATE+1].pulled >= limits_q[UPDATE+1].spoof_min;
    layer_floor12_q <= line_q[UPDATE+1].pulled >= limits_q[UPDATE+1].layer_min;
  end

  // stage 12: the margin's lower half, and its upper half for either carry
  logic [  HALF_W:0] lower13_q;
  logic [HALF_W-1:0] upper13_q;
  logic [HALF_W-1:0] upper_carry13_q;
  logic              spoof_floor13_q;
  logic              layer13_q;

  always_ff @(posedge clk_i) begin
    lower13_q <= half_add(margin12_q[0][HALF_W-1:0], margin12_q[1][HALF_W-1:0], 1'b0);
    upper13_q <= HALF_W'(half_add(
        margin12_q[0][MARGIN_W-1:HALF_W], margin12_q[1][MARGIN_W-1:HALF_W], 1'b0
    ));
    upper_carry13_q <= HALF_W'(half_add(
        margin12_q[0][MARGIN_W-1:HALF_W], margin12_q[1][MARGIN_W-1:HALF_W], 1'b1
    ));
    spoof_floor13_q <= spoof_floor12_q;
    layer13_q <= layer_floor12_q && (levels12_q >= limits_q[UPDATE+2].layer_levels);
  end

  // stage 13: the spoof test passes on a positive margin
  logic [         HALF_W-1:0] upper13;
  logic [PATTERN_CLASSES-1:0] pass14_q;

  assign upper13 = lower13_q[HALF_W] ? upper_carry13_q : upper13_q;

  always_ff @(posedge clk_i) begin
    pass14_q[0] <= spoof_floor13_q && !upper13[HALF_W-1] &&
                   ((upper13 != '0) || (lower13_q[HALF_W-1:0] != '0));
    pass14_q[1] <= layer13_q;
  end

  // fired bits, read at stage 12 and resolved at stage 14
  logic        [PATTERN_CLASSES-1:0]                      fired_rdata;
  logic        [        LAST:FIRE+1][PATTERN_CLASSES-1:0] fired_line_q;
  logic        [        LAST:FIRE+1]                      fired_write_q;
  episode_id_t [        LAST:FIRE+1]                      fired_id_q;
  logic                                                   fired_pre_hit14_q;
  logic        [PATTERN_CLASSES-1:0]                      fired_pre14_q;

  vq_ram_1r1w #(
      .WIDTH       (PATTERN_CLASSES),
      .DEPTH       (PAT_EPISODES),
      .READ_LATENCY(2)
  ) u_fired (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (fired_write_q[FIRE+1]),
      .waddr_i(fired_id_q[FIRE+1]),
      .wdata_i(fired_line_q[FIRE+1]),
      .re_i   (access_q[FIRE-2].action != ACT_NONE),
      .raddr_i(id12),
      .rdata_o(fired_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_pre_hit14_q <= 1'b0;
    end else begin
      fired_pre_hit14_q <= (fired_write_q[FIRE+1] &&
                            (fired_id_q[FIRE+1] == id13)) ||
                           (fired_write_q[FIRE+2] &&
                            (fired_id_q[FIRE+2] == id13));
    end
  end

  always_ff @(posedge clk_i) begin
    fired_pre14_q <= (fired_write_q[FIRE+1] &&
                      (fired_id_q[FIRE+1] == id13)) ?
                     fired_line_q[FIRE+1] : fired_line_q[FIRE+2];
  end

  // stage 14: a class passing for the first time in its episode is raised
  pat_access_t                       access14;
  logic        [PATTERN_CLASSES-1:0] fired_before;
  logic        [PATTERN_CLASSES-1:0] tested;
  logic        [PATTERN_CLASSES-1:0] raised14;
  logic        [PATTERN_CLASSES-1:0] fired_after;
  logic                              fired_link;

  assign access14   = access_q[FIRE];
  assign fired_link = fired_write_q[FIRE+1] && (fired_id_q[FIRE+1] == id14);

  always_comb begin
    if (access14.action == ACT_RESTART) begin
      fired_before = '0;
    end else if (fired_link) begin
      fired_before = fired_line_q[FIRE+1];
    end else if (fired_pre_hit14_q) begin
      fired_before = fired_pre14_q;
    end else begin
      fired_before = fired_rdata;
    end
    tested = (access14.action == ACT_PULL) ? (pass14_q & limits_q[FIRE].enable) : '0;
    raised14 = tested & ~fired_before;
    fired_after = fired_before | tested;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_write_q <= '0;
    end else begin
      fired_write_q <= {
        fired_write_q[LAST-1], (access14.action == ACT_RESTART) || (access14.action == ACT_PULL)
      };
    end
  end

  always_ff @(posedge clk_i) begin
    fired_line_q <= {fired_line_q[LAST-1], fired_after};
    fired_id_q   <= {fired_id_q[LAST-1], id14};
  end

  // result and read response
  logic [TBL_DATA_W-1:0] read14;

  always_comb begin
    read14 = '0;
    if ((access14.action == ACT_READ) && access14.open) begin
      read14[0] = 1'b1;
      read14[2:1] = fired_before;
      read14[7:4] = access14.gen;
      read14[31:16] = 16'(access14.participant);
      read14[47:32] = 16'(access14.symbol);
      read14[95:64] = result_q[FIRE].traded;
      read14[127:96] = result_q[FIRE].pulled;
      read14[143:128] = result_q[FIRE].orders;
      read14[191:160] = result_q[FIRE].level_map;
      read14[223:192] = 32'(access14.age);
      read14[255:224] = 32'(access14.remaining);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raised_o <= '0;
    end else begin
      raised_o <= raised14;
    end
  end

  always_ff @(posedge clk_i) begin
    trade_side_o  <= (raised14 != '0) ? access14.side : SIDE_BID;
    totals_o      <= (raised14 != '0) ? result_q[FIRE] : '0;
    levels_o      <= (raised14 != '0) ? LEVELS_W'($countones(result_q[FIRE].level_map)) : '0;
    since_trade_o <= (raised14 != '0) ? since_q[FIRE] : '0;
    read_data_o   <= read14;
  end

  `VQ_ASSERT_KNOWN(a_totals_action_known, clk_i, rst_ni, {access_i.action, raised_o})
  `VQ_ASSERT(a_totals_raised_on_pull, clk_i, rst_ni,
             (raised14 != '0) |-> (access14.action == ACT_PULL) && access14.open)
  `VQ_ASSERT_NEVER(a_totals_read_closed, clk_i, rst_ni,
                   (access14.action == ACT_READ) && !access14.open && (read14 != '0))

endmodule
