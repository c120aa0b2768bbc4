module ej_rot (
    clk,
    rst_n,
    rot_valid_i,
    rot_op_i,
    rot_tag_i,
    rot_shift_i,
    rot_vsat_i,
    rot_a0_i,
    rot_a1_i,
    rot_b0_i,
    rot_b1_i,
    rot_b2_i,
    rot_b3_i,
    rot_sat_clear_i,
    rot_valid_o,
    rot_tag_o,
    rot_r0_o,
    rot_r1_o,
    rot_acc0_o,
    rot_acc1_o,
    rot_sat_count_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] rot_shift_i;
  input wire rot_vsat_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_b3_i;
  input wire rot_sat_clear_i;
  output wire rot_valid_o;
  output wire [EJ_ROT_TAG_W-1:0] rot_tag_o;
  output wire [EJ_LANES*EJ_A_W-1:0] rot_r0_o;
  output wire [EJ_LANES*EJ_A_W-1:0] rot_r1_o;
  output wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_o;
  output wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_o;
  output wire [EJ_SAT_W-1:0] rot_sat_count_o;

  assign rot_valid_o = 0;
  assign rot_tag_o = 0;
  assign rot_r0_o = 0;
  assign rot_r1_o = 0;
  assign rot_acc0_o = 0;
  assign rot_acc1_o = 0;
  assign rot_sat_count_o = 0;

endmodule
