module ej_prep (
    clk,
    rst_n,
    jobq_ctx_valid_i,
    prep_ctx_ready_o,
    jobq_ctx_i,
    prep_ctx_valid_o,
    cov_ctx_ready_i,
    prep_ctx_o,
    prep_own_o,
    jobq_abort_i,
    own_i,
    prep_snap_rd_en_o,
    prep_snap_rd_addr_o,
    dma_snap_rd_data_i,
    prep_buf_release_o,
    prep_buf_release_id_o,
    reg_chmap_i,
    prep_cal_rd_en_o,
    prep_cal_rd_addr_o,
    reg_cal_rd_data_i,
    prep_sat_clear_o,
    prep_snap_o,
    prep_rot_valid_o,
    prep_rot_op_o,
    prep_rot_tag_o,
    prep_rot_shift_o,
    prep_rot_vsat_o,
    prep_rot_a0_o,
    prep_rot_a1_o,
    prep_rot_b0_o,
    prep_rot_b1_o,
    prep_rot_b2_o,
    prep_rot_b3_o,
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
  input wire jobq_ctx_valid_i;
  output wire prep_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] jobq_ctx_i;
  output wire prep_ctx_valid_o;
  input wire cov_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] prep_ctx_o;
  output wire prep_own_o;
  input wire jobq_abort_i;
  input wire [EJ_OWN_W-1:0] own_i;
  output wire prep_snap_rd_en_o;
  output wire [1+EJ_SNAP_WORD_W-1:0] prep_snap_rd_addr_o;
  input wire [EJ_AXI_DATA_W-1:0] dma_snap_rd_data_i;
  output wire prep_buf_release_o;
  output wire prep_buf_release_id_o;
  input wire [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap_i;
  output wire prep_cal_rd_en_o;
  output wire [EJ_CALSET_W+EJ_CH_W-1:0] prep_cal_rd_addr_o;
  input wire [2*EJ_CAL_W-1:0] reg_cal_rd_data_i;
  output wire prep_sat_clear_o;
  output wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_o;
  output wire prep_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] prep_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] prep_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] prep_rot_shift_o;
  output wire prep_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;

  assign prep_ctx_ready_o = 0;
  assign prep_ctx_valid_o = 0;
  assign prep_ctx_o = 0;
  assign prep_own_o = 0;
  assign prep_snap_rd_en_o = 0;
  assign prep_snap_rd_addr_o = 0;
  assign prep_buf_release_o = 0;
  assign prep_buf_release_id_o = 0;
  assign prep_cal_rd_en_o = 0;
  assign prep_cal_rd_addr_o = 0;
  assign prep_sat_clear_o = 0;
  assign prep_snap_o = 0;
  assign prep_rot_valid_o = 0;
  assign prep_rot_op_o = 0;
  assign prep_rot_tag_o = 0;
  assign prep_rot_shift_o = 0;
  assign prep_rot_vsat_o = 0;
  assign prep_rot_a0_o = 0;
  assign prep_rot_a1_o = 0;
  assign prep_rot_b0_o = 0;
  assign prep_rot_b1_o = 0;
  assign prep_rot_b2_o = 0;
  assign prep_rot_b3_o = 0;

endmodule
