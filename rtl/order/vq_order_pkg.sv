package vq_order_pkg;

  import vq_cfg_pkg::*;
  import vq_pkg::*;

  localparam int unsigned OT_KEY_W = SESSION_W + 32;
  localparam int unsigned OT_WAY_W = $clog2(OT_WAYS);
  localparam int unsigned OT_POS_W = $clog2(OT_BUCKET_ENTRIES);
  localparam int unsigned OT_CANDIDATES = OT_WAYS * OT_BUCKET_ENTRIES;
  localparam int unsigned OT_CHAIN_W = 4;

  // kicks in one relocation chain before its stash entry is parked
  localparam int unsigned OT_KICK_BOUND = 12;


  typedef logic [OT_KEY_W-1:0] vq_ot_key_t;

  typedef struct packed {
    logic                     valid;
    logic [GEN_W-1:0]         gen;
    logic [SESSION_W-1:0]     session;
    logic [31:0]              order_id;
    logic [SYMBOL_W-1:0]      symbol;
    logic [PARTICIPANT_W-1:0] participant;
    vq_side_e                 side;
    logic [PRICE_W-1:0]       price;
    logic [QTY_W-1:0]         qty;
    logic [31:0]              add_time;
  } vq_ot_entry_t;

  typedef vq_ot_entry_t [OT_BUCKET_ENTRIES-1:0] vq_ot_row_t;
  typedef vq_ot_row_t [OT_WAYS-1:0] vq_ot_rows_t;
  typedef logic [OT_WAYS-1:0][OT_BUCKET_W-1:0] vq_ot_buckets_t;
  typedef logic [OT_WAYS-1:0][OT_BUCKET_ENTRIES-1:0] vq_ot_mask_t;

  localparam int unsigned OT_ROW_W = $bits(vq_ot_row_t);

  // a stash slot holds the entry, the way it was last kicked out of, and
  // the kicks its relocation chain has made
  typedef struct packed {
    vq_ot_entry_t          entry;
    logic                  has_origin;
    logic [OT_WAY_W-1:0]   origin;
    logic [OT_CHAIN_W-1:0] chain;
  } vq_ot_srec_t;

  typedef enum logic [1:0] {
    LOC_NONE  = 2'd0,
    LOC_WAY   = 2'd1,
    LOC_STASH = 2'd2
  } vq_ot_loc_kind_e;

  // a place in the table, in the operation's own bucket for a way
  typedef struct packed {
    vq_ot_loc_kind_e       kind;
    logic [OT_WAY_W-1:0]   way;
    logic [OT_POS_W-1:0]   pos;
    logic [OT_STASH_W-1:0] slot;
  } vq_ot_loc_t;

  typedef enum logic [3:0] {
    OP_NONE     = 4'd0,
    OP_ADD      = 4'd1,
    OP_CANCEL   = 4'd2,
    OP_PARTIAL  = 4'd3,
    OP_REPLACE  = 4'd4,
    OP_EXECUTE  = 4'd5,
    OP_READ     = 4'd6,
    OP_GEN_READ = 4'd7,
    OP_RESYNC   = 4'd8,
    OP_RELOC    = 4'd9,
    OP_SCRUB    = 4'd10,
    OP_CLEAN    = 4'd11
  } vq_ot_op_e;

  // operation as issued
  typedef struct packed {
    vq_ot_op_e              kind;
    logic                   respond;
    vq_ot_key_t             key;
    logic [OT_STASH_W-1:0]  rslot;
    logic [OT_BUCKET_W-1:0] scrub_bucket;
    logic                   tag;
  } vq_ot_op_t;

  // what X1 found, as of the operation two ahead
  typedef struct packed {
    logic                held;
    logic                stale;
    vq_ot_loc_t          loc;
    vq_ot_srec_t         rec;
    vq_ot_loc_t          way_free1;
    vq_ot_loc_t          way_free2;
    vq_ot_loc_t          stash_free1;
    vq_ot_loc_t          stash_free2;
    logic [SYMBOL_W-1:0] snap_symbol;
    logic [GEN_W-1:0]    snap_gen;
    logic [GEN_W-1:0]    msg_gen;
    logic                on_stale;
  } vq_ot_view_t;

  // what an operation does at W, and what it reports
  typedef struct packed {
    vq_ot_op_e             kind;
    logic                  keyed;
    vq_ot_key_t            key;
    // the key after the operation
    logic                  post_held;
    logic                  post_stale;
    vq_ot_loc_t            post_loc;
    vq_ot_srec_t           post_rec;
    // one way entry written
    logic                  way_we;
    logic [OT_WAY_W-1:0]   way_sel;
    logic [OT_POS_W-1:0]   pos_sel;
    vq_ot_entry_t          way_entry;
    logic                  way_freed;
    // stale entries cleared by a scrub step
    vq_ot_mask_t           wipe;
    // one stash slot written or cleared
    logic                  stash_we;
    logic                  stash_clr;
    logic [OT_STASH_W-1:0] stash_slot;
    vq_ot_srec_t           stash_rec;
    // a relocation kick moved the way entry at way_sel/pos_sel to stash_slot
    logic                  victim;
    logic                  park;
    logic                  moved;
    logic [OT_STASH_W-1:0] rslot;
    logic                  tag;
    logic [SYMBOL_W-1:0]   snap_symbol;
    logic [GEN_W-1:0]      snap_gen;
    // results
    logic                  respond;
    vq_cause_e             cause;
    vq_ot_info_t           ot;
    vq_book_op_t           op;
    logic [TBL_DATA_W-1:0] resp;
  } vq_ot_wrec_t;

  // fields of the outgoing slot that the slot behind it reads
  typedef struct packed {
    vq_slot_kind_e       kind;
    vq_msg_type_e        msg_type;
    vq_cause_e           cause;
    vq_book_kind_e       op_kind;
    logic [SYMBOL_W-1:0] symbol;
    vq_side_e            side;
    logic [PRICE_W-1:0]  price;
    logic [QTY_W-1:0]    qty;
  } vq_ot_ahead_t;

  // multiplier of the bucket hash of each way
  function automatic logic [31:0] hash_mult(input int unsigned way);
    unique case (way)
      0: return 32'h9E3779B1;
      1: return 32'h85EBCA77;
      2: return 32'hC2B2AE3D;
      default: return 32'h27D4EB2F;
    endcase
  endfunction

  function automatic vq_ot_key_t entry_key(input vq_ot_entry_t entry);
    return {entry.session, entry.order_id};
  endfunction

  function automatic logic is_keyed(input vq_ot_op_e kind);
    return kind inside {OP_ADD, OP_CANCEL, OP_PARTIAL, OP_REPLACE, OP_EXECUTE, OP_READ, OP_RELOC};
  endfunction

  function automatic logic reads_ways(input vq_ot_op_e kind);
    return is_keyed(kind) || kind == OP_SCRUB;
  endfunction

  function automatic logic is_stale(input vq_ot_entry_t entry, input logic [SYMBOL_W-1:0] symbol,
                                    input logic [GEN_W-1:0] gen);
    return entry.valid && entry.symbol == symbol && entry.gen != gen;
  endfunction

  function automatic vq_ot_loc_t loc_none();
    vq_ot_loc_t loc;
    loc = '0;
    loc.kind = LOC_NONE;
    return loc;
  endfunction

  function automatic vq_ot_loc_t loc_way(input logic [OT_WAY_W-1:0] way,
                                         input logic [OT_POS_W-1:0] pos);
    vq_ot_loc_t loc;
    loc = '0;
    loc.kind = LOC_WAY;
    loc.way = way;
    loc.pos = pos;
    return loc;
  endfunction

  function automatic vq_ot_loc_t loc_stash(input logic [OT_STASH_W-1:0] slot);
    vq_ot_loc_t loc;
    loc = '0;
    loc.kind = LOC_STASH;
    loc.slot = slot;
    return loc;
  endfunction

endpackage
