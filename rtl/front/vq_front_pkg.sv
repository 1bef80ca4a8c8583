package vq_front_pkg;

  import vq_pkg::*;

  // a decoded message as the merge takes it from a decoder
  typedef struct packed {
    logic [31:0] index;
    vq_msg_t     msg;
    vq_cause_e   cause;
  } vq_decoded_t;

  // limits table word
  typedef struct packed {
    logic [QTY_W-1:0]   max_qty;
    logic [PRICE_W-1:0] max_price;
    logic [PRICE_W-1:0] min_price;
  } vq_limits_t;

  localparam int unsigned LIMIT_W = $bits(vq_limits_t);

  // validator checks that need no table
  typedef struct packed {
    logic session;
    logic symbol;
    logic participant;
    logic uses_price;
    logic uses_qty;
    logic read_in_range;
  } vq_early_t;

  // message bytes that the crc covers, split in two halves
  localparam int unsigned CRC_BYTES = MSG_BYTES - 2;
  localparam int unsigned CRC_HALF = CRC_BYTES / 2;

  // crc-16/ccitt-false over a run of bytes, byte 0 on bits 7:0
  function automatic logic [15:0] crc16_run(input logic [15:0] init,
                                            input logic [CRC_HALF*8-1:0] bytes);
    logic [15:0] crc;
    crc = init;
    for (int i = 0; i < CRC_HALF; i++) begin
      crc = crc16_byte(crc, bytes[8*i+:8]);
    end
    return crc;
  endfunction

  // big-endian field of a message, byte 0 on bits 7:0
  function automatic logic [63:0] msg_field(input logic [MSG_BITS-1:0] data,
                                            input int unsigned first, input int unsigned bytes);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < bytes; i++) begin
      value = {value[55:0], data[8*(first+i)+:8]};
    end
    return value;
  endfunction

endpackage
