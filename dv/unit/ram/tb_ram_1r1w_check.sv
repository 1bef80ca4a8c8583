// random traffic on one vq_ram_1r1w against the testbench's own array
module tb_ram_1r1w_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned READ_LATENCY = 1,
    parameter int unsigned CYCLES = 20000
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic            done,
    output int unsigned     errors,
    output longint unsigned checked,
    output longint unsigned collisions
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned MAX_REPORTS = 10;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  // reference array and the read data it predicts, one stage per cycle of latency
  logic [ WIDTH-1:0] reference   [       DEPTH];
  logic [ WIDTH-1:0] expect_line [READ_LATENCY];
  logic              expect_valid[READ_LATENCY];

  vq_ram_1r1w #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  initial if (WIDTH > tb_ram_pkg::RANDOM_W) $fatal(1, "word wider than the random source");

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  // reference update: the read takes the array before this edge's write
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < READ_LATENCY; stage++) begin
        expect_valid[stage] <= 1'b0;
      end
    end else begin
      if (re) begin
        expect_line[0]  <= reference[raddr];
        expect_valid[0] <= 1'b1;
        if (we && (waddr == raddr)) collisions <= collisions + 1;
      end
      for (int unsigned stage = 1; stage < READ_LATENCY; stage++) begin
        expect_line[stage]  <= expect_line[stage-1];
        expect_valid[stage] <= expect_valid[stage-1];
      end
      if (we) begin
        reference[waddr] <= wdata;
      end
    end
  end

  // The output is compared on every cycle once a read has landed, because
  // it must hold the last read word while no read is made.
  always @(negedge clk) begin
    if (rst_n && !done && expect_valid[READ_LATENCY-1]) begin
      checked <= checked + 1;
      if (rdata !== expect_line[READ_LATENCY-1]) begin
        errors <= errors + 1;
        if (errors < MAX_REPORTS) begin
          $error("%m: width %0d depth %0d latency %0d: read %h, expected %h", WIDTH, DEPTH,
                 READ_LATENCY, rdata, expect_line[READ_LATENCY-1]);
        end
      end
    end
  end

  // stimulus, driven on the falling edge
  initial begin
    logic        [ADDR_W-1:0] last_waddr;
    int unsigned              pick;

    done = 1'b0;
    errors = 0;
    checked = 0;
    collisions = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    last_waddr = '0;
    wait (rst_n);

    // fill every word, so that a stray write to a neighbour shows
    for (int unsigned address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_W'(address);
      wdata = WIDTH'(tb_ram_pkg::random_bits());
    end

    // random reads and writes, with reads of the word written in the same
    // cycle and in the cycle before
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (we) last_waddr = waddr;
      we = ($urandom_range(99, 0) < 60);
      waddr = random_address();
      wdata = WIDTH'(tb_ram_pkg::random_bits());
      re = ($urandom_range(99, 0) < 65);
      pick = $urandom_range(7, 0);
      case (pick)
        0, 1: raddr = waddr;
        2: raddr = last_waddr;
        default: raddr = random_address();
      endcase
    end

    @(negedge clk);
    we = 1'b0;
    re = 1'b0;
    repeat (READ_LATENCY + 2) @(negedge clk);
    done = 1'b1;
  end

endmodule
