package vq_cfg_pkg;

  // sizes for the pair-table proof, two sets of four ways over four
  // participants and four symbols
  localparam int unsigned SYMBOLS = 4;
  localparam int unsigned PARTICIPANTS = 4;
  localparam int unsigned SESSIONS = 64;

  localparam int unsigned OT_WAYS = 2;
  localparam int unsigned OT_BUCKETS = 2;
  localparam int unsigned OT_BUCKET_ENTRIES = 2;
  localparam int unsigned OT_STASH = 2;

  localparam int unsigned SKETCH_ROWS = 4;
  localparam int unsigned SKETCH_WIDTH = 256;
  localparam int unsigned PAT_SETS = 2;
  localparam int unsigned HH_SLOTS = 32;

  localparam int unsigned PANES = 16;
  localparam int unsigned WINDOW_TICKS = 256;
  localparam int unsigned OVERFLOW_LEVELS = 32;
  localparam int unsigned MSG_FIFO_DEPTH = 32;

endpackage
