`include "vq_assert.svh"

module vq_throttle_cover
  import vq_cfg_pkg::*;
  import vq_pkg::*;
  import vq_throttle_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // decision stage
    input vq_thr_slot_t                   slot_i,
    input vq_thr_slot_t                   ahead_slot_i,
    input logic         [          FWD:1] source_i,
    input logic         [THR_LEVEL_W-1:0] stored_level_i,
    input logic         [THR_LEVEL_W-1:0] level_i,
    input logic         [THR_LEVEL_W-1:0] max_level_i,
    input logic         [THR_LEVEL_W-1:0] new_level_i,
    input logic                           ended_i,
    input logic                           hold_passed_i,
    input logic                           end_later_i,
    input logic                           deferred_bit_i,
    input logic                           stale_i,
    input logic                           change_i,
    input logic                           resend_i,
    input logic                           room_i,
    input logic                           push_i,
    input vq_thr_kind_e                   kind_i,
    input logic                           in_refresh_i,
    input logic                           release_pass_i,

    // queue
    input logic push_release_i,
    input logic push_caps_i,
    input logic release_waiting_i,
    input logic caps_waiting_i,
    input logic started_i,
    input logic full_i,

    // outputs
    input logic release_ready_i,
    input logic tvalid_i,
    input logic tready_i
);

  logic trigger;
  logic ahead;

  assign trigger = slot_i.trigger && slot_i.enable;
  assign ahead   = source_i[1];

  // rows of the level table
  `VQ_COVER(c_thr_row_open_raise, clk_i, rst_ni, trigger && stored_level_i == '0 && hold_passed_i)
  `VQ_COVER(c_thr_row_ended_raise, clk_i, rst_ni, trigger && ended_i && hold_passed_i)
  `VQ_COVER(c_thr_row_open_hold, clk_i, rst_ni, trigger && level_i == '0 && !hold_passed_i)
  `VQ_COVER(c_thr_row_ended_hold, clk_i, rst_ni, trigger && ended_i && !hold_passed_i)
  `VQ_COVER(c_thr_row_climb, clk_i, rst_ni,
            trigger && level_i != '0 && hold_passed_i && level_i < max_level_i)
  `VQ_COVER(c_thr_row_climb_to_3, clk_i, rst_ni, trigger && level_i == 2'd2 && new_level_i == 2'd3)
  `VQ_COVER(c_thr_row_at_max, clk_i, rst_ni,
            trigger && level_i != '0 && hold_passed_i && level_i >= max_level_i)
  `VQ_COVER(c_thr_row_in_hold, clk_i, rst_ni, trigger && level_i != '0 && !hold_passed_i)
  `VQ_COVER(c_thr_row_end_extended, clk_i, rst_ni, trigger && level_i != '0 && end_later_i)
  `VQ_COVER(c_thr_row_end_kept, clk_i, rst_ni, trigger && level_i != '0 && !end_later_i)
  `VQ_COVER(c_thr_max_level_zero, clk_i, rst_ni, trigger && slot_i.max_level == '0 && level_i != '0)
  `VQ_COVER(c_thr_trigger_disabled, clk_i, rst_ni, slot_i.trigger && !slot_i.enable)

  // commands of each kind entering the queue
  `VQ_COVER(c_thr_command_release_all, clk_i, rst_ni, started_i && push_release_i)
  `VQ_COVER(c_thr_command_caps, clk_i, rst_ni, started_i && push_caps_i)
  `VQ_COVER(c_thr_command_raise, clk_i, rst_ni, push_i && kind_i == THR_KIND_RAISE)
  `VQ_COVER(c_thr_command_release, clk_i, rst_ni, push_i && kind_i == THR_KIND_RELEASE)
  `VQ_COVER(c_thr_command_set, clk_i, rst_ni, push_i && kind_i == THR_KIND_SET && new_level_i != '0)
  `VQ_COVER(c_thr_command_set_zero, clk_i, rst_ni,
            push_i && kind_i == THR_KIND_SET && new_level_i == '0)
  `VQ_COVER(c_thr_command_resend, clk_i, rst_ni, push_i && kind_i == THR_KIND_RESEND)
  `VQ_COVER(c_thr_caps_at_load, clk_i, rst_ni, slot_i.caps_change && started_i && push_caps_i)
  `VQ_COVER(
      c_thr_set_out_of_range, clk_i, rst_ni,
      slot_i.command && !slot_i.op && !slot_i.read && !slot_i.release_all && !slot_i.refresh && started_i)

  // deferral
  `VQ_COVER(c_thr_deferred_raise, clk_i, rst_ni, change_i && !room_i && kind_i == THR_KIND_RAISE)
  `VQ_COVER(c_thr_deferred_release, clk_i, rst_ni,
            change_i && !room_i && kind_i == THR_KIND_RELEASE)
  `VQ_COVER(c_thr_deferred_set, clk_i, rst_ni, change_i && !room_i && kind_i == THR_KIND_SET)
  `VQ_COVER(c_thr_resend_deferred, clk_i, rst_ni, resend_i && push_i && deferred_bit_i)
  `VQ_COVER(c_thr_resend_held, clk_i, rst_ni, resend_i && !room_i && deferred_bit_i)
  `VQ_COVER(c_thr_refresh_no_room, clk_i, rst_ni,
            resend_i && !room_i && in_refresh_i && !deferred_bit_i)

  // forwarding from each distance
  `VQ_COVER(c_thr_forward_1, clk_i, rst_ni, source_i[1])
  `VQ_COVER(c_thr_forward_2, clk_i, rst_ni, source_i[2])
  `VQ_COVER(c_thr_forward_3, clk_i, rst_ni, source_i[3])
  `VQ_COVER(c_thr_forward_4, clk_i, rst_ni, source_i[4])
  `VQ_COVER(c_thr_forward_5, clk_i, rst_ni, source_i[5])
  `VQ_COVER(c_thr_forward_6, clk_i, rst_ni, source_i[6])

  // head of the line and release-all
  `VQ_COVER(c_thr_head_of_line, clk_i, rst_ni,
            change_i && !room_i && (release_waiting_i || caps_waiting_i))
  `VQ_COVER(c_thr_release_waits, clk_i, rst_ni, started_i && release_waiting_i)
  `VQ_COVER(c_thr_caps_waits, clk_i, rst_ni, started_i && caps_waiting_i)
  `VQ_COVER(c_thr_both_wait, clk_i, rst_ni, started_i && release_waiting_i && caps_waiting_i)
  `VQ_COVER(c_thr_caps_merged, clk_i, rst_ni,
            started_i && caps_waiting_i && (slot_i.refresh || slot_i.caps_change) && !push_caps_i)
  `VQ_COVER(c_thr_release_all_held, clk_i, rst_ni, started_i && !release_ready_i)
  `VQ_COVER(c_thr_release_held_by_wait, clk_i, rst_ni,
            started_i && release_waiting_i && !release_pass_i)
  `VQ_COVER(c_thr_release_pass_done, clk_i, rst_ni, started_i && $rose(release_ready_i))
  `VQ_COVER(c_thr_release_all_rewrite, clk_i, rst_ni, slot_i.visit && release_pass_i && stale_i)

  // refresh pass
  `VQ_COVER(c_thr_refresh_resend, clk_i, rst_ni,
            resend_i && push_i && in_refresh_i && !deferred_bit_i)
  `VQ_COVER(c_thr_refresh_restart, clk_i, rst_ni, slot_i.refresh && in_refresh_i)

  // requests that meet
  `VQ_COVER(c_thr_meet_triggers, clk_i, rst_ni, slot_i.trigger && ahead && ahead_slot_i.trigger)
  `VQ_COVER(c_thr_meet_trigger_set, clk_i, rst_ni, slot_i.set && ahead && ahead_slot_i.trigger)
  `VQ_COVER(c_thr_meet_set_trigger, clk_i, rst_ni, slot_i.trigger && ahead && ahead_slot_i.set)
  `VQ_COVER(c_thr_meet_read_trigger, clk_i, rst_ni, slot_i.read && ahead && ahead_slot_i.trigger)
  `VQ_COVER(c_thr_meet_sweep_trigger, clk_i, rst_ni,
            slot_i.visit && (source_i != '0) && stored_level_i != '0 && !ended_i)
  `VQ_COVER(c_thr_meet_caps_trigger, clk_i, rst_ni, slot_i.caps_change && started_i && trigger)
  `VQ_COVER(c_thr_meet_full_release_all, clk_i, rst_ni,
            started_i && slot_i.release_all && !push_release_i)
  `VQ_COVER(c_thr_meet_full_caps, clk_i, rst_ni,
            started_i && (slot_i.refresh || slot_i.caps_change) && !push_caps_i)

  // stream
  `VQ_COVER(c_thr_stream_held, clk_i, rst_ni, tvalid_i && !tready_i)
  `VQ_COVER(c_thr_queue_full, clk_i, rst_ni, full_i)

endmodule
