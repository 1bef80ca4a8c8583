`include "vq_assert.svh"

module vq_pattern_momentum
  import vq_pkg::*, vq_cfg_pkg::*, vq_pattern_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pat_access_t      access_i,
    input momentum_event_t  event_i,
    input momentum_limits_t limits_i,

    output logic                            raised_o,
    output logic [EVIDENCE_BEATS-1:0][63:0] evidence_o,
    output logic [    TBL_DATA_W-1:0]       read_data_o
);

  // stages as in the spoofing totals: the access arrives at stage 8 and the
  // outcome leaves at stage 14
  localparam int unsigned FIRST = 8;
  localparam int unsigned UPDATE = 10;
  localparam int unsigned FIRE = 14;
  localparam int unsigned LAST = FIRE + 2;

  typedef logic [PAT_EPISODE_W-1:0] episode_id_t;

  function automatic logic writes(input pat_action_e action);
    return (action == ACT_RESTART) || (action == ACT_EXTEND) || (action == ACT_COUNT);
  endfunction

  // slot line
  pat_access_t      [  LAST:FIRST+1] access_q;
  momentum_event_t  [UPDATE:FIRST+1] event_q;
  momentum_limits_t [  FIRE:FIRST+1] limits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
    end else begin
      access_q <= {access_q[LAST-1:FIRST+1], access_i};
    end
  end

  always_ff @(posedge clk_i) begin
    event_q  <= {event_q[UPDATE-1:FIRST+1], event_i};
    limits_q <= {limits_q[FIRE-1:FIRST+1], limits_i};
  end

  episode_id_t id8;
  episode_id_t id9;
  episode_id_t id10;
  episode_id_t id12;
  episode_id_t id13;
  episode_id_t id14;

  assign id8  = {access_i.set, access_i.way, access_i.side};
  assign id9  = {access_q[FIRST+1].set, access_q[FIRST+1].way, access_q[FIRST+1].side};
  assign id10 = {access_q[UPDATE].set, access_q[UPDATE].way, access_q[UPDATE].side};
  assign id12 = {access_q[FIRE-2].set, access_q[FIRE-2].way, access_q[FIRE-2].side};
  assign id13 = {access_q[FIRE-1].set, access_q[FIRE-1].way, access_q[FIRE-1].side};
  assign id14 = {access_q[FIRE].set, access_q[FIRE].way, access_q[FIRE].side};

  // episode totals
  pat_access_t                          access10;
  momentum_event_t                      event10;
  momentum_totals_t                     base10;
  momentum_totals_t                     totals10;
  momentum_totals_t [UPDATE+1:UPDATE+1] line_q;

  assign access10 = access_q[UPDATE];
  assign event10  = event_q[UPDATE];

  vq_pattern_store #(
      .WIDTH(MOMENTUM_TOTALS_BITS)
  ) u_totals (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (access_i.action != ACT_NONE),
      .read_id_i  (id8),
      .next_id_i  (id9),
      .update_id_i(id10),
      .write_i    (writes(access10.action)),
      .word_i     (MOMENTUM_TOTALS_BITS'(totals10)),
      .word_o     (base10),
      .written_o  (line_q[UPDATE+1])
  );

  // stage 10: open, drive or exit. The exit's price test and its sum run
  // side by side, and the test only selects.
  logic           up10;
  logic           further10;
  logic           beyond10;
  logic           counted10;
  logic [QTY_W:0] exited_sum10;

  assign up10 = access10.side == SIDE_BID;

  always_comb begin
    further10 = up10 ? (event10.price[PRICE_W-1:0] > base10.peak) :
                       (event10.price[PRICE_W-1:0] < base10.peak);
    beyond10 = !event10.price[PRICE_W] && (up10 ?
        (base10.exit_reference <= event10.price[PRICE_W-1:0]) :
        (event10.price[PRICE_W-1:0] <= base10.exit_reference));
    counted10 = (access10.action == ACT_COUNT) && base10.exit_valid && beyond10;
    exited_sum10 = {1'b0, base10.exited} + {1'b0, access10.qty};

    totals10 = base10;
    unique case (access10.action)
      ACT_RESTART: begin
        totals10.drive_reference = event10.drive_reference;
        totals10.exit_reference = event10.exit_valid ? event10.exit_reference : '0;
        totals10.exit_valid = event10.exit_valid;
        totals10.peak = event10.price[PRICE_W-1:0];
        totals10.drives = COUNT_W'(1);
        totals10.exited = '0;
      end
      ACT_EXTEND: begin
        totals10.drives = (base10.drives == '1) ? base10.drives : base10.drives + COUNT_W'(1);
        if (further10) begin
          totals10.peak = event10.price[PRICE_W-1:0];
        end
      end
      ACT_COUNT: begin
        if (counted10) begin
          totals10.exited = exited_sum10[QTY_W] ? '1 : exited_sum10[QTY_W-1:0];
        end
      end
      default: ;
    endcase
  end

  // counted exits, carried to the class test
  logic [FIRE:UPDATE+1] counted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
    end else begin
      counted_q <= {counted_q[FIRE-1:UPDATE+1], counted10};
    end
  end

  // stage 11: the move from R to K in direction u, and the drive and exit
  // floors
  momentum_totals_t [FIRE:UPDATE+2] result_q;
  logic             [  PRICE_W-1:0] move_left;
  logic             [  PRICE_W-1:0] move_right;
  logic             [  PRICE_W-1:0] move;
  logic                             move_carry;
  logic             [    PRICE_W:0] move12_q;
  logic                             drives12_q;
  logic                             exited12_q;

  assign move_left  = (access_q[UPDATE+1].side == SIDE_BID) ? line_q[UPDATE+1].peak :
                                                              line_q[UPDATE+1].drive_reference;
  assign move_right = (access_q[UPDATE+1].side == SIDE_BID) ? line_q[UPDATE+1].drive_reference :
                                                              line_q[UPDATE+1].peak;

  vq_prefix_adder #(
      .WIDTH(PRICE_W)
  ) u_move (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .left_i (move_left),
      .right_i(~move_right),
      .carry_i(1'b1),
      .sum_o  (move),
      .carry_o(move_carry)
  );

  always_ff @(posedge clk_i) begin
    result_q   <= {result_q[FIRE-1:UPDATE+2], line_q[UPDATE+1]};
    move12_q   <= {!move_carry, move};
    drives12_q <= line_q[UPDATE+1].drives >= limits_q[UPDATE+1].drives;
    exited12_q <= line_q[UPDATE+1].exited >= limits_q[UPDATE+1].exited;
  end

  // stage 12: the move against the distance, a borrow being a move back
  logic pass13_q;

  always_ff @(posedge clk_i) begin
    pass13_q <= drives12_q && exited12_q && !move12_q[PRICE_W] &&
                (move12_q[PRICE_W-1:0] >= PRICE_W'(limits_q[UPDATE+2].ticks));
  end

  // stage 13
  logic pass14_q;

  always_ff @(posedge clk_i) begin
    pass14_q <= pass13_q;
  end

  // fired bits, read at stage 12 and resolved at stage 14
  pat_access_t access14;
  logic        fired_stored;
  logic        fired_before;
  logic        tested;
  logic        raised14;

  assign access14 = access_q[FIRE];

  // only the totals read their written word back
  // verilator lint_off PINCONNECTEMPTY
  vq_pattern_store #(
      .WIDTH(1)
  ) u_fired (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (access_q[FIRE-2].action != ACT_NONE),
      .read_id_i  (id12),
      .next_id_i  (id13),
      .update_id_i(id14),
      .write_i    ((access14.action == ACT_RESTART) || counted_q[FIRE]),
      .word_i     (fired_before || tested),
      .word_o     (fired_stored),
      .written_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // stage 14: a counted exit that passes for the first time raises the class
  always_comb begin
    if (access14.action == ACT_RESTART) begin
      fired_before = 1'b0;
    end else begin
      fired_before = fired_stored;
    end
    tested   = counted_q[FIRE] && pass14_q && limits_q[FIRE].enable;
    raised14 = tested && !fired_before;
  end

  // evidence beats and read response
  always_comb begin
    evidence_o = '0;
    if (raised14) begin
      evidence_o[0] = {result_q[FIRE].drive_reference, result_q[FIRE].exit_reference};
      evidence_o[1] = {result_q[FIRE].peak, result_q[FIRE].exited};
      evidence_o[2][63:48] = result_q[FIRE].drives;
      evidence_o[2][40] = access14.side;
      evidence_o[2][31:0] = 32'(access14.age);
    end
  end

  always_comb begin
    read_data_o = '0;
    if ((access14.action == ACT_READ) && access14.open) begin
      read_data_o[0] = 1'b1;
      read_data_o[1] = fired_before;
      read_data_o[2] = result_q[FIRE].exit_valid;
      read_data_o[7:4] = access14.gen;
      read_data_o[31:16] = 16'(access14.participant);
      read_data_o[47:32] = 16'(access14.symbol);
      read_data_o[63:48] = result_q[FIRE].drives;
      read_data_o[95:64] = result_q[FIRE].drive_reference;
      read_data_o[127:96] = result_q[FIRE].exit_reference;
      read_data_o[159:128] = result_q[FIRE].peak;
      read_data_o[191:160] = result_q[FIRE].exited;
      read_data_o[223:192] = 32'(access14.age);
      read_data_o[255:224] = 32'(access14.remaining);
    end
  end

  assign raised_o = raised14;

  `VQ_ASSERT_KNOWN(a_momentum_action_known, clk_i, rst_ni, {access_i.action, raised_o})
  `VQ_ASSERT(a_momentum_raised_on_exit, clk_i, rst_ni,
             raised14 |-> (access14.action == ACT_COUNT) && access14.open)
  `VQ_ASSERT_NEVER(a_momentum_counted_closed, clk_i, rst_ni, counted10 && !access10.open)
  `VQ_ASSERT_NEVER(a_momentum_read_closed, clk_i, rst_ni,
                   (access14.action == ACT_READ) && !access14.open && (read_data_o != '0))

endmodule
