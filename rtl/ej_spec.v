module ej_spec (
    clk,
    rst_n,
    mdl_ctx_valid_i,
    spec_ctx_ready_o,
    mdl_ctx_i,
    spec_ctx_valid_o,
    res_ctx_ready_i,
    spec_ctx_o,
    spec_own_o,
    jobq_abort_i,
    rot_sat_count_i,
    spec_rot_valid_o,
    spec_rot_op_o,
    spec_rot_tag_o,
    spec_rot_shift_o,
    spec_rot_vsat_o,
    spec_rot_a0_o,
    spec_rot_a1_o,
    spec_rot_b0_o,
    spec_rot_b1_o,
    spec_rot_b2_o,
    spec_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    spec_cor_valid_o,
    spec_cor_op_o,
    spec_cor_tag_o,
    spec_cor_gain_o,
    spec_cor_x_o,
    spec_cor_y_o,
    spec_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i,
    cor_shift_i,
    spec_ms_v_rd_en_o,
    spec_ms_v_rd_col_o,
    spec_ms_v_rd_line_o,
    spec_ms_v_rd_half_o,
    ms_v_rd_data_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire mdl_ctx_valid_i;
  output wire spec_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] mdl_ctx_i;
  output wire spec_ctx_valid_o;
  input wire res_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] spec_ctx_o;
  output wire spec_own_o;
  input wire jobq_abort_i;
  input wire [EJ_SAT_W-1:0] rot_sat_count_i;
  output wire spec_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] spec_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] spec_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] spec_rot_shift_o;
  output wire spec_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire spec_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] spec_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] spec_cor_tag_o;
  output wire spec_cor_gain_o;
  output wire [EJ_COR_W-1:0] spec_cor_x_o;
  output wire [EJ_COR_W-1:0] spec_cor_y_o;
  output wire [EJ_ANG_W-1:0] spec_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;
  input wire [EJ_COR_SHIFT_W-1:0] cor_shift_i;
  output wire spec_ms_v_rd_en_o;
  output wire spec_ms_v_rd_col_o;
  output wire [EJ_IDX_W-1:0] spec_ms_v_rd_line_o;
  output wire spec_ms_v_rd_half_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;

  assign spec_ctx_ready_o = 0;
  assign spec_ctx_valid_o = 0;
  assign spec_ctx_o = 0;
  assign spec_own_o = 0;
  assign spec_rot_valid_o = 0;
  assign spec_rot_op_o = 0;
  assign spec_rot_tag_o = 0;
  assign spec_rot_shift_o = 0;
  assign spec_rot_vsat_o = 0;
  assign spec_rot_a0_o = 0;
  assign spec_rot_a1_o = 0;
  assign spec_rot_b0_o = 0;
  assign spec_rot_b1_o = 0;
  assign spec_rot_b2_o = 0;
  assign spec_rot_b3_o = 0;
  assign spec_cor_valid_o = 0;
  assign spec_cor_op_o = 0;
  assign spec_cor_tag_o = 0;
  assign spec_cor_gain_o = 0;
  assign spec_cor_x_o = 0;
  assign spec_cor_y_o = 0;
  assign spec_cor_z_o = 0;
  assign spec_ms_v_rd_en_o = 0;
  assign spec_ms_v_rd_col_o = 0;
  assign spec_ms_v_rd_line_o = 0;
  assign spec_ms_v_rd_half_o = 0;

endmodule
