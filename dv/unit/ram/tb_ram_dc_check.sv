// random traffic on one vq_ram_dc against the testbench's own array
module tb_ram_dc_check #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned CYCLES = 20000
) (
    input  logic            wclk,
    input  logic            wrst_n,
    input  logic            rclk,
    input  logic            rrst_n,
    output logic            done,
    output int unsigned     errors,
    output longint unsigned checked
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned MAX_REPORTS = 10;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              filled;

  logic [ WIDTH-1:0] reference    [DEPTH];
  logic [ WIDTH-1:0] expect_word;
  logic              expect_valid;

  vq_ram_dc #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wclk_i (wclk),
      .wrst_ni(wrst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .rclk_i (rclk),
      .rrst_ni(rrst_n),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  initial if (WIDTH > tb_ram_pkg::RANDOM_W) $fatal(1, "word wider than the random source");

  // reference, written in the write clock and read in the read clock
  always @(posedge wclk) begin
    if (wrst_n && we) begin
      reference[waddr] <= wdata;
    end
  end

  always @(posedge rclk) begin
    if (!rrst_n) begin
      expect_valid <= 1'b0;
    end else if (re) begin
      expect_word  <= reference[raddr];
      expect_valid <= 1'b1;
    end
  end

  // compared on every read cycle, so the held word is checked too
  always @(negedge rclk) begin
    if (rrst_n && !done && expect_valid) begin
      checked <= checked + 1;
      if (rdata !== expect_word) begin
        errors <= errors + 1;
        if (errors < MAX_REPORTS) begin
          $error("%m: width %0d depth %0d: read %h, expected %h", WIDTH, DEPTH, rdata, expect_word);
        end
      end
    end
  end

  // writer
  initial begin
    filled = 1'b0;
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    wait (wrst_n);
    for (int unsigned address = 0; address < DEPTH; address++) begin
      @(negedge wclk);
      we = 1'b1;
      waddr = ADDR_W'(address);
      wdata = WIDTH'(tb_ram_pkg::random_bits());
    end
    @(negedge wclk);
    we = 1'b0;
    filled = 1'b1;
    forever begin
      @(negedge wclk);
      we = ($urandom_range(99, 0) < 60);
      waddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata = WIDTH'(tb_ram_pkg::random_bits());
    end
  end

  // reader, which ends the run
  initial begin
    done = 1'b0;
    errors = 0;
    checked = 0;
    re = 1'b0;
    raddr = '0;
    wait (rrst_n && filled);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge rclk);
      re = ($urandom_range(99, 0) < 65);
      raddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
    end
    @(negedge rclk);
    re = 1'b0;
    repeat (3) @(negedge rclk);
    done = 1'b1;
  end

endmodule
