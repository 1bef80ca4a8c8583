package tb_throttle_pkg;
  import vq_pkg::*;

  // a level change of one participant, in the order the reference applied it
  typedef struct {
    vq_thr_kind_e    kind;
    logic [1:0]      level;
    logic [7:0]      classes;
    logic [7:0]      held;
    longint unsigned cycle;
    // a release at the end: the slot by which the sweep has certainly visited
    longint unsigned deadline;
    // a release that a later update of the entry may have made unnecessary
    bit              optional;
    int unsigned     generation;
  } change_t;

  // a level command seen on the stream
  typedef struct {
    vq_thr_kind_e    kind;
    logic [1:0]      level;
    logic [7:0]      classes;
    longint unsigned cycle;
    longint unsigned position;
    longint unsigned ready_low;
    int unsigned     generation;
  } command_t;

  typedef struct {
    logic [THR_LEVELS-1:0][THR_CAP_W-1:0] caps;
    longint unsigned                      cycle;
    longint unsigned                      position;
    longint unsigned                      ready_low;
  } caps_t;

  // the caps-beat order a raise or set puts on the split: its position, and
  // the earliest and latest slot of the updates it can stand for
  typedef struct {
    longint unsigned position;
    longint unsigned first;
    longint unsigned last;
  } caps_order_t;

  typedef struct {
    logic [TBL_DATA_W-1:0] data;
    bit                    in_range;
    longint unsigned       cycle;
  } read_t;

  // a command slot on its way through the controller
  typedef struct {
    longint unsigned cycle;
    bit              release_all;
    int              read;
  } flight_t;

endpackage
