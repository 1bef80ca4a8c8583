package vq_ot_pkg;

  import vq_cfg_pkg::*;
  import vq_pkg::*;

  localparam int unsigned OT_KEY_W = SESSION_W + 32;
  localparam int unsigned OT_SLOTS = OT_WAYS * OT_BUCKET_ENTRIES;
  localparam int unsigned OT_SLOT_W = $clog2(OT_SLOTS);
  localparam int unsigned OT_ENTRY_W = $clog2(OT_BUCKET_ENTRIES);
  localparam int unsigned OT_READ_LATENCY = 2;
  localparam int unsigned OT_KICK_LIMIT = 8;
  localparam int unsigned OT_KICK_W = $clog2(OT_KICK_LIMIT + 1);
  localparam int unsigned OT_HASH_BYTES = 4;

  // multipliers of the way hashes
  localparam logic [OT_WAYS-1:0][31:0] OT_HASH_MULT = {
    32'h27D4EB2F, 32'hC2B2AE3D, 32'h85EBCA77, 32'h9E3779B1
  };

  typedef logic [OT_KEY_W-1:0] vq_ot_key_t;
  typedef logic [OT_BUCKET_W-1:0] vq_ot_addr_t;

  typedef struct packed {
    logic                     valid;
    logic [GEN_W-1:0]         generation;
    vq_ot_key_t               key;
    logic [SYMBOL_W-1:0]      symbol;
    logic [PARTICIPANT_W-1:0] participant;
    vq_side_e                 side;
    logic [PRICE_W-1:0]       price;
    logic [QTY_W-1:0]         qty;
    logic [31:0]              add_time;
  } vq_ot_entry_t;

  typedef vq_ot_entry_t [OT_BUCKET_ENTRIES-1:0] vq_ot_bucket_t;

  localparam int unsigned OT_BUCKET_BITS = $bits(vq_ot_bucket_t);

  // table operation carried beside the slot
  typedef enum logic [3:0] {
    OT_NONE,
    OT_ADD,
    OT_CANCEL,
    OT_PARTIAL,
    OT_REPLACE,
    OT_EXECUTE,
    OT_RESYNC,
    OT_READ_ORDER,
    OT_READ_SYMBOL,
    OT_RELOCATE,
    OT_SCRUB
  } vq_ot_kind_e;

  typedef struct packed {
    vq_ot_kind_e            kind;
    vq_ot_key_t             key;
    logic [OT_STASH_W-1:0]  stash_index;
    logic [OT_BUCKET_W-1:0] scrub_bucket;
  } vq_ot_op_t;

  // one bucket write of the decide stage, kept for forwarding
  typedef struct packed {
    logic          valid;
    vq_ot_addr_t   addr;
    vq_ot_bucket_t data;
  } vq_ot_write_t;

  // hash input of a key
  function automatic logic [31:0] ot_hash_key(input vq_ot_key_t key);
    return key[31:0] ^ (32'(key[OT_KEY_W-1:32]) << 26);
  endfunction

endpackage
