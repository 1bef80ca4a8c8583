`include "vq_assert.svh"

module vq_pattern_totals
  import vq_pkg::*, vq_cfg_pkg::*, vq_pattern_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pat_access_t access_i,
    input pat_limits_t limits_i,

    output logic [ SPOOF_CLASSES-1:0]       raised_o,
    output logic [EVIDENCE_BEATS-1:0][63:0] evidence_o,
    output logic [    TBL_DATA_W-1:0]       read_data_o
);

  // stages are counted from the slot's entry into the tracker, as in the
  // control word; this module takes the access at stage 8 and hands the
  // outcome back at stage 14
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
    return (action == ACT_RESTART) || (action == ACT_EXTEND) || (action == ACT_COUNT);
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
  pat_access_t                     access10;
  pat_totals_t                     base10;
  pat_totals_t                     totals10;
  pat_totals_t [UPDATE+1:UPDATE+1] line_q;

  assign access10 = access_q[UPDATE];

  vq_pattern_store #(
      .WIDTH(PAT_TOTALS_BITS)
  ) u_totals (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (access_i.action != ACT_NONE),
      .read_id_i  (id8),
      .next_id_i  (id9),
      .update_id_i(id10),
      .write_i    (writes(access10.action)),
      .word_i     (PAT_TOTALS_BITS'(totals10)),
      .word_o     (base10),
      .written_o  (line_q[UPDATE+1])
  );

  // stage 10: accumulate
  always_comb begin
    totals10 = base10;
    unique case (access10.action)
      ACT_RESTART: begin
        totals10 = '0;
        totals10.traded = access10.qty;
      end
      ACT_EXTEND: totals10.traded = saturating_add(base10.traded, access10.qty);
      ACT_COUNT: begin
        totals10.pulled = saturating_add(base10.pulled, access10.qty);
        totals10.orders = (base10.orders == '1) ? base10.orders : base10.orders + COUNT_W'(1);
        totals10.level_map[access10.level] = 1'b1;
      end
      default: ;
    endcase
  end

  // stage 11: the spoof margin in carry-save form, the level count and the
  // quantity floors. The margin is Q x DEN plus the inverted rows of X x NUM,
  // with 16 to complete the negation.
  logic        [MARGIN_ROWS-1:0][MARGIN_W-1:0] margin_rows;
  logic        [   MARGIN_W-1:0]               margin_sum;
  logic        [   MARGIN_W-1:0]               margin_carry;
  pat_totals_t [  FIRE:UPDATE+2]               result_q;
  pat_margin_t                                 margin12_q;
  logic        [   LEVELS_W-1:0]               levels12_q;
  logic                                        spoof_floor12_q;
  logic                                        layer_floor12_q;

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      margin_rows[i] = limits_q[UPDATE+1].spoof_den[i] ? (MARGIN_W'(line_q[UPDATE+1].pulled) << i) :
                                                         '0;
      margin_rows[16+i] = limits_q[UPDATE+1].spoof_num[i] ?
          ~(MARGIN_W'(line_q[UPDATE+1].traded) << i) : '1;
    end
    margin_rows[MARGIN_ROWS-1] = MARGIN_W'(16);
  end

  vq_carry_save #(
      .WIDTH(MARGIN_W),
      .ROWS (MARGIN_ROWS)
  ) u_margin (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rows_i (margin_rows),
      .sum_o  (margin_sum),
      .carry_o(margin_carry)
  );

  always_ff @(posedge clk_i) begin
    result_q <= {result_q[FIRE-1:UPDATE+2], line_q[UPDATE+1]};
    margin12_q <= {margin_carry, margin_sum};
    levels12_q <= LEVELS_W'($countones(line_q[UPDATE+1].level_map));
    spoof_floor12_q <= line_q[UPDATE+1].pulled >= limits_q[UPDATE+1].spoof_min;
    layer_floor12_q <= line_q[UPDATE+1].pulled >= limits_q[UPDATE+1].layer_min;
  end

  // stage 12: the margin's lower half, and its upper half for either carry
  logic [   HALF_W-1:0]               lower_sum;
  logic                               lower_carry;
  logic [   HALF_W-1:0]               upper_sum;
  logic [   HALF_W-1:0]               upper_carry_sum;
  logic [     HALF_W:0]               lower13_q;
  logic [   HALF_W-1:0]               upper13_q;
  logic [   HALF_W-1:0]               upper_carry13_q;
  logic                               spoof_floor13_q;
  logic                               layer13_q;
  logic [FIRE:UPDATE+3][LEVELS_W-1:0] levels_q;

  vq_prefix_adder #(
      .WIDTH(HALF_W)
  ) u_lower (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .left_i (margin12_q[0][HALF_W-1:0]),
      .right_i(margin12_q[1][HALF_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (lower_sum),
      .carry_o(lower_carry)
  );

  // the carry out of the top half is the sign's overflow and is dropped
  // verilator lint_off PINCONNECTEMPTY
  vq_prefix_adder #(
      .WIDTH(HALF_W)
  ) u_upper (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .left_i (margin12_q[0][MARGIN_W-1:HALF_W]),
      .right_i(margin12_q[1][MARGIN_W-1:HALF_W]),
      .carry_i(1'b0),
      .sum_o  (upper_sum),
      .carry_o()
  );

  vq_prefix_adder #(
      .WIDTH(HALF_W)
  ) u_upper_carry (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .left_i (margin12_q[0][MARGIN_W-1:HALF_W]),
      .right_i(margin12_q[1][MARGIN_W-1:HALF_W]),
      .carry_i(1'b1),
      .sum_o  (upper_carry_sum),
      .carry_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk_i) begin
    lower13_q <= {lower_carry, lower_sum};
    upper13_q <= upper_sum;
    upper_carry13_q <= upper_carry_sum;
    spoof_floor13_q <= spoof_floor12_q;
    layer13_q <= layer_floor12_q && (levels12_q >= limits_q[UPDATE+2].layer_levels);
    levels_q <= {levels_q[FIRE-1:UPDATE+3], levels12_q};
  end

  // stage 13: the spoof test passes on a positive margin
  logic [   HALF_W-1:0] upper13;
  logic [SPOOF_CLASSES-1:0] pass14_q;

  assign upper13 = lower13_q[HALF_W] ? upper_carry13_q : upper13_q;

  always_ff @(posedge clk_i) begin
    pass14_q[0] <= spoof_floor13_q && !upper13[HALF_W-1] &&
                   ((upper13 != '0) || (lower13_q[HALF_W-1:0] != '0));
    pass14_q[1] <= layer13_q;
  end

  // fired bits, read at stage 12 and resolved at stage 14
  pat_access_t                     access14;
  logic        [SPOOF_CLASSES-1:0] fired_stored;
  logic        [SPOOF_CLASSES-1:0] fired_before;
  logic        [SPOOF_CLASSES-1:0] tested;
  logic        [SPOOF_CLASSES-1:0] raised14;
  logic        [SPOOF_CLASSES-1:0] fired_after;

  assign access14 = access_q[FIRE];

  // only the totals read their written word back
  // verilator lint_off PINCONNECTEMPTY
  vq_pattern_store #(
      .WIDTH(SPOOF_CLASSES)
  ) u_fired (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (access_q[FIRE-2].action != ACT_NONE),
      .read_id_i  (id12),
      .next_id_i  (id13),
      .update_id_i(id14),
      .write_i    ((access14.action == ACT_RESTART) || (access14.action == ACT_COUNT)),
      .word_i     (fired_after),
      .word_o     (fired_stored),
      .written_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // stage 14: a class passing for the first time in its episode is raised
  always_comb begin
    if (access14.action == ACT_RESTART) begin
      fired_before = '0;
    end else begin
      fired_before = fired_stored;
    end
    tested = (access14.action == ACT_COUNT) ? (pass14_q & limits_q[FIRE].enable) : '0;
    raised14 = tested & ~fired_before;
    fired_after = fired_before | tested;
  end

  // evidence beats and read response
  always_comb begin
    evidence_o = '0;
    if (raised14 != '0) begin
      evidence_o[0] = {result_q[FIRE].traded, result_q[FIRE].pulled};
      evidence_o[1][63:48] = result_q[FIRE].orders;
      evidence_o[1][40] = access14.side;
      evidence_o[1][37:32] = levels_q[FIRE];
      evidence_o[1][31:0] = result_q[FIRE].level_map;
      evidence_o[2][31:0] = since_q[FIRE];
    end
  end

  always_comb begin
    read_data_o = '0;
    if ((access14.action == ACT_READ) && access14.open) begin
      read_data_o[0] = 1'b1;
      read_data_o[2:1] = fired_before;
      read_data_o[7:4] = access14.gen;
      read_data_o[31:16] = 16'(access14.participant);
      read_data_o[47:32] = 16'(access14.symbol);
      read_data_o[95:64] = result_q[FIRE].traded;
      read_data_o[127:96] = result_q[FIRE].pulled;
      read_data_o[143:128] = result_q[FIRE].orders;
      read_data_o[191:160] = result_q[FIRE].level_map;
      read_data_o[223:192] = 32'(access14.age);
      read_data_o[255:224] = 32'(access14.remaining);
    end
  end

  assign raised_o = raised14;

  `VQ_ASSERT_KNOWN(a_totals_action_known, clk_i, rst_ni, {access_i.action, raised_o})
  `VQ_ASSERT(a_totals_raised_on_pull, clk_i, rst_ni,
             (raised14 != '0) |-> (access14.action == ACT_COUNT) && access14.open)
  `VQ_ASSERT_NEVER(a_totals_read_closed, clk_i, rst_ni,
                   (access14.action == ACT_READ) && !access14.open && (read_data_o != '0))

endmodule
