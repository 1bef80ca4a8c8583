`timescale 1ps / 1ps

module vq_tb_dma (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [63:0] cycle_i,
  input  logic [63:0] tdata_i,
  input  logic [7:0]  tkeep_i,
  input  logic        tlast_i,
  input  logic        tvalid_i,
  output logic        tready_o
);

  localparam int unsigned BEAT_W = 64;
  localparam int unsigned KEEP_W = 8;
  localparam int unsigned PERCENT = 100;
  localparam logic [7:0] TYPE_ALERT = 8'h01;

  typedef struct {
    longint      first_cycle;
    logic [7:0]  session;
    logic [31:0] seq;
  } vq_alert_seen_t;

  int             log_fd;
  int unsigned    stall_percent;
  longint         last_full_stall;
  longint         last_valid;
  int unsigned    records;
  int unsigned    cut_records;
  vq_alert_seen_t alerts[$];

  logic [BEAT_W-1:0] beats[$];
  bit                first_seen;
  longint            first_cycle;
  bit                held;
  logic [BEAT_W-1:0] held_data;
  logic              held_last;

  function automatic void open_log(input string dir);
    log_fd = $fopen({dir, "/dma.log"}, "w");
    if (log_fd == 0) begin
      $fatal(1, "dma: cannot write %s/dma.log", dir);
    end
  endfunction

  function automatic void close_log();
    if (log_fd != 0) begin
      $fclose(log_fd);
    end
    log_fd = 0;
  endfunction

  function automatic void set_stall(input int unsigned percent);
    if (percent > PERCENT) begin
      $fatal(1, "dma: stall of %0d percent", percent);
    end
    stall_percent = percent;
  endfunction

  function automatic bit take_alert(output longint cycle, output logic [7:0] session,
                                    output logic [31:0] seq);
    vq_alert_seen_t alert;
    cycle = 0;
    session = '0;
    seq = '0;
    if (alerts.size() == 0) begin
      return 1'b0;
    end
    alert = alerts.pop_front();
    cycle = alert.first_cycle;
    session = alert.session;
    seq = alert.seq;
    return 1'b1;
  endfunction

  initial begin
    tready_o = 1'b1;
    stall_percent = 0;
    last_full_stall = -1;
    last_valid = 0;
    records = 0;
    cut_records = 0;
    first_seen = 1'b0;
    first_cycle = 0;
    held = 1'b0;
    held_data = '0;
    held_last = 1'b0;
  end

  // ready pattern
  always @(posedge clk_i) begin
    if (stall_percent >= PERCENT) begin
      last_full_stall <= longint'(cycle_i);
    end
    if (stall_percent == 0) begin
      tready_o <= 1'b1;
    end else begin
      tready_o <= ($urandom_range(PERCENT - 1, 0) >= stall_percent);
    end
  end

  // capture
  always @(posedge clk_i) begin
    string text;

    if (!rst_ni) begin
      if (tvalid_i === 1'b1) begin
        $error("dma: tvalid high during core reset at cycle %0d", cycle_i);
      end

      // a record cut by the reset is logged with the beats taken before it
      if (first_seen) begin
        text = $sformatf("X %h %h", first_cycle, cycle_i);
        foreach (beats[i]) begin
          text = {text, $sformatf(" %h", beats[i])};
        end
        $fdisplay(log_fd, "%s", text);
        cut_records++;
      end
      beats.delete();
      first_seen = 1'b0;
      held = 1'b0;
    end else begin
      if (tvalid_i !== 1'b0 && tvalid_i !== 1'b1) begin
        $error("dma: tvalid unknown at cycle %0d", cycle_i);
      end

      // a beat offered and not taken stays on the bus unchanged
      if (held && (tvalid_i !== 1'b1 || tdata_i !== held_data || tlast_i !== held_last)) begin
        $error("dma: beat withdrawn or changed before it was taken at cycle %0d", cycle_i);
      end

      if (tvalid_i === 1'b1) begin
        last_valid = longint'(cycle_i);
        if (!first_seen) begin
          first_seen = 1'b1;
          first_cycle = longint'(cycle_i);
        end
      end

      held = (tvalid_i === 1'b1) && !tready_o;
      held_data = tdata_i;
      held_last = tlast_i;

      if (tvalid_i === 1'b1 && tready_o) begin
        if (tkeep_i !== {KEEP_W{1'b1}}) begin
          $error("dma: tkeep %h at cycle %0d", tkeep_i, cycle_i);
        end
        beats.push_back(tdata_i);

        if (tlast_i) begin
          text = $sformatf("R %h %h", first_cycle, cycle_i);
          foreach (beats[i]) begin
            text = {text, $sformatf(" %h", beats[i])};
          end
          $fdisplay(log_fd, "%s", text);
          if (int'(beats[0][55:48]) != beats.size()) begin
            $error("dma: record of %0d beats has length %0d in its header at cycle %0d",
                   beats.size(), beats[0][55:48], first_cycle);
          end
          if (beats[0][63:56] == TYPE_ALERT && beats.size() > 1) begin
            vq_alert_seen_t alert;
            alert.first_cycle = first_cycle;
            alert.session = beats[1][63:56];
            alert.seq = beats[1][31:0];
            alerts.push_back(alert);
          end
          records++;
          beats.delete();
          first_seen = 1'b0;
        end
      end
    end
  end

endmodule
