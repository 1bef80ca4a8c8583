module tb_ram;

  parameter int unsigned CYCLES = 100000;
  parameter int unsigned WATCHDOG = 10000000;

  // single-clock geometries, then the dual-clock ones
  localparam int unsigned SINGLE = 11;
  localparam int unsigned DUAL = 2;

  logic            clk;
  logic            wclk;
  logic            rclk;
  logic            rst_n;
  logic            wrst_n;
  logic            rrst_n;

  logic            single_done      [SINGLE];
  int unsigned     single_errors    [SINGLE];
  longint unsigned single_checked   [SINGLE];
  longint unsigned single_collisions[SINGLE];
  logic            dual_done        [  DUAL];
  int unsigned     dual_errors      [  DUAL];
  longint unsigned dual_checked     [  DUAL];

  // clocks: the core clock, and a slow and a fast clock of unrelated periods
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    wclk = 1'b0;
    forever #64 wclk = ~wclk;
  end

  initial begin
    rclk = 1'b0;
    forever #43 rclk = ~rclk;
  end

  initial begin
    rst_n  = 1'b0;
    wrst_n = 1'b0;
    rrst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge wclk);
    wrst_n = 1'b1;
    repeat (2) @(posedge rclk);
    rrst_n = 1'b1;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "tb_ram: watchdog expired");
  end

  // 32-deep tiles, one bank, width not a multiple of the tile
  tb_ram_1r1w_check #(
      .WIDTH       (200),
      .DEPTH       (32),
      .READ_LATENCY(1),
      .CYCLES      (CYCLES)
  ) u_32x200 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[0]),
      .errors    (single_errors[0]),
      .checked   (single_checked[0]),
      .collisions(single_collisions[0])
  );

  // 64 x 64 tiles, one bank
  tb_ram_1r1w_check #(
      .WIDTH       (128),
      .DEPTH       (64),
      .READ_LATENCY(2),
      .CYCLES      (CYCLES)
  ) u_64x128 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[1]),
      .errors    (single_errors[1]),
      .checked   (single_checked[1]),
      .collisions(single_collisions[1])
  );

  // several banks, the last one partly used
  tb_ram_1r1w_check #(
      .WIDTH       (90),
      .DEPTH       (200),
      .READ_LATENCY(2),
      .CYCLES      (CYCLES)
  ) u_200x90 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[2]),
      .errors    (single_errors[2]),
      .checked   (single_checked[2]),
      .collisions(single_collisions[2])
  );

  tb_ram_1r1w_check #(
      .WIDTH       (70),
      .DEPTH       (512),
      .READ_LATENCY(1),
      .CYCLES      (CYCLES)
  ) u_512x70 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[3]),
      .errors    (single_errors[3]),
      .checked   (single_checked[3]),
      .collisions(single_collisions[3])
  );

  tb_ram_1r1w_check #(
      .WIDTH       (50),
      .DEPTH       (100),
      .READ_LATENCY(1),
      .CYCLES      (CYCLES)
  ) u_100x50 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[4]),
      .errors    (single_errors[4]),
      .checked   (single_checked[4]),
      .collisions(single_collisions[4])
  );

  // packed rows: four, two and two words under the write mask
  tb_ram_1r1w_check #(
      .WIDTH       (16),
      .DEPTH       (1024),
      .READ_LATENCY(1),
      .CYCLES      (CYCLES)
  ) u_1024x16 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[5]),
      .errors    (single_errors[5]),
      .checked   (single_checked[5]),
      .collisions(single_collisions[5])
  );

  tb_ram_1r1w_check #(
      .WIDTH       (32),
      .DEPTH       (1024),
      .READ_LATENCY(2),
      .CYCLES      (CYCLES)
  ) u_1024x32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[6]),
      .errors    (single_errors[6]),
      .checked   (single_checked[6]),
      .collisions(single_collisions[6])
  );

  tb_ram_1r1w_check #(
      .WIDTH       (20),
      .DEPTH       (1024),
      .READ_LATENCY(1),
      .CYCLES      (CYCLES)
  ) u_1024x20 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[7]),
      .errors    (single_errors[7]),
      .checked   (single_checked[7]),
      .collisions(single_collisions[7])
  );

  // packed, with a depth that leaves the last row half empty
  tb_ram_1r1w_check #(
      .WIDTH       (16),
      .DEPTH       (301),
      .READ_LATENCY(2),
      .CYCLES      (CYCLES)
  ) u_301x16 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[8]),
      .errors    (single_errors[8]),
      .checked   (single_checked[8]),
      .collisions(single_collisions[8])
  );

  // registers: below and exactly at the macro threshold
  tb_ram_1r1w_check #(
      .WIDTH       (16),
      .DEPTH       (64),
      .READ_LATENCY(1),
      .CYCLES      (CYCLES)
  ) u_64x16 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[9]),
      .errors    (single_errors[9]),
      .checked   (single_checked[9]),
      .collisions(single_collisions[9])
  );

  tb_ram_1r1w_check #(
      .WIDTH       (32),
      .DEPTH       (128),
      .READ_LATENCY(2),
      .CYCLES      (CYCLES)
  ) u_128x32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .done      (single_done[10]),
      .errors    (single_errors[10]),
      .checked   (single_checked[10]),
      .collisions(single_collisions[10])
  );

  // message fifo geometry, written in the slow clock
  tb_ram_dc_check #(
      .WIDTH (290),
      .DEPTH (32),
      .CYCLES(CYCLES)
  ) u_dc_32x290 (
      .wclk(wclk),
      .wrst_n(wrst_n),
      .rclk(rclk),
      .rrst_n(rrst_n),
      .done(dual_done[0]),
      .errors(dual_errors[0]),
      .checked(dual_checked[0])
  );

  // two banks of 64 x 64 tiles, written in the fast clock
  tb_ram_dc_check #(
      .WIDTH (100),
      .DEPTH (100),
      .CYCLES(CYCLES)
  ) u_dc_100x100 (
      .wclk(rclk),
      .wrst_n(rrst_n),
      .rclk(wclk),
      .rrst_n(wrst_n),
      .done(dual_done[1]),
      .errors(dual_errors[1]),
      .checked(dual_checked[1])
  );

  // results
  initial begin
    int unsigned errors;
    longint unsigned checked;

    errors  = 0;
    checked = 0;
    wait (rst_n);
    for (int unsigned index = 0; index < SINGLE; index++) begin
      wait (single_done[index]);
    end
    for (int unsigned index = 0; index < DUAL; index++) begin
      wait (dual_done[index]);
    end

    for (int unsigned index = 0; index < SINGLE; index++) begin
      errors += single_errors[index];
      checked += single_checked[index];
      if (single_checked[index] == 0)
        $fatal(1, "tb_ram: single-clock case %0d checked nothing", index);
      if (single_collisions[index] == 0) begin
        $fatal(1, "tb_ram: single-clock case %0d never read the word it wrote", index);
      end
    end
    for (int unsigned index = 0; index < DUAL; index++) begin
      errors += dual_errors[index];
      checked += dual_checked[index];
      if (dual_checked[index] == 0) $fatal(1, "tb_ram: dual-clock case %0d checked nothing", index);
    end

    if (errors != 0) $fatal(1, "tb_ram: %0d read mismatches", errors);
`ifdef VQ_RAM_MACROS
    $display("PASS tb_ram with macros: %0d geometries, %0d cycles of read output compared",
             SINGLE + DUAL, checked);
`else
    $display("PASS tb_ram with registers: %0d geometries, %0d cycles of read output compared",
             SINGLE + DUAL, checked);
`endif
    $finish;
  end

endmodule
