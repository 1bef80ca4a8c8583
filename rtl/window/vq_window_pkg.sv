package vq_window_pkg;

  import vq_pkg::*, vq_cfg_pkg::*;

  localparam int unsigned SUM_ROWS = 16;

  typedef logic [1:0][TOTAL_W-1:0] redundant_t;

endpackage
