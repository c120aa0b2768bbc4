module ej_esp (
    clk,
    rst_n,
    mdl_ctx_valid_i,
    esp_ctx_ready_o,
    mdl_ctx_i,
    esp_ctx_valid_o,
    spec_ctx_ready_i,
    esp_ctx_o,
    esp_jac_valid_o,
    jac_ctx_ready_i,
    esp_jac_ctx_o,
    jac_esp_valid_i,
    esp_jac_ready_o,
    jac_ctx_i,
    jac_eig_idx_i,
    esp_own_o,
    jobq_abort_i,
    ms_perr_valid_i,
    esp_rot_valid_o,
    esp_rot_op_o,
    esp_rot_tag_o,
    esp_rot_shift_o,
    esp_rot_vsat_o,
    esp_rot_a0_o,
    esp_rot_a1_o,
    esp_rot_b0_o,
    esp_rot_b1_o,
    esp_rot_b2_o,
    esp_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    esp_cor_valid_o,
    esp_cor_op_o,
    esp_cor_tag_o,
    esp_cor_gain_o,
    esp_cor_x_o,
    esp_cor_y_o,
    esp_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i,
    esp_ms_v_rd_en_o,
    esp_ms_v_rd_line_o,
    esp_ms_v_rd_half_o,
    esp_ms_v_rd_keep_o,
    esp_ms_rd_phase_o,
    ms_v_rd_data_i,
    esp_ms_a_wr_en_o,
    esp_ms_a_wr_col_o,
    esp_ms_a_wr_line_o,
    esp_ms_a_wr_half_o,
    esp_ms_a_wr_mask_o,
    esp_ms_a_wr_data_o,
    esp_ms_v_wr_en_o,
    esp_ms_v_wr_line_o,
    esp_ms_v_wr_half_o,
    esp_ms_v_wr_mask_o,
    esp_ms_v_wr_data_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire mdl_ctx_valid_i;
  output wire esp_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] mdl_ctx_i;
  output wire esp_ctx_valid_o;
  input wire spec_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] esp_ctx_o;
  output wire esp_jac_valid_o;
  input wire jac_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] esp_jac_ctx_o;
  input wire jac_esp_valid_i;
  output wire esp_jac_ready_o;
  input wire [EJ_CTX_W-1:0] jac_ctx_i;
  input wire [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx_i;
  output wire esp_own_o;
  input wire jobq_abort_i;
  input wire ms_perr_valid_i;
  output wire esp_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] esp_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] esp_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] esp_rot_shift_o;
  output wire esp_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire esp_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] esp_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] esp_cor_tag_o;
  output wire esp_cor_gain_o;
  output wire [EJ_COR_W-1:0] esp_cor_x_o;
  output wire [EJ_COR_W-1:0] esp_cor_y_o;
  output wire [EJ_ANG_W-1:0] esp_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;
  output wire esp_ms_v_rd_en_o;
  output wire [EJ_IDX_W-1:0] esp_ms_v_rd_line_o;
  output wire esp_ms_v_rd_half_o;
  output wire [EJ_BANKS-1:0] esp_ms_v_rd_keep_o;
  output wire [EJ_MS_PHASE_W-1:0] esp_ms_rd_phase_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;
  output wire esp_ms_a_wr_en_o;
  output wire esp_ms_a_wr_col_o;
  output wire [EJ_IDX_W-1:0] esp_ms_a_wr_line_o;
  output wire esp_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] esp_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] esp_ms_a_wr_data_o;
  output wire esp_ms_v_wr_en_o;
  output wire [EJ_IDX_W-1:0] esp_ms_v_wr_line_o;
  output wire esp_ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] esp_ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] esp_ms_v_wr_data_o;

  /* verilator lint_off UNUSEDSIGNAL */
  wire esp_unused_inputs = jac_esp_valid_i | (|jac_ctx_i) | (|jac_eig_idx_i) | jobq_abort_i |
      ms_perr_valid_i | rot_valid_i | (|rot_tag_i) | (|rot_r0_i) | (|rot_r1_i) | (|rot_acc0_i) |
      (|rot_acc1_i) | cor_valid_i | (|cor_tag_i) | (|cor_x_i) | (|cor_y_i) | (|cor_z_i) |
      (|ms_v_rd_data_i) | jac_ctx_ready_i;
  /* verilator lint_on UNUSEDSIGNAL */

  reg esp_full_q;
  reg [EJ_CTX_W-1:0] esp_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esp_full_q <= 1'b0;
      esp_ctx_q  <= {EJ_CTX_W{1'b0}};
    end else if (!esp_full_q && mdl_ctx_valid_i) begin
      esp_full_q <= 1'b1;
      esp_ctx_q  <= mdl_ctx_i;
    end else if (esp_full_q && spec_ctx_ready_i) begin
      esp_full_q <= 1'b0;
    end
  end

  assign esp_ctx_ready_o = !esp_full_q;
  assign esp_ctx_valid_o = esp_full_q;
  assign esp_ctx_o = esp_ctx_q;
  assign esp_own_o = esp_full_q;

  assign esp_jac_valid_o = 1'b0;
  assign esp_jac_ctx_o = {(EJ_CTX_W) {1'b0}};
  assign esp_jac_ready_o = 1'b0;
  assign esp_rot_valid_o = 1'b0;
  assign esp_rot_op_o = {(EJ_ROT_OP_W) {1'b0}};
  assign esp_rot_tag_o = {(EJ_ROT_TAG_W) {1'b0}};
  assign esp_rot_shift_o = {(EJ_ROT_SHIFT_W) {1'b0}};
  assign esp_rot_vsat_o = 1'b0;
  assign esp_rot_a0_o = {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
  assign esp_rot_a1_o = {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
  assign esp_rot_b0_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
  assign esp_rot_b1_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
  assign esp_rot_b2_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
  assign esp_rot_b3_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
  assign esp_cor_valid_o = 1'b0;
  assign esp_cor_op_o = {(EJ_COR_OP_W) {1'b0}};
  assign esp_cor_tag_o = {(EJ_COR_TAG_W) {1'b0}};
  assign esp_cor_gain_o = 1'b0;
  assign esp_cor_x_o = {(EJ_COR_W) {1'b0}};
  assign esp_cor_y_o = {(EJ_COR_W) {1'b0}};
  assign esp_cor_z_o = {(EJ_ANG_W) {1'b0}};
  assign esp_ms_v_rd_en_o = 1'b0;
  assign esp_ms_v_rd_line_o = {(EJ_IDX_W) {1'b0}};
  assign esp_ms_v_rd_half_o = 1'b0;
  assign esp_ms_v_rd_keep_o = {(EJ_BANKS) {1'b0}};
  assign esp_ms_rd_phase_o = {(EJ_MS_PHASE_W) {1'b0}};
  assign esp_ms_a_wr_en_o = 1'b0;
  assign esp_ms_a_wr_col_o = 1'b0;
  assign esp_ms_a_wr_line_o = {(EJ_IDX_W) {1'b0}};
  assign esp_ms_a_wr_half_o = 1'b0;
  assign esp_ms_a_wr_mask_o = {(EJ_BANKS) {1'b0}};
  assign esp_ms_a_wr_data_o = {(EJ_BANKS * EJ_A_W) {1'b0}};
  assign esp_ms_v_wr_en_o = 1'b0;
  assign esp_ms_v_wr_line_o = {(EJ_IDX_W) {1'b0}};
  assign esp_ms_v_wr_half_o = 1'b0;
  assign esp_ms_v_wr_mask_o = {(EJ_BANKS) {1'b0}};
  assign esp_ms_v_wr_data_o = {(EJ_BANKS * EJ_V_W) {1'b0}};

endmodule
