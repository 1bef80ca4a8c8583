package vq_window_pkg;

  import vq_pkg::*, vq_cfg_pkg::*;

  localparam int unsigned SUM_ROWS = 16;

  typedef logic [1:0][TOTAL_W-1:0] redundant_t;

  // sixteen values reduced to a sum word and a carry word by 3:2 counters,
  // six counters deep, so that a sum spends its carry chain in a cycle of its
  // own
  function automatic redundant_t carry_save(input logic [SUM_ROWS-1:0][TOTAL_W-1:0] value);
    logic [SUM_ROWS-1:0][TOTAL_W-1:0] row;
    logic [SUM_ROWS-1:0][TOTAL_W-1:0] next;
    int unsigned rows;
    int unsigned kept;
    row  = value;
    rows = SUM_ROWS;
    while (rows > 2) begin
      kept = 0;
      next = '0;
      for (int unsigned i = 0; i + 2 < rows; i += 3) begin
        next[kept]   = row[i] ^ row[i+1] ^ row[i+2];
        next[kept+1] = ((row[i] & row[i+1]) | (row[i] & row[i+2]) | (row[i+1] & row[i+2])) << 1;
        kept += 2;
      end
      for (int unsigned i = rows - rows % 3; i < rows; i++) begin
        next[kept] = row[i];
        kept += 1;
      end
      row  = next;
      rows = kept;
    end
    return {row[1], row[0]};
  endfunction

endpackage
