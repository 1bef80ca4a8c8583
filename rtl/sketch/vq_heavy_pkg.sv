package vq_heavy_pkg;

  import vq_pkg::*;

  // counted events between a re-rank's read and its update
  localparam int unsigned RERANK_DELAY = 8;
  localparam int unsigned RERANK_IDX_W = $clog2(RERANK_DELAY);

  // panes since promotion, held at PANES once the slot is no longer young
  localparam int unsigned AGE_W = PANE_IDX_W + 1;

  // one pane of one slot in the pane RAM
  typedef struct packed {
    logic [PANE_W-1:0]       pane;
    logic [PANE_COUNT_W-1:0] count;
  } vq_hh_entry_t;

  typedef enum logic [1:0] {
    HH_READ_SCRUB  = 2'd0,
    HH_READ_RERANK = 2'd1,
    HH_READ_TABLE  = 2'd2,
    HH_READ_RECORD = 2'd3
  } vq_hh_read_e;

  // a read of one slot's panes; extra is added to the sum of its earlier
  // panes (the bonus, the current-pane count or the advancing event's hit)
  typedef struct packed {
    vq_hh_read_e             kind;
    logic [HH_SLOT_W-1:0]    slot;
    logic [PANE_W-1:0]       pane;
    logic [AGE_W-1:0]        age;
    logic [TOTAL_W-1:0]      extra;
    logic                    young;
    logic [RERANK_IDX_W-1:0] index;
  } vq_hh_read_t;

endpackage
