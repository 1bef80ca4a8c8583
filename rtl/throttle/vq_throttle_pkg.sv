package vq_throttle_pkg;

  import vq_pkg::*;

  // stages of a slot, counted from the input register
  localparam int unsigned STAGE_IN = 1;
  localparam int unsigned STAGE_SCALE = 2;
  localparam int unsigned STAGE_READ = 3;
  localparam int unsigned STAGE_HIGH = 4;
  localparam int unsigned STAGE_DATA = 5;
  localparam int unsigned STAGE_COMPARE = 6;
  localparam int unsigned STAGE_DECIDE = 7;
  localparam int unsigned STAGE_VALUE = 8;
  localparam int unsigned STAGE_WRITE = 9;

  // A slot reads the ram in STAGE_READ and writes it in STAGE_WRITE, so the
  // slots up to this many ahead have not written yet and are forwarded.
  localparam int unsigned FWD = STAGE_WRITE - STAGE_READ;

  // Time tags: bit 0 names the slot's own new time, bit d the new time of the
  // slot d ahead, and TAG_RAM the time read from the ram. No bit set is zero.
  localparam int unsigned TAG_W = FWD + 2;
  localparam int unsigned TAG_RAM = FWD + 1;

  // last stage whose new times a time tag can name
  localparam int unsigned STAGE_TIME_LAST = STAGE_VALUE + FWD;

  localparam int unsigned US_W = 32;
  localparam int unsigned NS_W = 42;
  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned ENTRY_GEN_W = 1;
  localparam int unsigned CAPS_W = THR_LEVELS * THR_CAP_W;
  localparam int unsigned COMMAND_W = 64 - THR_SEQ_W;
  localparam int unsigned CREDIT_W = $clog2(THR_FIFO_DEPTH) + 1;
  localparam int unsigned PUSHES = 3;

  typedef logic [TAG_W-1:0] vq_thr_tag_t;

  // one table entry as stored
  typedef struct packed {
    logic [THR_LEVEL_W-1:0] level;
    logic [CLASSES-1:0]     classes;
    logic                   deferred;
    logic [ENTRY_GEN_W-1:0] gen;
    logic [TIME_W-1:0]      end_time;
    logic [TIME_W-1:0]      hold_time;
  } vq_thr_entry_t;

  // an entry as the decision forwards it, its times named by tags
  typedef struct packed {
    logic [THR_LEVEL_W-1:0] level;
    logic [CLASSES-1:0]     classes;
    logic                   deferred;
    logic [ENTRY_GEN_W-1:0] gen;
    vq_thr_tag_t            end_tag;
    vq_thr_tag_t            hold_tag;
  } vq_thr_state_t;

  // the controller's part of the configuration
  typedef struct packed {
    logic                   enable;
    logic [THR_LEVEL_W-1:0] max_level;
    logic [US_W-1:0]        duration_us;
    logic [US_W-1:0]        hold_us;
    logic [CAPS_W-1:0]      caps;
  } vq_thr_cfg_t;

  // what a slot asks of the controller
  typedef struct packed {
    logic                     op;
    logic                     trigger;
    logic                     set;
    logic                     read;
    logic                     visit;
    logic                     release_all;
    logic                     refresh;
    logic                     command;
    logic                     caps_change;
    logic                     enable;
    logic [THR_LEVEL_W-1:0]   max_level;
    logic [THR_LEVEL_W-1:0]   set_level;
    logic [CLASSES-1:0]       mask;
    logic [PARTICIPANT_W-1:0] row;
    logic [CAPS_W-1:0]        caps;
  } vq_thr_slot_t;

  // a queued command, the beat without its sequence number
  typedef logic [COMMAND_W-1:0] vq_thr_command_t;

  // {less, equal} of two words, from a tree of log depth
  function automatic logic [1:0] compare_word(input logic [HALF_W-1:0] left,
                                              input logic [HALF_W-1:0] right);
    logic [HALF_W-1:0] less;
    logic [HALF_W-1:0] equal;
    less  = ~left & right;
    equal = ~(left ^ right);
    for (int span = 1; span < HALF_W; span *= 2) begin
      for (int i = 0; i + span < HALF_W; i += 2 * span) begin
        less[i]  = less[i+span] | (equal[i+span] & less[i]);
        equal[i] = equal[i+span] & equal[i];
      end
    end
    return {less[0], equal[0]};
  endfunction

  function automatic vq_thr_command_t level_command(
      input vq_thr_kind_e kind, input logic [THR_LEVEL_W-1:0] level,
      input logic [CLASSES-1:0] classes, input logic [PARTICIPANT_W-1:0] participant);
    vq_thr_level_beat_t beat;
    beat = '{
        kind: kind,
        zero_high: '0,
        level: level,
        classes: classes,
        zero_low: '0,
        participant: 16'(participant),
        seq: '0
    };
    return COMMAND_W'(beat >> THR_SEQ_W);
  endfunction

  function automatic vq_thr_command_t caps_command(input logic [CAPS_W-1:0] caps);
    vq_thr_caps_beat_t beat;
    beat = '{
        kind: THR_KIND_CAPS,
        zero_high: '0,
        cap_level1: caps[0*THR_CAP_W+:THR_CAP_W],
        cap_level2: caps[1*THR_CAP_W+:THR_CAP_W],
        cap_level3: caps[2*THR_CAP_W+:THR_CAP_W],
        seq: '0
    };
    return COMMAND_W'(beat >> THR_SEQ_W);
  endfunction

endpackage
