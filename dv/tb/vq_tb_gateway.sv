`timescale 1ps / 1ps

module vq_tb_gateway #(
  parameter int unsigned ENTRIES = 256
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [63:0] cycle_i,
  input  logic [63:0] tdata_i,
  input  logic        tlast_i,
  input  logic        tvalid_i,
  output logic        tready_o
);

  localparam int unsigned PERCENT = 100;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned DRAIN_POLL = 16;
  localparam logic [3:0] CODE_RELEASE_ALL = 4'd0;
  localparam logic [3:0] CODE_CAPS = 4'd1;
  localparam logic [3:0] CODE_RAISE = 4'd2;
  localparam logic [3:0] CODE_RELEASE = 4'd3;
  localparam logic [3:0] CODE_SET = 4'd4;
  localparam logic [3:0] CODE_RESEND = 4'd5;

  typedef enum int unsigned {
    MODE_STEADY,
    MODE_RANDOM,
    MODE_LONG
  } vq_gateway_mode_e;

  int               log_fd;
  string            mode_name;
  vq_gateway_mode_e mode;
  int unsigned      stall_percent;
  int unsigned      stall_cycles;
  int unsigned      burst_beats;
  int unsigned      stall_limit;
  bit               draining;

  bit               waiting;
  int unsigned      stall_left;
  int unsigned      stalls_done;
  int unsigned      taken_since;
  int unsigned      taken;
  int unsigned      stalled_cycles;
  longint           last_valid;
  bit               held;
  logic [63:0]      held_data;
  logic             held_last;
  logic [SEQ_W-1:0] next_seq;

  // cases that leave no trace in the design
  c_gateway_held_at_reset : cover property (@(posedge clk_i) $fell(rst_ni) && held);
  c_gateway_long_stall : cover property (@(posedge clk_i)
      rst_ni && held && stall_left == ENTRIES);

  initial begin
    tready_o = 1'b1;
    draining = 1'b0;
    waiting = 1'b0;
    stall_left = 0;
    stalls_done = 0;
    taken_since = 0;
    taken = 0;
    stalled_cycles = 0;
    last_valid = 0;
    held = 1'b0;
    held_data = '0;
    held_last = 1'b0;
    next_seq = '0;
  end

  function automatic void read_options();
    if (!$value$plusargs("gateway=%s", mode_name)) begin
      mode_name = "steady";
    end
    if (!$value$plusargs("gateway_stall=%d", stall_cycles)) begin
      stall_cycles = 0;
    end
    if (!$value$plusargs("gateway_burst=%d", burst_beats)) begin
      burst_beats = 1;
    end
    if (!$value$plusargs("gateway_stalls=%d", stall_limit)) begin
      stall_limit = 0;
    end
    stall_percent = 0;
    case (mode_name)
      "steady": mode = MODE_STEADY;
      "random": begin
        mode = MODE_RANDOM;
        stall_percent = stall_cycles;
        if (stall_percent >= PERCENT) begin
          $fatal(1, "gateway: random stall of %0d percent", stall_percent);
        end
      end
      "long": begin
        mode = MODE_LONG;
        if (stall_cycles == 0) begin
          $fatal(1, "gateway: long mode needs +gateway_stall=CYCLES");
        end
      end
      default: $fatal(1, "gateway: no mode %s", mode_name);
    endcase
  endfunction

  function automatic void open_log(input string dir);
    read_options();
    log_fd = $fopen({dir, "/throttle.log"}, "w");
    if (log_fd == 0) begin
      $fatal(1, "gateway: cannot write %s/throttle.log", dir);
    end
    $fdisplay(log_fd, "# gateway %s", mode_name);
  endfunction

  function automatic void close_log();
    if (log_fd != 0) begin
      $fclose(log_fd);
    end
    log_fd = 0;
  endfunction

  // ready high until the stream has been idle for quiet cycles, long enough
  // for the FIFO to empty and the sweep to send what it has deferred
  task automatic drain(input longint quiet);
    draining = 1'b1;
    forever begin
      repeat (DRAIN_POLL) begin
        @(posedge clk_i);
      end
      if (tvalid_i !== 1'b1 && longint'(cycle_i) - last_valid >= quiet) begin
        break;
      end
    end
  endtask

  // command fields that the format fixes
  function automatic void check_beat(input logic [63:0] data);
    logic [3:0]       code;
    logic [1:0]       level;
    logic [7:0]       classes;
    logic [15:0]      participant;
    logic [SEQ_W-1:0] seq;

    code = data[63:60];
    level = data[57:56];
    classes = data[55:48];
    participant = data[31:16];
    seq = data[SEQ_W-1:0];
    if (seq !== next_seq) begin
      $error("gateway: sequence number %h where %h was due at cycle %0d", seq, next_seq, cycle_i);
    end
    next_seq = seq + 1'b1;
    if (data[59:58] != 2'b00) begin
      $error("gateway: bits 59:58 set in %h at cycle %0d", data, cycle_i);
    end
    case (code)
      CODE_CAPS: ;
      CODE_RELEASE_ALL, CODE_RAISE, CODE_RELEASE, CODE_SET, CODE_RESEND: begin
        if (data[47:32] != '0) begin
          $error("gateway: bits 47:32 set in %h at cycle %0d", data, cycle_i);
        end
        if (int'(participant) >= ENTRIES) begin
          $error("gateway: participant %0d out of range in %h at cycle %0d", participant, data,
                 cycle_i);
        end
        if (code == CODE_RELEASE_ALL && (level != '0 || classes != '0 || participant != '0)) begin
          $error("gateway: release-all %h with fields set at cycle %0d", data, cycle_i);
        end
        if (code == CODE_RAISE && level == '0) begin
          $error("gateway: raise to level 0 in %h at cycle %0d", data, cycle_i);
        end
        if (code == CODE_RAISE && classes == '0) begin
          $error("gateway: raise without classes in %h at cycle %0d", data, cycle_i);
        end
        if (code == CODE_RELEASE && level != '0) begin
          $error("gateway: release to level %0d in %h at cycle %0d", level, data, cycle_i);
        end
        if ((code == CODE_RELEASE || code == CODE_SET) && classes != '0) begin
          $error("gateway: classes in %h at cycle %0d", data, cycle_i);
        end
      end
      default: $error("gateway: command code %0d in %h at cycle %0d", code, data, cycle_i);
    endcase
  endfunction

  // handshake and capture
  always @(posedge clk_i) begin
    logic ready;
    ready = tready_o;

    if (!rst_ni) begin
      if (tvalid_i === 1'b1) begin
        $error("gateway: tvalid high during core reset at cycle %0d", cycle_i);
      end

      // a beat that the reset meets is withdrawn, and the sequence starts again
      held = 1'b0;
      next_seq = '0;
      waiting = 1'b0;
      stall_left = 0;
      taken_since = 0;
    end else begin
      if (tvalid_i !== 1'b0 && tvalid_i !== 1'b1) begin
        $error("gateway: tvalid unknown at cycle %0d", cycle_i);
      end
      if (held && (tvalid_i !== 1'b1 || tdata_i !== held_data || tlast_i !== held_last)) begin
        $error("gateway: beat withdrawn or changed before it was taken at cycle %0d", cycle_i);
      end
      if (tvalid_i === 1'b1) begin
        last_valid = longint'(cycle_i);
        if (tlast_i !== 1'b1) begin
          $error("gateway: beat without tlast at cycle %0d", cycle_i);
        end
        if ($isunknown(tdata_i)) begin
          $error("gateway: tdata unknown at cycle %0d", cycle_i);
        end
      end

      held = (tvalid_i === 1'b1) && !ready;
      held_data = tdata_i;
      held_last = tlast_i;
      if (held) begin
        stalled_cycles++;
      end

      if (tvalid_i === 1'b1 && ready) begin
        $fdisplay(log_fd, "%h %h", cycle_i, tdata_i);
        check_beat(tdata_i);
        taken++;
        taken_since++;
      end
    end

    // ready for the next edge
    if (draining || mode == MODE_STEADY) begin
      tready_o <= 1'b1;
    end else if (mode == MODE_RANDOM) begin
      tready_o <= ($urandom_range(PERCENT - 1, 0) >= stall_percent);
    end else begin
      // after a burst, ready stays low until a beat is offered and then for
      // the stall, so that commands pile up behind the beat
      if (!waiting && stall_left == 0 && taken_since >= burst_beats &&
          (stall_limit == 0 || stalls_done < stall_limit)) begin
        waiting = 1'b1;
      end
      if (waiting && held) begin
        waiting = 1'b0;
        stall_left = stall_cycles;
        stalls_done++;
      end
      if (stall_left != 0) begin
        stall_left--;
        if (stall_left == 0) begin
          taken_since = 0;
        end
      end
      tready_o <= !(waiting || stall_left != 0);
    end
  end

endmodule
