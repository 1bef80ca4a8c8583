module tb_window;
  import vq_pkg::*, vq_cfg_pkg::*;

  parameter int unsigned KEYS = 16;
  parameter int unsigned LANES = 2;
  parameter int unsigned RANDOM_CYCLES = 200000;
  // the longest pane is 62.5 ms and both ports carry at most 195.3125M events
  // a second, so one counter sees at most 12,207,032 events in a pane
  parameter int unsigned LONGEST_PANE_EVENTS = 12207032;

  localparam int unsigned KEY_W = $clog2(KEYS);
  localparam int unsigned TAG_W = PANE_TAG_W;
  localparam int unsigned UPDATE_DELAY = 4;

  logic clk;
  logic rst_n;

  logic req_valid;
  logic [KEY_W-1:0] req_key;
  logic [TAG_W-1:0] pane;
  logic [LANES-1:0] inc;
  logic [LANES-1:0][PANE_COUNT_W-1:0] base;
  logic link;
  logic upd_valid;
  logic [LANES-1:0][PANES-1:0][PANE_COUNT_W-1:0] upd_pane;
  logic res_valid;
  logic [TAG_W-1:0] res_tag;
  logic [LANES-1:0][TOTAL_W-1:0] res_total;
  logic init_done;

  // stimulus as driven, before the increment delay
  logic drive_valid;
  logic [KEY_W-1:0] drive_key;
  logic [LANES-1:0] drive_inc;
  logic [31:0] pane_number;
  logic [LANES-1:0] inc_line[UPDATE_DELAY];

  longint unsigned results;
  longint unsigned requests;
  longint unsigned checked = 0;
  bit run_longest;
  int unsigned jump_list[] = '{1, 15, 16, 17, 40, 1000, 2, 14};

  vq_window_bank #(
      .KEYS (KEYS),
      .LANES(LANES)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_key_i  (req_key),
      .pane_i     (pane),
      .base_o     (base),
      .link_o     (link),
      .inc_i      (inc),
      .bias_i     ('0),
      .upd_valid_o(upd_valid),
      .upd_pane_o (upd_pane),
      .res_valid_o(res_valid),
      .res_tag_o  (res_tag),
      .res_total_o(res_total),
      .init_done_o(init_done)
  );

  vq_window_bank_check #(
      .KEYS (KEYS),
      .LANES(LANES)
  ) u_check (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req_valid_i     (req_valid),
      .req_key_i       (req_key),
      .pane_i          (pane),
      .inc_i           (inc),
      .init_done_i     (init_done),
      .upd_valid_i     (upd_valid),
      .upd_pane_i      (upd_pane),
      .res_valid_i     (res_valid),
      .res_tag_i       (res_tag),
      .res_total_i     (res_total),
      .wrap_o          (),
      .result_expired_o(),
      .result_step_o   ()
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  assign req_valid = drive_valid;
  assign req_key   = drive_key;
  assign pane      = pane_number[TAG_W-1:0];
  assign inc       = inc_line[UPDATE_DELAY-1];

  always_ff @(posedge clk) begin
    inc_line[0] <= drive_valid ? drive_inc : '0;
    for (int k = 1; k < UPDATE_DELAY; k++) begin
      inc_line[k] <= inc_line[k-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results <= 0;
    end else if (res_valid) begin
      results <= results + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && res_valid) checked <= checked + 1;
  end

  // watchdog
  initial begin
    #(2 * 64'd40000000);
    $fatal(1, "tb_window: watchdog expired");
  end

  // window totals equal the sum of their panes at every result
  property p_total_is_sum;
    @(posedge clk) disable iff (!rst_n) res_valid |-> (res_total == sum_panes(
        $past(upd_pane)
    ));
  endproperty
  a_total_is_sum :
  assert property (p_total_is_sum)
  else $error("tb_window: a running total is not the sum of its panes");

  function automatic logic [LANES-1:0][TOTAL_W-1:0] sum_panes(
      input logic [LANES-1:0][PANES-1:0][PANE_COUNT_W-1:0] panes);
    for (int l = 0; l < LANES; l++) begin
      sum_panes[l] = '0;
      for (int j = 0; j < PANES; j++) begin
        sum_panes[l] = sum_panes[l] + TOTAL_W'(panes[l][j]);
      end
    end
  endfunction

  // one slot: an access when valid is set, else an idle slot for the
  // scrubber; stimulus changes and outputs are sampled on the falling edge
  task automatic slot(input bit valid, input int unsigned key, input logic [LANES-1:0] incs);
    drive_valid = valid;
    drive_key   = KEY_W'(key);
    drive_inc   = incs;
    if (valid) requests++;
    @(negedge clk);
    drive_valid = 1'b0;
  endtask

  task automatic idle(input int unsigned slots);
    repeat (slots) slot(1'b0, 0, '0);
  endtask

  task automatic advance(input int unsigned panes);
    pane_number = pane_number + panes;
  endtask

  // read a word brought up to the current pane
  task automatic read_totals(input int unsigned key, output logic [LANES-1:0][TOTAL_W-1:0] totals);
    longint unsigned mine;
    mine = requests;
    slot(1'b1, key, '0);
    while (!(res_valid && (results == mine))) begin
      slot(1'b0, 0, '0);
    end
    totals = res_total;
  endtask

  task automatic expect_total(input int unsigned key, input int unsigned lane,
                              input longint unsigned expected, input string what);
    logic [LANES-1:0][TOTAL_W-1:0] totals;
    read_totals(key, totals);
    if (totals[lane] != TOTAL_W'(expected)) begin
      $error("tb_window: %s: key %0d lane %0d total %0d, expected %0d", what, key, lane,
             totals[lane], expected);
    end
  endtask

  // an event in the same slot as the expiry of its counter's pane
  task automatic test_expiry_with_event();
    int unsigned key = 1;
    for (int p = 0; p < PANES; p++) begin
      slot(1'b1, key, LANES'(1));
      advance(1);
    end
    // this slot expires the first pane and counts the event in the same access
    slot(1'b1, key, LANES'(1));
    idle(8);
    expect_total(key, 0, PANES, "event at its pane's expiry");
    advance(1);
    slot(1'b1, key, LANES'(1));
    slot(1'b1, key, LANES'(1));
    idle(8);
    expect_total(key, 0, PANES + 1, "two events at a pane's expiry");
  endtask

  // one word filled over a whole window, then read after a jump
  task automatic test_jump(input int unsigned key, input int unsigned jump);
    longint unsigned expected;
    idle(8);
    advance(PANES);
    for (int p = 0; p < PANES; p++) begin
      slot(1'b1, key, '1);
      if (p != PANES - 1) advance(1);
    end
    advance(jump);
    expected = (jump >= PANES) ? 0 : PANES - jump;
    expect_total(key, 0, expected, $sformatf("jump of %0d panes", jump));
    expect_total(key, LANES - 1, expected, $sformatf("jump of %0d panes", jump));
  endtask

  // back-to-back accesses to one word and to words a few slots apart
  task automatic test_back_to_back();
    int unsigned hot = 2;
    longint unsigned count = 0;
    idle(8);
    advance(PANES);
    repeat (12) begin
      slot(1'b1, hot, LANES'(1));
      count++;
    end
    for (int gap = 1; gap < 8; gap++) begin
      repeat (6) begin
        slot(1'b1, hot, LANES'(1));
        count++;
        for (int g = 1; g < gap; g++) slot(1'b1, 3 + g % 3, LANES'(1));
      end
    end
    // pane advances inside a burst of one word
    repeat (5) begin
      slot(1'b1, hot, LANES'(1));
      count++;
      advance(1);
      slot(1'b1, hot, LANES'(1));
      count++;
    end
    idle(8);
    expect_total(hot, 0, count, "back-to-back events on one word");
  endtask

  // the longest pane at the full event rate into one counter
  task automatic test_longest_pane();
    int unsigned key = 0;
    idle(8);
    advance(PANES);
    drive_valid = 1'b1;
    drive_key   = KEY_W'(key);
    drive_inc   = LANES'(1);
    repeat (LONGEST_PANE_EVENTS) @(negedge clk);
    requests += LONGEST_PANE_EVENTS;
    drive_valid = 1'b0;
    idle(8);
    expect_total(key, 0, LONGEST_PANE_EVENTS, "longest pane");
    advance(PANES - 1);
    expect_total(key, 0, LONGEST_PANE_EVENTS, "longest pane, last pane of its window");
    advance(1);
    expect_total(key, 0, 0, "longest pane, expired");
  endtask

  // a word left alone while the pane moves by the whole tag range must read
  // empty, which only holds if the scrubber keeps its tag fresh
  task automatic test_scrubber_alias();
    int unsigned key = KEYS - 1;
    idle(8);
    advance(PANES);
    repeat (3) slot(1'b1, key, '1);
    for (int unsigned n = 0; n < (1 << TAG_W) / PANES; n++) begin
      advance(PANES);
      slot(1'b1, n % (KEYS - 1), LANES'(n));
      idle(1);
    end
    expect_total(key, 0, 0, "word left alone for the whole tag range");
  endtask

  // random accesses, idle slots and pane steps against the reference
  task automatic test_random(input int unsigned cycles);
    int unsigned roll;
    int unsigned hot;
    hot = $urandom_range(KEYS - 1);
    for (int unsigned n = 0; n < cycles; n++) begin
      roll = $urandom_range(999);
      if (roll < 4) begin
        advance($urandom_range(PANES + 40, 2));
      end else if (roll < 12) begin
        advance(PANES);
      end else if (roll < 60) begin
        advance(1);
      end
      roll = $urandom_range(99);
      if (roll < 30) begin
        slot(1'b0, 0, '0);
      end else if (roll < 60) begin
        slot(1'b1, hot, LANES'($urandom));
      end else begin
        slot(1'b1, $urandom_range(KEYS - 1), LANES'($urandom));
      end
      if ($urandom_range(999) == 0) hot = $urandom_range(KEYS - 1);
    end
  endtask

  initial begin
    logic [LANES-1:0][TOTAL_W-1:0] totals;
    run_longest = $test$plusargs("longest");
    requests    = 0;
    drive_valid = 1'b0;
    drive_key   = '0;
    drive_inc   = '0;
    pane_number = '0;
    rst_n       = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    if (run_longest) begin
      test_longest_pane();
    end else begin
      test_expiry_with_event();
      foreach (jump_list[i]) test_jump(1 + i % (KEYS - 1), jump_list[i]);
      test_back_to_back();
      test_random(RANDOM_CYCLES);
      test_scrubber_alias();

      // reset in mid-traffic, then an access in the first cycle after the sweep
      fork
        test_random(2000);
        begin
          repeat (700) @(negedge clk);
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      drive_valid = 1'b0;
      repeat (3) @(negedge clk);
      pane_number = '0;
      requests    = 0;
      rst_n       = 1'b1;
      while (!init_done) @(negedge clk);
      slot(1'b1, 1, '1);
      test_random(5000);
      read_totals(1, totals);
    end

    idle(16);
    if (checked == 0) $fatal(1, "tb_window: no result was checked");
    $display("PASS tb_window keys %0d lanes %0d, %0d results checked", KEYS, LANES, checked);
    $finish;
  end

endmodule
