package vq_pattern_ref_pkg;

  import vq_pkg::*, vq_cfg_pkg::*;

  // Times are exact, and a closed episode is cleared outright, so no
  // generation or clock ever wraps in the reference.
  localparam int unsigned REF_CLOCK_W = 64;

  typedef logic [REF_CLOCK_W-1:0] ref_time_t;

  typedef struct packed {
    logic             opened;
    ref_time_t        start;
    ref_time_t        last;
    ref_time_t        deadline;
    logic [GEN_W-1:0] generation;
    logic [QTY_W-1:0] traded;
    logic [QTY_W-1:0] pulled;
    logic [15:0]      orders;
    logic [31:0]      level_map;
    logic [1:0]       fired;
  } ref_episode_t;

  typedef struct packed {
    logic [15:0]        participant;
    logic [15:0]        symbol;
    ref_episode_t [1:0] episode;
  } ref_way_t;

  typedef ref_way_t [PAT_WAYS-1:0] ref_set_t;
  typedef ref_set_t [PAT_SETS-1:0] ref_table_t;

  // momentum episode of one direction, 0 up and 1 down
  typedef struct packed {
    logic               opened;
    ref_time_t          start;
    ref_time_t          deadline;
    logic [GEN_W-1:0]   generation;
    logic [PRICE_W-1:0] drive_reference;
    logic [PRICE_W-1:0] exit_reference;
    logic               exit_valid;
    logic [PRICE_W-1:0] peak;
    logic [15:0]        drives;
    logic [QTY_W-1:0]   exited;
    logic               fired;
  } ref_momentum_t;

  typedef struct packed {
    logic [15:0]         participant;
    logic [15:0]         symbol;
    ref_momentum_t [1:0] episode;
  } ref_momentum_way_t;

  typedef ref_momentum_way_t [PAT_WAYS-1:0] ref_momentum_set_t;
  typedef ref_momentum_set_t [PAT_SETS-1:0] ref_momentum_table_t;
  typedef logic [SYMBOLS-1:0][GEN_W-1:0] ref_generations_t;

  // the state after one slot, at that slot's tracker clock
  typedef struct packed {
    ref_time_t           now;
    ref_generations_t    generation;
    ref_table_t          spoof;
    ref_momentum_table_t momentum;
  } ref_state_t;

  function automatic logic episode_open(input ref_episode_t e, input ref_time_t now);
    return e.opened && (now <= e.deadline);
  endfunction

  function automatic logic momentum_open(input ref_momentum_t e, input ref_time_t now);
    return e.opened && (now <= e.deadline);
  endfunction

  // the fields of an episode that its table's control word holds, the same
  // for both tables; a momentum episode keeps no L, which reads as S
  typedef struct packed {
    logic             opened;
    ref_time_t        start;
    ref_time_t        last;
    ref_time_t        deadline;
    logic [GEN_W-1:0] generation;
  } ref_control_t;

  typedef struct packed {
    logic [15:0]        participant;
    logic [15:0]        symbol;
    ref_control_t [1:0] episode;
  } ref_control_way_t;

  typedef ref_control_way_t [PAT_WAYS-1:0] ref_control_set_t;

  function automatic logic control_open(input ref_control_t e, input ref_time_t now);
    return e.opened && (now <= e.deadline);
  endfunction

  function automatic ref_control_set_t spoof_control(input ref_set_t set);
    ref_control_set_t result;
    for (int w = 0; w < PAT_WAYS; w++) begin
      result[w].participant = set[w].participant;
      result[w].symbol = set[w].symbol;
      for (int e = 0; e < 2; e++) begin
        result[w].episode[e].opened = set[w].episode[e].opened;
        result[w].episode[e].start = set[w].episode[e].start;
        result[w].episode[e].last = set[w].episode[e].last;
        result[w].episode[e].deadline = set[w].episode[e].deadline;
        result[w].episode[e].generation = set[w].episode[e].generation;
      end
    end
    return result;
  endfunction

  function automatic ref_control_set_t momentum_control(input ref_momentum_set_t set);
    ref_control_set_t result;
    for (int w = 0; w < PAT_WAYS; w++) begin
      result[w].participant = set[w].participant;
      result[w].symbol = set[w].symbol;
      for (int e = 0; e < 2; e++) begin
        result[w].episode[e].opened = set[w].episode[e].opened;
        result[w].episode[e].start = set[w].episode[e].start;
        result[w].episode[e].last = set[w].episode[e].start;
        result[w].episode[e].deadline = set[w].episode[e].deadline;
        result[w].episode[e].generation = set[w].episode[e].generation;
      end
    end
    return result;
  endfunction

  localparam int unsigned REF_WAY_W = $clog2(PAT_WAYS);

  // The way of a pair: its own open way, else for an opening event the
  // lowest way with no open episode, else the earliest deadline, the lowest
  // way on a tie, which is an eviction.
  typedef struct packed {
    logic                 found;
    logic                 evict;
    logic [REF_WAY_W-1:0] way;
  } ref_choice_t;

  function automatic ref_choice_t choose_way(input ref_control_set_t set,
                                             input logic [15:0] participant,
                                             input logic [15:0] symbol, input ref_time_t now);
    ref_choice_t                result;
    logic        [PAT_WAYS-1:0] busy;
    ref_time_t                  way_deadline[PAT_WAYS];
    logic                       any_free;
    int unsigned                free_way;
    int unsigned                earliest;

    result = '0;
    for (int w = 0; w < PAT_WAYS; w++) begin
      busy[w] = control_open(set[w].episode[0], now) || control_open(set[w].episode[1], now);
      way_deadline[w] = '0;
      for (int e = 0; e < 2; e++) begin
        if (control_open(
                set[w].episode[e], now
            ) && (set[w].episode[e].deadline > way_deadline[w])) begin
          way_deadline[w] = set[w].episode[e].deadline;
        end
      end
    end

    any_free = 1'b0;
    free_way = 0;
    for (int w = PAT_WAYS - 1; w >= 0; w--) begin
      if (busy[w] && (set[w].participant == participant) && (set[w].symbol == symbol)) begin
        result.found = 1'b1;
        result.way   = REF_WAY_W'(w);
      end
      if (!busy[w]) begin
        any_free = 1'b1;
        free_way = w;
      end
    end

    earliest = 0;
    for (int w = 1; w < PAT_WAYS; w++) begin
      if (way_deadline[w] < way_deadline[earliest]) earliest = w;
    end

    if (!result.found) begin
      result.evict = !any_free;
      result.way   = REF_WAY_W'(any_free ? free_way : earliest);
    end
    return result;
  endfunction

endpackage
