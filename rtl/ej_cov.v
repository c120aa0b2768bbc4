module ej_cov (
    clk,
    rst_n,
    prep_ctx_valid_i,
    cov_ctx_ready_o,
    prep_ctx_i,
    cov_ctx_valid_o,
    jac_ctx_ready_i,
    cov_ctx_o,
    cov_own_o,
    jobq_abort_i,
    prep_snap_i,
    reg_load_i,
    cov_rot_valid_o,
    cov_rot_op_o,
    cov_rot_tag_o,
    cov_rot_shift_o,
    cov_rot_vsat_o,
    cov_rot_a0_o,
    cov_rot_a1_o,
    cov_rot_b0_o,
    cov_rot_b1_o,
    cov_rot_b2_o,
    cov_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    cov_ms_a_wr_en_o,
    cov_ms_a_wr_col_o,
    cov_ms_a_wr_line_o,
    cov_ms_a_wr_half_o,
    cov_ms_a_wr_mask_o,
    cov_ms_a_wr_data_o,
    cov_ms_v_wr_en_o,
    cov_ms_v_wr_col_o,
    cov_ms_v_wr_line_o,
    cov_ms_v_wr_half_o,
    cov_ms_v_wr_mask_o,
    cov_ms_v_wr_data_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire prep_ctx_valid_i;
  output wire cov_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] prep_ctx_i;
  output wire cov_ctx_valid_o;
  input wire jac_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] cov_ctx_o;
  output wire cov_own_o;
  input wire jobq_abort_i;
  input wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_i;
  input wire [EJ_LOAD_W-1:0] reg_load_i;
  output wire cov_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] cov_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] cov_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] cov_rot_shift_o;
  output wire cov_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire cov_ms_a_wr_en_o;
  output wire cov_ms_a_wr_col_o;
  output wire [EJ_IDX_W-1:0] cov_ms_a_wr_line_o;
  output wire cov_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] cov_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] cov_ms_a_wr_data_o;
  output wire cov_ms_v_wr_en_o;
  output wire cov_ms_v_wr_col_o;
  output wire [EJ_IDX_W-1:0] cov_ms_v_wr_line_o;
  output wire cov_ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] cov_ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] cov_ms_v_wr_data_o;

  assign cov_ctx_ready_o = 0;
  assign cov_ctx_valid_o = 0;
  assign cov_ctx_o = 0;
  assign cov_own_o = 0;
  assign cov_rot_valid_o = 0;
  assign cov_rot_op_o = 0;
  assign cov_rot_tag_o = 0;
  assign cov_rot_shift_o = 0;
  assign cov_rot_vsat_o = 0;
  assign cov_rot_a0_o = 0;
  assign cov_rot_a1_o = 0;
  assign cov_rot_b0_o = 0;
  assign cov_rot_b1_o = 0;
  assign cov_rot_b2_o = 0;
  assign cov_rot_b3_o = 0;
  assign cov_ms_a_wr_en_o = 0;
  assign cov_ms_a_wr_col_o = 0;
  assign cov_ms_a_wr_line_o = 0;
  assign cov_ms_a_wr_half_o = 0;
  assign cov_ms_a_wr_mask_o = 0;
  assign cov_ms_a_wr_data_o = 0;
  assign cov_ms_v_wr_en_o = 0;
  assign cov_ms_v_wr_col_o = 0;
  assign cov_ms_v_wr_line_o = 0;
  assign cov_ms_v_wr_half_o = 0;
  assign cov_ms_v_wr_mask_o = 0;
  assign cov_ms_v_wr_data_o = 0;

endmodule
