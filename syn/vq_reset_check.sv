module vq_reset_check;
  timeunit 1ps; timeprecision 1ps;

  localparam time CORE_HALF = 870ps;
  localparam time MAC0_HALF = 1280ps;
  localparam time MAC1_HALF = 1281ps;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 40000;

  logic clk;
  logic mac0_clk;
  logic mac1_clk;
  logic rst_n = 1'b0;
  logic mac0_rst_n = 1'b0;
  logic mac1_rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    mac0_clk = 1'b0;
    mac1_clk = 1'b0;
  end

  always #CORE_HALF clk = ~clk;
  always #MAC0_HALF mac0_clk = ~mac0_clk;
  always #MAC1_HALF mac1_clk = ~mac1_clk;

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [63:0] dma_tdata;
  logic [ 7:0] dma_tkeep;
  logic        dma_tlast;
  logic        dma_tvalid;
  logic [63:0] thr_tdata;
  logic        thr_tlast;
  logic        thr_tvalid;
  logic        mac0_tready;
  logic        mac1_tready;
  logic        irq;

  // inputs idle and known
  vq_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_ns_i    (64'd0),
      .mac0_clk_i   (mac0_clk),
      .mac0_rst_ni  (mac0_rst_n),
      .mac0_tdata_i (64'd0),
      .mac0_tkeep_i (8'd0),
      .mac0_tlast_i (1'b0),
      .mac0_tuser_i (1'b0),
      .mac0_tvalid_i(1'b0),
      .mac0_tready_o(mac0_tready),
      .mac1_clk_i   (mac1_clk),
      .mac1_rst_ni  (mac1_rst_n),
      .mac1_tdata_i (64'd0),
      .mac1_tkeep_i (8'd0),
      .mac1_tlast_i (1'b0),
      .mac1_tuser_i (1'b0),
      .mac1_tvalid_i(1'b0),
      .mac1_tready_o(mac1_tready),
      .psel_i       (1'b0),
      .penable_i    (1'b0),
      .pwrite_i     (1'b0),
      .paddr_i      (12'd0),
      .pwdata_i     (32'd0),
      .pstrb_i      (4'd0),
      .pprot_i      (3'd0),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .dma_tdata_o  (dma_tdata),
      .dma_tkeep_o  (dma_tkeep),
      .dma_tlast_o  (dma_tlast),
      .dma_tvalid_o (dma_tvalid),
      .dma_tready_i (1'b1),
      .thr_tdata_o  (thr_tdata),
      .thr_tvalid_o (thr_tvalid),
      .thr_tlast_o  (thr_tlast),
      .thr_tready_i (1'b1),
      .irq_o        (irq)
  );

  logic [16:0] control;
  assign control = {
    mac0_tready,
    mac1_tready,
    pready,
    pslverr,
    dma_tvalid,
    dma_tlast,
    dma_tkeep,
    thr_tvalid,
    thr_tlast,
    irq
  };

  // data outputs are not checked
  logic unused_data;
  assign unused_data = ^{prdata, dma_tdata, thr_tdata};

  int unsigned unknown_cycles = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    mac0_rst_n = 1'b1;
    mac1_rst_n = 1'b1;

    // every control output known on each cycle after the release, through
    // the initialization sweep; sampled half a cycle after the edge
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (unknown_cycles < 10) begin
          $display("%t: unknown control output %b", $time, control);
        end
        unknown_cycles++;
      end
    end

    if (unknown_cycles != 0) begin
      $error("control outputs unknown on %0d of %0d cycles after reset", unknown_cycles,
             CHECK_CYCLES);
    end else begin
      $display("control outputs known on all %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
