`include "vq_assert.svh"

module tb_lib;

  localparam int unsigned ADD_W = 25;
  localparam int unsigned SUM_W = 50;
  localparam int unsigned ROWS = 33;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned PICK_W = 64;
  localparam int unsigned PICK_WIDTHS[4] = '{1, 5, 16, 64};

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // adder under test
  logic [ADD_W-1:0] left;
  logic [ADD_W-1:0] right;
  logic             carry_in;
  logic [ADD_W-1:0] sum;
  logic             carry_out;

  vq_prefix_adder #(
      .WIDTH(ADD_W)
  ) u_adder (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .left_i (left),
      .right_i(right),
      .carry_i(carry_in),
      .sum_o  (sum),
      .carry_o(carry_out)
  );

  // reducer under test
  logic [ROWS-1:0][SUM_W-1:0] rows;
  logic [SUM_W-1:0]           reduced_sum;
  logic [SUM_W-1:0]           reduced_carry;

  vq_carry_save #(
      .WIDTH(SUM_W),
      .ROWS (ROWS)
  ) u_reducer (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .rows_i (rows),
      .sum_o  (reduced_sum),
      .carry_o(reduced_carry)
  );

  // priority encoders under test, each width lowest and highest first
  logic [PICK_W-1:0] pick_bits;
  int unsigned       errors;

  for (genvar w = 0; w < 4; w++) begin : g_width
    for (genvar h = 0; h < 2; h++) begin : g_order
      localparam int unsigned WIDTH = PICK_WIDTHS[w];
      localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

      logic               valid;
      logic [INDEX_W-1:0] index;

      vq_priority_encoder #(
          .WIDTH  (WIDTH),
          .INDEX_W(INDEX_W),
          .HIGHEST(h == 1)
      ) u_encoder (
          .clk_i  (clk),
          .rst_ni (rst_n),
          .bits_i (pick_bits[WIDTH-1:0]),
          .valid_o(valid),
          .index_o(index)
      );

      always @(posedge clk) begin
        logic               expected_valid;
        logic [INDEX_W-1:0] expected_index;
        expected_valid = 1'b0;
        expected_index = '0;
        for (int step = 0; step < WIDTH; step++) begin
          int bit_index;
          bit_index = (h == 1) ? WIDTH - 1 - step : step;
          if (pick_bits[bit_index] && !expected_valid) begin
            expected_valid = 1'b1;
            expected_index = INDEX_W'(bit_index);
          end
        end
        if (rst_n && {valid, index} != {expected_valid, expected_index}) begin
          errors++;
          if (errors < 10) $error("encoder %0d/%0d: %h gave %b %0d, expected %b %0d",
                                  WIDTH, h, pick_bits[WIDTH-1:0], valid, index,
                                  expected_valid, expected_index);
        end
      end
    end
  end

  function automatic logic [SUM_W-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // operands: random, then the carry chains' corners, and encoder inputs
  // from empty and single bits to full
  task automatic drive(input int unsigned cycle);
    case (cycle % 8)
      0: begin
        left  = '1;
        right = ADD_W'(1);
      end
      1: begin
        left  = '1;
        right = '0;
      end
      2: begin
        left  = ADD_W'(1);
        right = ADD_W'(1);
      end
      default: begin
        left  = ADD_W'($urandom);
        right = ADD_W'($urandom);
      end
    endcase
    carry_in = $urandom_range(1, 0);
    case (cycle % 6)
      0: pick_bits = '0;
      1: pick_bits = PICK_W'(1) << $urandom_range(PICK_W - 1, 0);
      2: pick_bits = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
      3: pick_bits = '1;
      default: pick_bits = {$urandom, $urandom};
    endcase
    for (int i = 0; i < ROWS; i++) begin
      rows[i] = (cycle % 5 == 0) ? '1 : random_word();
    end
  endtask

  initial begin
    logic [  ADD_W:0] expected_add;
    logic [SUM_W-1:0] expected_total;
    errors = 0;
    rst_n  = 1'b0;
    drive(0);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      drive(cycle);
      @(posedge clk);
      expected_add = (ADD_W + 1)'(left) + (ADD_W + 1)'(right) + (ADD_W + 1)'(carry_in);
      if ({carry_out, sum} != expected_add) begin
        errors++;
        if (errors < 10) $error("adder: %h + %h + %0d gave %h", left, right, carry_in, {carry_out, sum});
      end
      expected_total = '0;
      for (int i = 0; i < ROWS; i++) expected_total += rows[i];
      if (SUM_W'(reduced_sum + reduced_carry) != expected_total) begin
        errors++;
        if (errors < 10) $error("reducer: sum and carry add to %h, rows to %h",
                                SUM_W'(reduced_sum + reduced_carry), expected_total);
      end
      @(negedge clk);
    end

    if (errors != 0) $fatal(1, "tb_lib: %0d errors", errors);
    $display("tb_lib: %0d operand sets, 0 errors", CYCLES);
    $finish;
  end

endmodule
