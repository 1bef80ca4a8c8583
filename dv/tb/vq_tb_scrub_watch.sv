module vq_tb_scrub_watch
  import vq_cfg_pkg::*;
  import vq_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     init_done_i,
    input vq_slot_t                 slot_i,
    input logic                     spoof_we_i,
    input logic     [PAT_SET_W-1:0] spoof_set_i,
    input logic                     momentum_we_i,
    input logic     [PAT_SET_W-1:0] momentum_set_i
);

  // an idle slot reaches the table writes this many cycles after the tracker's input
  localparam int unsigned CONTROL_STAGE = 8;
  localparam int unsigned TABLES = 2;

  logic   [CONTROL_STAGE-1:0] idle_line;
  longint                     idle_slots;
  longint                     visited    [TABLES][PAT_SETS];
  longint                     worst;
  longint                     idle_total;

  // the slots that leave the scrubber no turn, from the specification
  function automatic logic scrubber_idle(input vq_slot_t slot);
    if (slot.kind == SLOT_EVENT && slot.cause == CAUSE_NONE &&
        slot.msg.msg_type inside {MSG_ADD, MSG_CANCEL, MSG_PARTIAL, MSG_REPLACE, MSG_EXECUTE}) begin
      return 1'b0;
    end
    if (slot.kind == SLOT_COMMAND && slot.cmd.op == CMD_TABLE_READ &&
        slot.cmd.table_id inside {TBL_PATTERN, TBL_MOMENTUM}) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Each set keeps the idle count at its last write, so that only the written
  // set is compared in a cycle. Every set is compared at a reset and at the end.
  function automatic void compare(input int unsigned table_id, input int unsigned set);
    longint unvisited;
    unvisited = idle_slots - visited[table_id][set];
    if (unvisited > worst) worst = unvisited;
    if (unvisited >= longint'(PAT_SETS)) begin
      $error("scrubber watch: %s set %0d went unvisited for %0d idle slots, bound %0d",
             table_id == 0 ? "spoofing" : "momentum", set, unvisited, PAT_SETS);
    end
  endfunction

  function automatic void compare_all();
    for (int unsigned table_id = 0; table_id < TABLES; table_id++) begin
      for (int unsigned set = 0; set < PAT_SETS; set++) begin
        compare(table_id, set);
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    logic idle;
    if (!rst_ni) begin
      if (idle_slots > 0) compare_all();
      idle_line  = '0;
      idle_slots = 0;
      foreach (visited[table_id, set]) visited[table_id][set] = 0;
    end else begin
      idle = idle_line[CONTROL_STAGE-1];
      idle_line = {idle_line[CONTROL_STAGE-2:0], init_done_i && scrubber_idle(slot_i)};
      if (spoof_we_i) begin
        compare(0, int'(spoof_set_i));
      end
      if (momentum_we_i) begin
        compare(1, int'(momentum_set_i));
      end
      if (idle) begin
        idle_slots++;
        idle_total++;
      end
      if (spoof_we_i) visited[0][spoof_set_i] = idle_slots;
      if (momentum_we_i) visited[1][momentum_set_i] = idle_slots;
    end
  end

  initial begin
    idle_slots = 0;
    worst      = 0;
    idle_total = 0;
  end

  final begin
    compare_all();
    $display(
        "scrubber watch: %0d idle slots, worst %0d idle slots without a write to a set of either pattern table (bound %0d)",
        idle_total, worst, PAT_SETS);
  end

endmodule

bind vq_pattern vq_tb_scrub_watch u_scrub_watch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done_i   (init_done_o),
    .slot_i        (slot_i),
    .spoof_we_i    (u_pairs.u_ram.we_i),
    .spoof_set_i   (u_pairs.u_ram.waddr_i),
    .momentum_we_i (u_momentum_pairs.u_ram.we_i),
    .momentum_set_i(u_momentum_pairs.u_ram.waddr_i)
);
