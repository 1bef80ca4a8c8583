module tb_throttle_ref
  import vq_pkg::*, tb_throttle_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
);

  typedef struct {
    longint unsigned    start;
    longint unsigned    finish;
    int unsigned        visits;
    bit                 complete;
    logic [ENTRIES-1:0] disturbed;
    logic [ENTRIES-1:0] qualifies;
  } refresh_t;

  // entries
  logic            [1:0] level       [ENTRIES];
  longint unsigned       t_end       [ENTRIES];
  longint unsigned       t_hold      [ENTRIES];
  logic            [7:0] classes     [ENTRIES];

  // a release owed by the sweep, from the first slot that found the entry ended
  bit                    owed        [ENTRIES];
  int unsigned           owed_index  [ENTRIES];
  int unsigned           owed_visits [ENTRIES];

  // what the controller must show
  change_t               changes     [ENTRIES] [$];
  caps_t                 caps_events [$];
  longint unsigned       release_alls[$];
  read_t                 reads       [$];
  refresh_t              refreshes   [$];
  longint unsigned       raise_cycles[$];
  longint unsigned       release_due [$];

  int unsigned           raises;
  int unsigned           sets;
  int unsigned           software;
  int unsigned           release_items;
  int unsigned           mandatory_releases;
  int unsigned           generation;
  bit                    started;
  longint unsigned       start_cycle;
  longint unsigned       now;
  vq_cfg_t               active;

  // free slots since the last software release-all
  bit                    release_all_seen;
  longint unsigned       release_all_cycle;
  int unsigned           free_since;
  longint unsigned       release_pass_cycle;

  function automatic void clear();
    for (int unsigned p = 0; p < ENTRIES; p++) begin
      level[p] = '0;
      t_end[p] = 0;
      t_hold[p] = 0;
      classes[p] = '0;
      owed[p] = 1'b0;
      owed_index[p] = 0;
      owed_visits[p] = 0;
      changes[p].delete();
    end
    caps_events.delete();
    release_alls.delete();
    reads.delete();
    refreshes.delete();
    raise_cycles.delete();
    release_due.delete();
    raises = 0;
    sets = 0;
    software = 0;
    release_items = 0;
    mandatory_releases = 0;
    generation = 0;
    started = 1'b0;
    start_cycle = 0;
    now = 0;
    active = '0;
    release_all_seen = 1'b0;
    release_all_cycle = 0;
    free_since = 0;
    release_pass_cycle = 0;
  endfunction

  initial clear();

  function automatic int unsigned max_level();
    return active.thr_max_level == '0 ? 1 : int'(active.thr_max_level);
  endfunction

  function automatic longint unsigned duration_ns();
    return longint'(active.thr_duration_us) * 1000;
  endfunction

  function automatic longint unsigned hold_ns();
    return longint'(active.thr_hold_us) * 1000;
  endfunction

  function automatic bit ended(input int unsigned p, input longint unsigned t);
    return level[p] != '0 && t_end[p] <= t;
  endfunction

  function automatic logic [1:0] present_level(input int unsigned p);
    return ended(p, now) ? 2'd0 : level[p];
  endfunction

  function automatic bit refresh_open();
    return refreshes.size() != 0 && refreshes[$].finish == 0;
  endfunction

  function automatic void push_change(input int unsigned p, input vq_thr_kind_e kind,
                                      input logic [7:0] command_classes,
                                      input longint unsigned cycle);
    change_t change;
    change.kind = kind;
    change.level = level[p];
    change.classes = command_classes;
    change.held = classes[p];
    change.cycle = cycle;
    change.deadline = 0;
    change.optional = 1'b0;
    change.generation = generation;
    changes[p].push_back(change);
    if (refresh_open()) refreshes[$].disturbed[p] = 1'b1;
  endfunction

  // a later update of the entry came before the sweep had to visit it
  function automatic void supersede(input int unsigned p);
    if (owed[p]) begin
      changes[p][owed_index[p]].optional = 1'b1;
      owed[p] = 1'b0;
    end
  endfunction

  // A load during the initialization sweep only sets what the first caps
  // command carries. Every later load that changes a cap and every refresh is
  // a caps event, and the testbench decides which events one command carries.
  function automatic void load_config(input vq_cfg_t pending, input longint unsigned cycle);
    caps_t event_caps;
    if (started && pending.thr_cap != active.thr_cap) begin
      event_caps.caps = pending.thr_cap;
      event_caps.cycle = cycle;
      event_caps.position = 0;
      caps_events.push_back(event_caps);
    end
    active = pending;
  endfunction

  function automatic void trigger(input int unsigned p, input logic [7:0] mask,
                                  input longint unsigned t, input longint unsigned cycle);
    longint unsigned extended;
    extended = t + duration_ns();
    if (level[p] == '0 || ended(p, t)) begin
      if (t >= t_hold[p]) begin
        supersede(p);
        level[p] = 2'd1;
        t_end[p] = extended;
        t_hold[p] = t + hold_ns();
        classes[p] = mask;
        push_change(p, THR_KIND_RAISE, mask, cycle);
        raises++;
        raise_cycles.push_back(cycle);
      end
    end else if (t >= t_hold[p] && int'(level[p]) < max_level()) begin
      level[p] = level[p] + 2'd1;
      if (extended > t_end[p]) t_end[p] = extended;
      t_hold[p] = t + hold_ns();
      classes[p] = mask;
      push_change(p, THR_KIND_RAISE, mask, cycle);
      raises++;
      raise_cycles.push_back(cycle);
    end else if (extended > t_end[p]) begin
      t_end[p] = extended;
    end
  endfunction

  function automatic void set_entry(input int unsigned p, input logic [CMD_DATA_W-1:0] data,
                                    input longint unsigned t, input longint unsigned cycle);
    supersede(p);
    level[p] = data[1:0];
    t_end[p] = data[1:0] != '0 ? t + longint'(data[63:32]) * 1000 : t;
    t_hold[p] = t + longint'(data[95:64]) * 1000;
    classes[p] = '0;
    push_change(p, THR_KIND_SET, '0, cycle);
    sets++;
    software++;
  endfunction

  function automatic void release_all(input longint unsigned cycle);
    for (int unsigned p = 0; p < ENTRIES; p++) begin
      supersede(p);
      level[p] = '0;
      t_end[p] = 0;
      t_hold[p] = 0;
      classes[p] = '0;
    end
    if (refresh_open()) refreshes[$].disturbed = '1;
    generation++;
    release_alls.push_back(cycle);
    software++;
    release_all_seen = 1'b1;
    release_all_cycle = cycle;
    free_since = 0;
    release_pass_cycle = 0;
  endfunction

  function automatic void refresh(input longint unsigned cycle);
    caps_t    event_caps;
    refresh_t pass;
    event_caps.caps = active.thr_cap;
    event_caps.cycle = cycle;
    event_caps.position = 0;
    caps_events.push_back(event_caps);
    // a refresh during a pass starts the pass again
    if (refresh_open()) refreshes[$].finish = cycle;
    pass.start = cycle;
    pass.finish = 0;
    pass.visits = 0;
    pass.complete = 1'b0;
    pass.disturbed = '0;
    pass.qualifies = '0;
    refreshes.push_back(pass);
    software++;
  endfunction

  function automatic void read_entry(input logic [31:0] index, input longint unsigned t,
                                     input longint unsigned cycle);
    read_t read;
    read.data = '0;
    read.in_range = index < ENTRIES;
    read.cycle = cycle;
    if (read.in_range) begin
      read.data[1:0] = ended(index, t) ? 2'd0 : level[index];
      read.data[15:8] = classes[index];
      read.data[127:64] = t_end[index];
      read.data[191:128] = t_hold[index];
    end
    reads.push_back(read);
  endfunction

  // one slot, as the controller sees it on its request port
  function automatic void apply(input vq_thr_req_t req, input vq_cfg_t pending,
                                input longint unsigned cycle);
    longint unsigned t;
    bit              is_trigger;
    bit              is_command;
    bit              free;
    change_t         ending;

    t = req.stream_time;
    now = t;
    is_trigger = req.kind == SLOT_EVENT && req.mask != '0;
    is_command = req.kind == SLOT_COMMAND &&
        (req.cmd.op inside {CMD_THR_SET, CMD_THR_RELEASE, CMD_THR_REFRESH} ||
         (req.cmd.op == CMD_TABLE_READ && req.cmd.table_id == TBL_THROTTLE));
    if (req.kind != SLOT_EMPTY && req.epoch) load_config(pending, cycle);

    // a trigger while the throttle is disabled is not free either
    free = !is_trigger && !is_command;

    // entries found ended
    for (int unsigned p = 0; p < ENTRIES; p++) begin
      if (!owed[p] && ended(p, t)) begin
        ending.kind = THR_KIND_RELEASE;
        ending.level = '0;
        ending.classes = '0;
        ending.held = classes[p];
        ending.cycle = cycle;
        ending.deadline = 0;
        ending.optional = 1'b0;
        ending.generation = generation;
        changes[p].push_back(ending);
        owed[p] = 1'b1;
        owed_index[p] = changes[p].size() - 1;
        owed_visits[p] = 0;
        release_items++;
        if (refresh_open()) refreshes[$].disturbed[p] = 1'b1;
      end
    end

    // the sweep has visited every owed entry within one pass of free slots
    if (free) begin
      for (int unsigned p = 0; p < ENTRIES; p++) begin
        if (owed[p]) begin
          owed_visits[p]++;
          if (owed_visits[p] == ENTRIES) begin
            changes[p][owed_index[p]].deadline = cycle;
            level[p] = '0;
            owed[p] = 1'b0;
            mandatory_releases++;
            release_due.push_back(cycle);
          end
        end
      end
      if (refresh_open()) begin
        refreshes[$].visits++;
        if (refreshes[$].visits == ENTRIES) begin
          refreshes[$].finish = cycle;
          refreshes[$].complete = 1'b1;
          for (int unsigned p = 0; p < ENTRIES; p++) begin
            refreshes[$].qualifies[p] = !refreshes[$].disturbed[p] && level[p] != '0 && !owed[p];
          end
        end
      end
    end
    if (release_all_seen) begin
      if (free) begin
        free_since++;
        if (free_since == ENTRIES) release_pass_cycle = cycle;
      end
    end

    if (is_trigger && active.thr_enable && req.participant < ENTRIES) begin
      trigger(req.participant, req.mask, t, cycle);
    end
    if (req.kind == SLOT_COMMAND) begin
      case (req.cmd.op)
        CMD_THR_SET: if (req.cmd.index < ENTRIES) set_entry(req.cmd.index, req.cmd.data, t, cycle);
        CMD_THR_RELEASE: release_all(cycle);
        CMD_THR_REFRESH: refresh(cycle);
        CMD_TABLE_READ: if (req.cmd.table_id == TBL_THROTTLE) read_entry(req.cmd.index, t, cycle);
        default: ;
      endcase
    end
  endfunction

  // one clock edge: the load pulse, the end of the initialization sweep and the slot
  function automatic void step(input vq_thr_req_t req, input vq_cfg_t pending, input logic load,
                               input logic init_done, input longint unsigned cycle);
    caps_t event_caps;
    if (load) load_config(pending, cycle);
    if (!started) begin
      if (!init_done) return;
      started = 1'b1;
      start_cycle = cycle;
      event_caps.caps = active.thr_cap;
      event_caps.cycle = cycle;
      event_caps.position = 0;
      caps_events.push_back(event_caps);
    end
    apply(req, pending, cycle);
  endfunction

endmodule
