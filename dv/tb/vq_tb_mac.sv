`timescale 1ps / 1ps

module vq_tb_mac #(
  parameter int unsigned PORT = 0,
  parameter int unsigned HALF_PERIOD_PS = 1280,
  parameter int unsigned PHASE_PS = 0,
  parameter int unsigned CORE_FIRST_EDGE_PS = 870,
  parameter int unsigned CORE_PERIOD_PS = 1739,
  parameter int unsigned DRIVE_PS = 100
) (
  output logic        clk_o,
  output logic        rst_no,
  output logic [63:0] tdata_o,
  output logic [7:0]  tkeep_o,
  output logic        tlast_o,
  output logic        tuser_o,
  output logic        tvalid_o,
  input  logic        tready_i
);

  localparam int unsigned DATA_W = 64;
  localparam int unsigned KEEP_W = 8;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned SESSION_W = 8;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned ETH_HEADER_BYTES = 14;
  localparam int unsigned ETHERTYPE_OFFSET = 12;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned IP_HEADER_BYTES = 20;
  localparam int unsigned UDP_HEADER_BYTES = 8;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;

  typedef struct {
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     seq;
    longint               start_cycle;
    int unsigned          position;
  } vq_msg_end_t;

  string       dir;
  string       files[$];
  bit          edge_reset;
  bit          edge_ready;
  longint      edge_ps;
  vq_msg_end_t ends[$];
  bit          busy;
  int unsigned messages_sent;
  int          log_fd;

  // the edge that will take the last beat of the frame in progress, while
  // tready stays high, and whether a core reset was placed against it
  bit          end_due;
  longint      end_due_ps;
  bit          end_watched;

  // the edge at which the next frame must take its first beat, while a core
  // reset is placed against it
  bit          start_held;
  longint      start_due_ps;

  // the last frame taken whole, and tready after a reset
  string       whole_file;
  int          whole_line;
  bit          ready_due;
  longint      release_cycle;

  // frame shapes for the cover points below
  logic [BYTE_W-1:0] frame_bytes[$];
  int unsigned       padded_frames;
  int unsigned       empty_frames;

  c_frame_padding : cover property (@(posedge clk_o) padded_frames != $past(padded_frames));
  c_frame_empty_payload : cover property (@(posedge clk_o) empty_frames != $past(empty_frames));

  // message ends are timed from the first core edge at or after the mac edge
  function automatic longint core_cycle_at(input longint time_ps);
    longint span;
    span = time_ps - longint'(CORE_FIRST_EDGE_PS);
    if (span <= 0) begin
      return 0;
    end
    return (span + longint'(CORE_PERIOD_PS) - 1) / longint'(CORE_PERIOD_PS);
  endfunction

  function automatic void open_log(input string path);
    dir = path;
    log_fd = $fopen($sformatf("%s/mac%0d.log", dir, PORT), "w");
    if (log_fd == 0) begin
      $fatal(1, "mac%0d: cannot write %s/mac%0d.log", PORT, dir, PORT);
    end
  endfunction

  function automatic void close_log();
    if (log_fd != 0) begin
      $fclose(log_fd);
    end
    log_fd = 0;
  endfunction

  function automatic void queue_file(input string name);
    files.push_back(name);
  endfunction

  function automatic bit idle();
    return (files.size() == 0) && !busy;
  endfunction

  // the first rising edge at or after a time
  function automatic longint edge_at_or_after(input longint time_ps);
    longint first;
    longint period;
    first = longint'(PHASE_PS) + longint'(HALF_PERIOD_PS);
    period = 2 * longint'(HALF_PERIOD_PS);
    if (time_ps <= first) begin
      return first;
    end
    return first + ((time_ps - first + period - 1) / period) * period;
  endfunction

  // holds the next frame until the edge at time_ps, which then takes its first beat
  function automatic void hold_start(input longint time_ps);
    start_due_ps = time_ps;
    start_held = 1'b1;
  endfunction

  // the first recorded end of a message, dropping the records before it, whose
  // messages never reached the merge
  function automatic bit take_start(input logic [SESSION_W-1:0] session,
                                    input logic [SEQ_W-1:0] seq,
                                    output longint start_cycle,
                                    output int unsigned position);
    for (int i = 0; i < ends.size(); i++) begin
      if (ends[i].session == session && ends[i].seq == seq) begin
        start_cycle = ends[i].start_cycle;
        position = ends[i].position;
        for (int j = 0; j <= i; j++) begin
          void'(ends.pop_front());
        end
        return 1'b1;
      end
    end
    start_cycle = 0;
    position = 0;
    return 1'b0;
  endfunction

  function automatic int unsigned frame_word(input int unsigned offset);
    return {frame_bytes[offset], frame_bytes[offset+1]};
  endfunction

  // A whole frame is counted only when its headers would pass the header
  // checks other than the address filter, so a frame dropped for a header
  // fault never counts.
  function automatic void note_frame_shape(input logic user);
    int unsigned eth_length;
    int unsigned ip_header;
    int unsigned ip_length;
    int unsigned udp_at;
    int unsigned udp_length;
    int unsigned checksum;

    eth_length = ETH_HEADER_BYTES;
    if (frame_bytes.size() >= ETH_HEADER_BYTES && frame_word(ETHERTYPE_OFFSET) == ETHERTYPE_VLAN) begin
      eth_length += VLAN_TAG_BYTES;
    end
    if (user || frame_bytes.size() < eth_length + IP_HEADER_BYTES + UDP_HEADER_BYTES) begin
      return;
    end
    if (frame_word(eth_length - 2) != ETHERTYPE_IPV4 || frame_bytes[eth_length][7:4] != 4'd4) begin
      return;
    end

    ip_header = 4 * int'(frame_bytes[eth_length][3:0]);
    ip_length = frame_word(eth_length + 2);
    udp_at = eth_length + ip_header;
    if (ip_header < IP_HEADER_BYTES || frame_bytes.size() < udp_at + UDP_HEADER_BYTES) begin
      return;
    end
    if (frame_bytes[eth_length+9] != PROTOCOL_UDP || (frame_word(eth_length + 6) & 16'h3FFF) != 0) begin
      return;
    end
    checksum = 0;
    for (int unsigned offset = 0; offset < ip_header; offset += 2) begin
      checksum += frame_word(eth_length + offset);
    end
    checksum = (checksum & 16'hFFFF) + (checksum >> 16);
    checksum = (checksum & 16'hFFFF) + (checksum >> 16);
    if (checksum != 16'hFFFF) begin
      return;
    end
    udp_length = frame_word(udp_at + 4);
    if (ip_length != ip_header + udp_length || frame_bytes.size() < eth_length + ip_length) begin
      return;
    end

    if (frame_bytes.size() > eth_length + ip_length) begin
      padded_frames++;
    end
    if (udp_length == UDP_HEADER_BYTES) begin
      empty_frames++;
    end
  endfunction

  // clock
  initial begin
    clk_o = 1'b0;
    #(PHASE_PS);
    forever begin
      #(HALF_PERIOD_PS);
      clk_o = ~clk_o;
    end
  end

  // assert between mac edges, so that no flop sees the reset and an edge at
  // the same time, and release on an edge
  task automatic power_on(input int unsigned cycles);
    @(posedge clk_o);
    #(HALF_PERIOD_PS / 2);
    rst_no = 1'b0;
    repeat (cycles) begin
      @(posedge clk_o);
    end
    rst_no <= 1'b1;
  endtask

  task automatic reset(input int unsigned cycles);
    @(posedge clk_o);
    #(HALF_PERIOD_PS / 2);
    hold_reset(cycles);
  endtask

  // called half a mac cycle after an edge
  task automatic hold_reset(input int unsigned cycles);
    rst_no = 1'b0;
    ready_due = 1'b0;
    $fdisplay(log_fd, "P %h %0s %0d %h", core_cycle_at($time), whole_file, whole_line, $time);
    repeat (cycles) begin
      @(posedge clk_o);
    end
    rst_no <= 1'b1;
    release_cycle = core_cycle_at($time);
    ready_due = 1'b1;
  endtask

  // a frame held for a core reset must start at its edge
  always @(posedge clk_o) begin
    if (start_held && $time > start_due_ps) begin
      $error("mac%0d: no frame started at %0d ps, where the core reset was placed against it", PORT,
             start_due_ps);
      start_held = 1'b0;
    end
  end

  // the first edge after a release at which tready is high
  always @(posedge clk_o) begin
    if (ready_due && rst_no && tready_i) begin
      $fdisplay(log_fd, "U %h %h", release_cycle, core_cycle_at($time));
      ready_due = 1'b0;
    end
  end

  // inputs are sampled at the edge and outputs change a fixed delay after it
  task automatic next_edge();
    @(posedge clk_o);
    edge_ps = $time;
    edge_reset = !rst_no;
    edge_ready = tready_i;
    #(DRIVE_PS);
  endtask

  // driver
  initial begin
    rst_no = 1'b0;
    busy = 1'b0;
    messages_sent = 0;
    end_due = 1'b0;
    end_due_ps = 0;
    end_watched = 1'b0;
    start_held = 1'b0;
    start_due_ps = 0;
    whole_file = "-";
    whole_line = 0;
    ready_due = 1'b0;
    release_cycle = 0;
    padded_frames = 0;
    empty_frames = 0;
    tvalid_o = 1'b0;
    tdata_o = '0;
    tkeep_o = '0;
    tlast_o = 1'b0;
    tuser_o = 1'b0;

    // a design that starts from random state takes the reset on its edge
    if ($test$plusargs("random_start")) begin
      rst_no = 1'b1;
      #(DRIVE_PS);
      rst_no = 1'b0;
    end

    forever begin
      if (files.size() != 0) begin
        busy = 1'b1;
        send_file(files.pop_front());
        busy = 1'b0;
      end else begin
        tvalid_o = 1'b0;
        next_edge();
      end
    end
  end

  task automatic send_file(input string name);
    string       lines[$];
    string       line;
    string       kind;
    int          fd;
    int          fields;
    int          index;
    int          frame_start;
    int          beats;
    int unsigned span;
    int unsigned frame_messages;
    bit          in_frame;
    bit          skipping;
    bit          skip_gaps;
    bit          last_sent;
    longint      last_edge_ps;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic        last;
    logic        user;
    string       ahead_kind;
    logic [DATA_W-1:0] ahead_data;
    logic [KEEP_W-1:0] ahead_keep;
    logic        ahead_last;
    logic        ahead_user;
    int unsigned ahead_gap;
    int unsigned gap;
    int unsigned delay;
    int unsigned hold;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0] seq;
    vq_msg_end_t msg_end;

    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) begin
      $fatal(1, "mac%0d: cannot read %s/%s", PORT, dir, name);
    end
    while ($fgets(line, fd) != 0) begin
      lines.push_back(line);
    end
    $fclose(fd);

    index = 0;
    frame_start = 0;
    beats = 0;
    frame_messages = 0;
    in_frame = 1'b0;
    skipping = 1'b0;
    skip_gaps = 1'b0;
    last_sent = 1'b0;
    last_edge_ps = 0;
    while (index < lines.size()) begin
      line = lines[index];
      kind = "";
      fields = $sscanf(line, "%s", kind);
      if (fields < 1) begin
        index++;
        continue;
      end

      case (kind)
        "B": begin
          fields = $sscanf(line, "B %h %h %h %h", data, keep, last, user);
          if (fields != 4) begin
            $fatal(1, "mac%0d: %s line %0d not parsed: %s", PORT, name, index + 1, line);
          end

          // rest of a frame cut by a reset
          if (skipping) begin
            if (last) begin
              skipping = 1'b0;
              in_frame = 1'b0;
            end
            last_sent = 1'b0;
            index++;
            continue;
          end

          if (!in_frame) begin
            while (!rst_no) begin
              tvalid_o = 1'b0;
              next_edge();
            end
            while (start_held && edge_ps + 2 * longint'(HALF_PERIOD_PS) < start_due_ps) begin
              tvalid_o = 1'b0;
              next_edge();
            end
            in_frame = 1'b1;
            frame_start = index;
            beats = 0;
            frame_messages = 0;
            skip_gaps = 1'b0;

            // mac cycles from the first beat to the last, idle cycles included
            span = 0;
            for (int ahead = index; ahead < lines.size(); ahead++) begin
              ahead_kind = "";
              void'($sscanf(lines[ahead], "%s", ahead_kind));
              if (ahead_kind == "G" && $sscanf(lines[ahead], "G %h", ahead_gap) == 1) begin
                span += ahead_gap;
              end else if (ahead_kind == "B" && $sscanf(lines[ahead], "B %h %h %h %h", ahead_data,
                                                        ahead_keep, ahead_last, ahead_user) == 4) begin
                span++;
                if (ahead_last) begin
                  break;
                end
              end
            end
          end

          tvalid_o = 1'b1;
          tdata_o = data;
          tkeep_o = keep;
          tlast_o = last;
          tuser_o = user;
          forever begin
            next_edge();
            if (edge_reset || edge_ready) begin
              break;
            end
          end

          if (edge_reset) begin
            tvalid_o = 1'b0;
            last_sent = 1'b0;
            if (end_watched) begin
              $error("mac%0d: %s line %0d cut by a port reset before the core reset placed against it",
                     PORT, name, frame_start + 1);
            end
            end_due = 1'b0;
            end_watched = 1'b0;
            // a frame that had not started is sent again after the reset
            if (beats == 0) begin
              in_frame = 1'b0;
              index = frame_start;
              continue;
            end
            $fdisplay(log_fd, "X %h %0s %0d %h", core_cycle_at(edge_ps), name, frame_start + 1,
                      beats);
            skipping = !last;
            in_frame = 1'b0;
            index++;
            continue;
          end

          if (beats == 0) begin
            $fdisplay(log_fd, "S %h %0s %0d %h", core_cycle_at(edge_ps), name, frame_start + 1, edge_ps);
            if (start_held && edge_ps != start_due_ps) begin
              $error("mac%0d: first beat of %s line %0d taken at %0d ps, the core reset placed against %0d ps",
                     PORT, name, frame_start + 1, edge_ps, start_due_ps);
            end
            start_held = 1'b0;
            frame_bytes.delete();
            end_due_ps = edge_ps + longint'(span - 1) * 2 * HALF_PERIOD_PS;
            end_due = 1'b1;
          end
          for (int i = 0; i < KEEP_W; i++) begin
            if (keep[i]) begin
              frame_bytes.push_back(data[BYTE_W*i+:BYTE_W]);
            end
          end
          beats++;
          last_sent = 1'b1;
          last_edge_ps = edge_ps;
          if (last) begin
            $fdisplay(log_fd, "L %h %0s %0d", edge_ps, name, frame_start + 1);
            if (end_watched && edge_ps != end_due_ps) begin
              $error("mac%0d: last beat of %s line %0d taken at %0d ps, the core reset placed against %0d ps",
                     PORT, name, frame_start + 1, edge_ps, end_due_ps);
            end
            end_due = 1'b0;
            end_watched = 1'b0;
            in_frame = 1'b0;
            whole_file = name;
            whole_line = frame_start + 1;
            note_frame_shape(user);
          end
        end

        "M": begin
          fields = $sscanf(line, "M %d %d", session, seq);
          if (fields != 2) begin
            $fatal(1, "mac%0d: %s line %0d not parsed: %s", PORT, name, index + 1, line);
          end
          // the frame names every message of its payload, in order
          if (last_sent) begin
            msg_end.session = session;
            msg_end.seq = seq;
            msg_end.start_cycle = core_cycle_at(last_edge_ps);
            msg_end.position = frame_messages;
            ends.push_back(msg_end);
            messages_sent++;
          end
          frame_messages++;
        end

        "G": begin
          fields = $sscanf(line, "G %h", gap);
          if (fields != 1) begin
            $fatal(1, "mac%0d: %s line %0d not parsed: %s", PORT, name, index + 1, line);
          end
          last_sent = 1'b0;
          if (!skip_gaps && !skipping) begin
            tvalid_o = 1'b0;
            for (int unsigned cycle = 0; cycle < gap; cycle++) begin
              next_edge();
              if (edge_reset) begin
                skip_gaps = 1'b1;
                break;
              end
            end
          end
        end

        "R": begin
          fields = $sscanf(line, "R %h %h", delay, hold);
          if (fields != 2 || in_frame || skipping) begin
            $fatal(1, "mac%0d: %s line %0d not parsed: %s", PORT, name, index + 1, line);
          end
          // the reset falls delay mac cycles after the edge of the beat before
          last_sent = 1'b0;
          tvalid_o = 1'b0;
          repeat (delay) begin
            next_edge();
          end
          #(HALF_PERIOD_PS / 2 - DRIVE_PS);
          hold_reset(hold);
        end

        default: begin
          $fatal(1, "mac%0d: %s line %0d not parsed: %s", PORT, name, index + 1, line);
        end
      endcase
      index++;
    end

    if (in_frame || skipping) begin
      $fatal(1, "mac%0d: %s ends inside a frame", PORT, name);
    end
    tvalid_o = 1'b0;
  endtask

endmodule
