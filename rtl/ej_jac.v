module ej_jac (
    clk,
    rst_n,
    cov_ctx_valid_i,
    jac_ctx_ready_o,
    cov_ctx_i,
    jac_ctx_valid_o,
    mdl_ctx_ready_i,
    jac_ctx_o,
    jac_own_o,
    jobq_abort_i,
    reg_thresh_i,
    jac_eig_o,
    jac_eig_idx_o,
    jac_rot_valid_o,
    jac_rot_op_o,
    jac_rot_tag_o,
    jac_rot_shift_o,
    jac_rot_vsat_o,
    jac_rot_a0_o,
    jac_rot_a1_o,
    jac_rot_b0_o,
    jac_rot_b1_o,
    jac_rot_b2_o,
    jac_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    jac_cor_valid_o,
    jac_cor_op_o,
    jac_cor_tag_o,
    jac_cor_gain_o,
    jac_cor_x_o,
    jac_cor_y_o,
    jac_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i,
    cor_shift_i,
    jac_ms_a_rd_en_o,
    jac_ms_a_rd_col_o,
    jac_ms_a_rd_line_o,
    jac_ms_a_rd_half_o,
    ms_a_rd_data_i,
    jac_ms_a_wr_en_o,
    jac_ms_a_wr_col_o,
    jac_ms_a_wr_line_o,
    jac_ms_a_wr_half_o,
    jac_ms_a_wr_mask_o,
    jac_ms_a_wr_data_o,
    jac_ms_v_rd_en_o,
    jac_ms_v_rd_col_o,
    jac_ms_v_rd_line_o,
    jac_ms_v_rd_half_o,
    ms_v_rd_data_i,
    jac_ms_v_wr_en_o,
    jac_ms_v_wr_col_o,
    jac_ms_v_wr_line_o,
    jac_ms_v_wr_half_o,
    jac_ms_v_wr_mask_o,
    jac_ms_v_wr_data_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire cov_ctx_valid_i;
  output wire jac_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] cov_ctx_i;
  output wire jac_ctx_valid_o;
  input wire mdl_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] jac_ctx_o;
  output wire jac_own_o;
  input wire jobq_abort_i;
  input wire [EJ_THRESH_W-1:0] reg_thresh_i;
  output wire [EJ_M_MAX*EJ_A_W-1:0] jac_eig_o;
  output wire [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx_o;
  output wire jac_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] jac_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] jac_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] jac_rot_shift_o;
  output wire jac_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire jac_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] jac_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] jac_cor_tag_o;
  output wire jac_cor_gain_o;
  output wire [EJ_COR_W-1:0] jac_cor_x_o;
  output wire [EJ_COR_W-1:0] jac_cor_y_o;
  output wire [EJ_ANG_W-1:0] jac_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;
  input wire [EJ_COR_SHIFT_W-1:0] cor_shift_i;
  output wire jac_ms_a_rd_en_o;
  output wire jac_ms_a_rd_col_o;
  output wire [EJ_IDX_W-1:0] jac_ms_a_rd_line_o;
  output wire jac_ms_a_rd_half_o;
  input wire [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data_i;
  output wire jac_ms_a_wr_en_o;
  output wire jac_ms_a_wr_col_o;
  output wire [EJ_IDX_W-1:0] jac_ms_a_wr_line_o;
  output wire jac_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] jac_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] jac_ms_a_wr_data_o;
  output wire jac_ms_v_rd_en_o;
  output wire jac_ms_v_rd_col_o;
  output wire [EJ_IDX_W-1:0] jac_ms_v_rd_line_o;
  output wire jac_ms_v_rd_half_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;
  output wire jac_ms_v_wr_en_o;
  output wire jac_ms_v_wr_col_o;
  output wire [EJ_IDX_W-1:0] jac_ms_v_wr_line_o;
  output wire jac_ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] jac_ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] jac_ms_v_wr_data_o;

  assign jac_ctx_ready_o = 0;
  assign jac_ctx_valid_o = 0;
  assign jac_ctx_o = 0;
  assign jac_own_o = 0;
  assign jac_eig_o = 0;
  assign jac_eig_idx_o = 0;
  assign jac_rot_valid_o = 0;
  assign jac_rot_op_o = 0;
  assign jac_rot_tag_o = 0;
  assign jac_rot_shift_o = 0;
  assign jac_rot_vsat_o = 0;
  assign jac_rot_a0_o = 0;
  assign jac_rot_a1_o = 0;
  assign jac_rot_b0_o = 0;
  assign jac_rot_b1_o = 0;
  assign jac_rot_b2_o = 0;
  assign jac_rot_b3_o = 0;
  assign jac_cor_valid_o = 0;
  assign jac_cor_op_o = 0;
  assign jac_cor_tag_o = 0;
  assign jac_cor_gain_o = 0;
  assign jac_cor_x_o = 0;
  assign jac_cor_y_o = 0;
  assign jac_cor_z_o = 0;
  assign jac_ms_a_rd_en_o = 0;
  assign jac_ms_a_rd_col_o = 0;
  assign jac_ms_a_rd_line_o = 0;
  assign jac_ms_a_rd_half_o = 0;
  assign jac_ms_a_wr_en_o = 0;
  assign jac_ms_a_wr_col_o = 0;
  assign jac_ms_a_wr_line_o = 0;
  assign jac_ms_a_wr_half_o = 0;
  assign jac_ms_a_wr_mask_o = 0;
  assign jac_ms_a_wr_data_o = 0;
  assign jac_ms_v_rd_en_o = 0;
  assign jac_ms_v_rd_col_o = 0;
  assign jac_ms_v_rd_line_o = 0;
  assign jac_ms_v_rd_half_o = 0;
  assign jac_ms_v_wr_en_o = 0;
  assign jac_ms_v_wr_col_o = 0;
  assign jac_ms_v_wr_line_o = 0;
  assign jac_ms_v_wr_half_o = 0;
  assign jac_ms_v_wr_mask_o = 0;
  assign jac_ms_v_wr_data_o = 0;

endmodule
