`include "vq_assert.svh"

module vq_front
  import vq_pkg::*;
  import vq_front_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        msg0_valid_i,
    input  logic         [        31:0] msg0_index_i,
    input  logic         [MSG_BITS-1:0] msg0_data_i,
    output logic                        msg0_ready_o,
    input  logic                        msg1_valid_i,
    input  logic         [        31:0] msg1_index_i,
    input  logic         [MSG_BITS-1:0] msg1_data_i,
    output logic                        msg1_ready_o,
    input  logic                        cmd_valid_i,
    input  vq_cmd_t                     cmd_i,
    output logic                        cmd_ready_o,
    input  logic                        pause_i,
    input  logic         [  TIME_W-1:0] time_ns_i,
    output logic                        merge_valid_o,
    output vq_slot_t                    merge_slot_o,
    output vq_slot_t                    slot_o,
    output vq_tbl_resp_t                tbl_resp_o,
    output logic                        init_done_o
);

  logic        enable;

  // decoders
  logic        dec0_valid;
  vq_decoded_t dec0;
  logic        dec0_pop;
  logic        dec1_valid;
  vq_decoded_t dec1;
  logic        dec1_pop;

  vq_decoder u_decoder0 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable),
      .in_valid_i (msg0_valid_i),
      .in_index_i (msg0_index_i),
      .in_data_i  (msg0_data_i),
      .in_ready_o (msg0_ready_o),
      .out_valid_o(dec0_valid),
      .out_o      (dec0),
      .out_pop_i  (dec0_pop)
  );

  vq_decoder u_decoder1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable),
      .in_valid_i (msg1_valid_i),
      .in_index_i (msg1_index_i),
      .in_data_i  (msg1_data_i),
      .in_ready_o (msg1_ready_o),
      .out_valid_o(dec1_valid),
      .out_o      (dec1),
      .out_pop_i  (dec1_pop)
  );

  // merge
  vq_slot_t merge_slot;

  vq_merge u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable),
      .dec0_valid_i (dec0_valid),
      .dec0_i       (dec0),
      .dec0_pop_o   (dec0_pop),
      .dec1_valid_i (dec1_valid),
      .dec1_i       (dec1),
      .dec1_pop_o   (dec1_pop),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_i        (cmd_i),
      .cmd_ready_o  (cmd_ready_o),
      .pause_i      (pause_i),
      .time_ns_i    (time_ns_i),
      .merge_valid_o(merge_valid_o),
      .merge_slot_o (merge_slot)
  );

  assign merge_slot_o = merge_slot;

  // validator
  vq_validator u_validator (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .slot_i     (merge_slot),
      .slot_o     (slot_o),
      .tbl_resp_o (tbl_resp_o),
      .init_done_o(init_done_o),
      .enable_o   (enable)
  );

  `VQ_ASSERT(a_front_no_take_before_init, clk_i, rst_ni,
             !init_done_o |-> !msg0_ready_o && !msg1_ready_o && !cmd_ready_o)
  `VQ_ASSERT_KNOWN(a_front_ready_known, clk_i, rst_ni, {msg0_ready_o, msg1_ready_o, cmd_ready_o})

endmodule
