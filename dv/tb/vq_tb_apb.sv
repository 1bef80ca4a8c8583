`timescale 1ps / 1ps

module vq_tb_apb (
  input  logic        clk_i,
  input  logic [63:0] cycle_i,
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
  logic [63:0] done_cycle;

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
    if (log_fd == 0) begin
      $fatal(1, "apb: cannot write %s/apb.log", dir);
    end
  endfunction

  function automatic void close_log();
    if (log_fd != 0) begin
      $fclose(log_fd);
    end
    log_fd = 0;
  endfunction

  // outputs change a fixed delay after an edge, so that no process that
  // samples them at the edge can see the new values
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

endmodule
