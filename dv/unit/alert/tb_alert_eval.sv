module tb_alert_eval;
  import vq_cfg_pkg::*;
  import vq_pkg::*;

  // cycles from the inputs to on_o and off_o
  localparam int unsigned LATENCY = 6;
  localparam int unsigned SAMPLES = 200_000;

  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  vq_cfg_t                     cfg_i;
  logic                        valid_i;
  vq_pd_counts_t               counts_i;
  logic          [TOTAL_W-1:0] pair_estimate_i;
  logic          [RATE_CLASSES-1:0] on_o;
  logic          [RATE_CLASSES-1:0] off_o;

  vq_alert_eval u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .valid_i        (valid_i),
      .counts_i       (counts_i),
      .pair_estimate_i(pair_estimate_i),
      .on_o           (on_o),
      .off_o          (off_o)
  );

  // reference, with exact products
  function automatic bit ratio_above(input longint unsigned count, input longint unsigned den,
                                     input longint unsigned executions, input longint unsigned num,
                                     input longint unsigned minimum);
    return (count * den > executions * num) && (count >= minimum);
  endfunction

  function automatic logic [2*RATE_CLASSES-1:0] reference(
      input vq_cfg_t cfg, input vq_pd_counts_t counts, input logic [TOTAL_W-1:0] pair);
    logic [RATE_CLASSES-1:0] on;
    logic [RATE_CLASSES-1:0] off;
    longint unsigned cancels;
    longint unsigned adds;
    longint unsigned executions;
    cancels = counts[LANE_CANCELS];
    adds = counts[LANE_ADDS];
    executions = counts[LANE_EXECUTIONS];
    on[CLASS_RATE] = counts[LANE_MESSAGES] > cfg.rate_on;
    off[CLASS_RATE] = !(counts[LANE_MESSAGES] > cfg.rate_off);
    on[CLASS_CANCEL] =
        ratio_above(cancels, cfg.cancel_den, executions, cfg.cancel_on_num, cfg.cancel_min);
    off[CLASS_CANCEL] =
        !ratio_above(cancels, cfg.cancel_den, executions, cfg.cancel_off_num, cfg.cancel_min);
    on[CLASS_ORDER] = ratio_above(adds, cfg.order_den, executions, cfg.order_on_num, cfg.order_min);
    off[CLASS_ORDER] =
        !ratio_above(adds, cfg.order_den, executions, cfg.order_off_num, cfg.order_min);
    on[CLASS_FLEETING] = counts[LANE_FLEETING] > cfg.fleeting_on;
    off[CLASS_FLEETING] = !(counts[LANE_FLEETING] > cfg.fleeting_off);
    on[CLASS_PAIR] = pair > cfg.pair_on;
    off[CLASS_PAIR] = !(pair > cfg.pair_off);
    return {on, off};
  endfunction

  // a count whose product with den lies within a few units of target, so
  // that the two products of a test share their upper bits
  function automatic logic [31:0] near_count(input longint unsigned target,
                                             input longint unsigned den);
    longint signed count;
    count = longint'(target / den) + longint'($urandom_range(4)) - 2;
    if (count < 0) begin
      count = 0;
    end
    if (count > 64'hFFFF_FFFF) begin
      count = 64'hFFFF_FFFF;
    end
    return 32'(count);
  endfunction

  function automatic logic [15:0] factor();
    unique case ($urandom_range(
        3
    ))
      0: return 16'($urandom_range(1, 16));
      1: return 16'hFFFF - 16'($urandom_range(3));
      default: return 16'($urandom);
    endcase
  endfunction

  // one random sample, a third of them with products close together
  task automatic draw(output vq_cfg_t cfg, output vq_pd_counts_t counts,
                      output logic [TOTAL_W-1:0] pair);
    longint unsigned executions;
    cfg = '0;
    counts = '0;
    cfg.rate_on = $urandom;
    cfg.rate_off = $urandom;
    cfg.fleeting_on = $urandom;
    cfg.fleeting_off = $urandom;
    cfg.pair_on = $urandom;
    cfg.pair_off = $urandom;
    cfg.cancel_den = factor();
    cfg.cancel_on_num = factor();
    cfg.cancel_off_num = factor();
    cfg.order_den = factor();
    cfg.order_on_num = factor();
    cfg.order_off_num = factor();
    cfg.cancel_min = ($urandom_range(3) == 0) ? $urandom : 32'($urandom_range(2));
    cfg.order_min = ($urandom_range(3) == 0) ? $urandom : 32'($urandom_range(2));
    counts[LANE_MESSAGES] = $urandom;
    counts[LANE_FLEETING] = $urandom;
    counts[LANE_EXECUTIONS] = ($urandom_range(1) == 0) ? $urandom : 32'($urandom_range(1000));
    executions = counts[LANE_EXECUTIONS];
    if ($urandom_range(2) == 0) begin
      counts[LANE_CANCELS] = near_count(executions * cfg.cancel_on_num, cfg.cancel_den);
      counts[LANE_ADDS] = near_count(executions * cfg.order_off_num, cfg.order_den);
    end else begin
      counts[LANE_CANCELS] = $urandom;
      counts[LANE_ADDS] = $urandom;
    end
    pair = $urandom;
  endtask

  logic [2*RATE_CLASSES-1:0] expected[$];
  int unsigned errors = 0;
  int unsigned checked = 0;

  initial begin
    vq_cfg_t cfg;
    vq_pd_counts_t counts;
    logic [TOTAL_W-1:0] pair;

    rst_ni = 1'b0;
    valid_i = 1'b0;
    cfg_i = '0;
    counts_i = '0;
    pair_estimate_i = '0;
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;

    // drive and check on the falling edge
    for (int n = 0; n < SAMPLES + LATENCY; n++) begin
      @(negedge clk_i);
      if (n >= LATENCY) begin
        logic [2*RATE_CLASSES-1:0] want;
        want = expected.pop_front();
        checked++;
        if ({on_o, off_o} !== want) begin
          errors++;
          if (errors <= 10) begin
            $error("sample %0d: on %b off %b, want on %b off %b", n - LATENCY, on_o, off_o,
                   want[2*RATE_CLASSES-1:RATE_CLASSES], want[RATE_CLASSES-1:0]);
          end
        end
      end
      if (n < SAMPLES) begin
        draw(cfg, counts, pair);
        cfg_i = cfg;
        counts_i = counts;
        pair_estimate_i = pair;
        valid_i = 1'b1;
        expected.push_back(reference(cfg, counts, pair));
      end else begin
        valid_i = 1'b0;
      end
    end

    if (errors != 0) begin
      $fatal(1, "FAIL tb_alert_eval: %0d of %0d samples differ", errors, checked);
    end
    $display("PASS tb_alert_eval: %0d samples", checked);
    $finish;
  end

endmodule
