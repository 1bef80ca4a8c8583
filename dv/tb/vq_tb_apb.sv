`timescale 1ps / 1ps

`include "vq_assert.svh"

module vq_tb_apb (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [63:0] cycle_i,
  input  logic        irq_i,
  output logic        psel_o,
  output logic        penable_o,
  output logic        pwrite_o,
  output logic [11:0] paddr_o,
  output logic [31:0] pwdata_o,
  output logic [3:0]  pstrb_o,
  output logic [2:0]  pprot_o,
  input  logic [31:0] prdata_i,
  input  logic        pready_i,
  input  logic        pslverr_i
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned DRIVE_PS = 100;

  int          log_fd;
  int          live_fd;
  logic [63:0] done_cycle;
  logic [63:0] setup_cycle;
  int unsigned transfers;
  int unsigned back_to_back;
  int unsigned wait_states;
  int unsigned error_held;
  logic        completed_q;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  function automatic void open_log(input string dir);
    log_fd = $fopen({dir, "/apb.log"}, "w");
    live_fd = $fopen({dir, "/apb_live.log"}, "w");
    if (log_fd == 0 || live_fd == 0) begin
      $fatal(1, "apb: cannot write the logs in %s", dir);
    end
  endfunction

  function automatic void close_log();
    if (log_fd != 0) begin
      $fclose(log_fd);
    end
    if (live_fd != 0) begin
      $fdisplay(live_fd, "S %0d %0d %0d %0d", transfers, back_to_back, wait_states,
                error_held);
      $fclose(live_fd);
    end
    log_fd = 0;
    live_fd = 0;
  endfunction

  // outputs change a fixed delay after an edge, so that no process that
  // samples them at the edge can see the new values. A transfer that follows
  // at once starts its setup phase in the cycle after the last access cycle.
  task automatic transfer(input bit write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, output logic [DATA_W-1:0] rdata,
                          output bit err);
    logic ready;
    logic error;

    #(DRIVE_PS);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : '0;
    pstrb_o = write ? 4'hf : 4'h0;
    pprot_o = '0;
    @(posedge clk_i);
    setup_cycle = cycle_i;
    #(DRIVE_PS);

    penable_o = 1'b1;
    forever begin
      @(posedge clk_i);
      ready = pready_i;
      rdata = prdata_i;
      error = pslverr_i;
      done_cycle = cycle_i;
      #(DRIVE_PS);
      if (ready === 1'b1) begin
        break;
      end
    end

    err = (error === 1'b1);
    if (error !== 1'b0 && error !== 1'b1) begin
      $error("apb: pslverr unknown at cycle %0d", done_cycle);
    end
    if (!write && !err && $isunknown(rdata)) begin
      $error("apb: read data unknown at %h, cycle %0d", addr, done_cycle);
    end
    psel_o = 1'b0;
    penable_o = 1'b0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    logic [DATA_W-1:0] unused_rdata;
    bit err;
    transfer(1'b1, addr, data, unused_rdata, err);
    $fdisplay(log_fd, "W %h %h %h %0d", done_cycle, addr, data, err);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, input bit log_it,
                      output logic [DATA_W-1:0] data);
    bit err;
    transfer(1'b0, addr, '0, data, err);
    if (log_it) begin
      $fdisplay(log_fd, "R %h %h %h %0d", done_cycle, addr, data, err);
    end
  endtask

  // a read checked against a range of model states, because traffic runs
  // while it is made; irq_o is logged as it stands after the last edge
  task automatic read_live(input logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] data;
    bit err;
    transfer(1'b0, addr, '0, data, err);
    $fdisplay(live_fd, "R %h %h %h %h %0d %0d", setup_cycle, done_cycle, addr, data, err,
              irq_i);
  endtask

  // transfer statistics
  initial begin
    transfers = 0;
    back_to_back = 0;
    wait_states = 0;
    error_held = 0;
    completed_q = 1'b0;
  end

  always @(posedge clk_i) begin
    if (psel_o && !penable_o && completed_q) begin
      back_to_back++;
    end
    if (psel_o && penable_o && pready_i === 1'b1) begin
      transfers++;
    end
    if (rst_ni === 1'b1 && psel_o && penable_o && pready_i === 1'b0) begin
      wait_states++;
    end
    if (rst_ni === 1'b1 && pslverr_i === 1'b1 && !(psel_o && penable_o && pready_i === 1'b1)) begin
      error_held++;
    end
    completed_q = psel_o && penable_o && pready_i === 1'b1;
  end

  // slave side
  `VQ_ASSERT_KNOWN(a_pready_known, clk_i, rst_ni, psel_o && penable_o ? pready_i : 1'b0)
  `VQ_ASSERT_KNOWN(a_prdata_known, clk_i, rst_ni, psel_o && penable_o ? prdata_i : '0)
  `VQ_ASSERT_KNOWN(a_pslverr_known, clk_i, rst_ni, psel_o && penable_o && pready_i ? pslverr_i : 1'b0)
  `VQ_ASSERT_NEVER(a_ready_in_reset, clk_i, 1'b1, rst_ni === 1'b0 && pready_i === 1'b1)
  `VQ_ASSERT_NEVER(a_error_in_access_only, clk_i, rst_ni, pslverr_i === 1'b1 && !(psel_o && penable_o))

  // master side
  `VQ_ASSERT(a_setup_then_access, clk_i, rst_ni, psel_o && !penable_o |=> psel_o && penable_o)
  `VQ_ASSERT(a_access_after_setup, clk_i, rst_ni, psel_o && penable_o |-> $past(psel_o))
  `VQ_ASSERT(a_access_stable, clk_i, rst_ni,
             psel_o && penable_o |-> $stable(paddr_o) && $stable(pwrite_o) &&
             $stable(pwdata_o) && $stable(pstrb_o) && $stable(pprot_o))
  `VQ_ASSERT(a_held_until_ready, clk_i, rst_ni,
             psel_o && penable_o && pready_i !== 1'b1 |=> psel_o && penable_o)
  `VQ_ASSERT(a_enable_falls, clk_i, rst_ni, psel_o && penable_o && pready_i |=> !penable_o)

endmodule
