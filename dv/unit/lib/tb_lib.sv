`include "vq_assert.svh"

module tb_lib;

  localparam int unsigned ADD_W = 25;
  localparam int unsigned SUM_W = 50;
  localparam int unsigned ROWS = 33;
  localparam int unsigned CYCLES = 20000;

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

  function automatic logic [SUM_W-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // operands: random, then the carry chains' corners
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
    for (int i = 0; i < ROWS; i++) begin
      rows[i] = (cycle % 5 == 0) ? '1 : random_word();
    end
  endtask

  int unsigned errors;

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
