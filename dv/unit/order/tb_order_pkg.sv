package tb_order_pkg;

  import vq_cfg_pkg::*;
  import vq_pkg::*;

  localparam int unsigned KEY_W = SESSION_W + 32;

  typedef logic [KEY_W-1:0] key_t;

  // a resting order as the reference table keeps it
  typedef struct {
    logic [SYMBOL_W-1:0]      symbol;
    logic [PARTICIPANT_W-1:0] participant;
    vq_side_e                 side;
    logic [31:0]              price;
    logic [31:0]              qty;
    logic [31:0]              add_time;
    logic [GEN_W-1:0]         gen;
  } order_t;

  // what the slot leaving the table must carry
  typedef struct {
    vq_slot_t              slot;
    logic                  resp_valid;
    logic [TBL_DATA_W-1:0] resp;
  } expect_t;

  function automatic key_t make_key(input logic [SESSION_W-1:0] session, input logic [31:0] id);
    return {session, id};
  endfunction

  // bucket of way w, written out from the specification
  function automatic int unsigned bucket_of(input int way, input key_t key, input int bits);
    logic [31:0] mult[4];
    logic [31:0] k;
    logic [63:0] product;
    mult[0] = 32'h9E3779B1;
    mult[1] = 32'h85EBCA77;
    mult[2] = 32'hC2B2AE3D;
    mult[3] = 32'h27D4EB2F;
    k = key[31:0] ^ {key[KEY_W-1:32], 26'd0};
    product = 64'(k) * 64'(mult[way]);
    return int'(product[31:0] >> (32 - bits));
  endfunction

endpackage
