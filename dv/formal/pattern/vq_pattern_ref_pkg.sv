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

endpackage
