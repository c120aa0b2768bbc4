module ej_mdl (
    clk,
    rst_n,
    jac_ctx_valid_i,
    mdl_ctx_ready_o,
    jac_ctx_i,
    mdl_ctx_valid_o,
    spec_ctx_ready_i,
    mdl_ctx_o,
    mdl_own_o,
    jobq_abort_i,
    jac_eig_i,
    jac_eig_idx_i,
    mdl_rot_valid_o,
    mdl_rot_op_o,
    mdl_rot_tag_o,
    mdl_rot_shift_o,
    mdl_rot_vsat_o,
    mdl_rot_a0_o,
    mdl_rot_a1_o,
    mdl_rot_b0_o,
    mdl_rot_b1_o,
    mdl_rot_b2_o,
    mdl_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire jac_ctx_valid_i;
  output wire mdl_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] jac_ctx_i;
  output wire mdl_ctx_valid_o;
  input wire spec_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] mdl_ctx_o;
  output wire mdl_own_o;
  input wire jobq_abort_i;
  input wire [EJ_M_MAX*EJ_A_W-1:0] jac_eig_i;
  input wire [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx_i;
  output wire mdl_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] mdl_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] mdl_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] mdl_rot_shift_o;
  output wire mdl_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;

  assign mdl_ctx_ready_o = 0;
  assign mdl_ctx_valid_o = 0;
  assign mdl_ctx_o = 0;
  assign mdl_own_o = 0;
  assign mdl_rot_valid_o = 0;
  assign mdl_rot_op_o = 0;
  assign mdl_rot_tag_o = 0;
  assign mdl_rot_shift_o = 0;
  assign mdl_rot_vsat_o = 0;
  assign mdl_rot_a0_o = 0;
  assign mdl_rot_a1_o = 0;
  assign mdl_rot_b0_o = 0;
  assign mdl_rot_b1_o = 0;
  assign mdl_rot_b2_o = 0;
  assign mdl_rot_b3_o = 0;

endmodule
