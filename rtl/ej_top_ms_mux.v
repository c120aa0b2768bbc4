module ej_top_ms_mux (
    own_i,
    cov_ms_a_wr_inject_i,
    cov_ms_v_wr_inject_i,
    cov_ms_a_wr_en_i,
    cov_ms_a_wr_col_i,
    cov_ms_a_wr_line_i,
    cov_ms_a_wr_half_i,
    cov_ms_a_wr_mask_i,
    cov_ms_a_wr_data_i,
    cov_ms_v_wr_en_i,
    cov_ms_v_wr_col_i,
    cov_ms_v_wr_line_i,
    cov_ms_v_wr_half_i,
    cov_ms_v_wr_mask_i,
    cov_ms_v_wr_data_i,
    jac_ms_a_rd_keep_i,
    jac_ms_a_rd_off_i,
    jac_ms_v_rd_keep_i,
    jac_ms_a_rd_en_i,
    jac_ms_a_rd_line_i,
    jac_ms_a_rd_half_i,
    jac_ms_a_wr_en_i,
    jac_ms_a_wr_line_i,
    jac_ms_a_wr_half_i,
    jac_ms_a_wr_mask_i,
    jac_ms_a_wr_data_i,
    jac_ms_v_rd_en_i,
    jac_ms_v_rd_line_i,
    jac_ms_v_rd_half_i,
    jac_ms_v_wr_en_i,
    jac_ms_v_wr_line_i,
    jac_ms_v_wr_half_i,
    jac_ms_v_wr_mask_i,
    jac_ms_v_wr_data_i,
    spec_ms_v_rd_keep_i,
    spec_ms_v_rd_en_i,
    spec_ms_v_rd_col_i,
    spec_ms_v_rd_line_i,
    spec_ms_v_rd_half_i,
    esp_ms_v_rd_en_i,
    esp_ms_v_rd_line_i,
    esp_ms_v_rd_half_i,
    esp_ms_v_rd_keep_i,
    esp_ms_rd_phase_i,
    esp_ms_a_wr_en_i,
    esp_ms_a_wr_col_i,
    esp_ms_a_wr_line_i,
    esp_ms_a_wr_half_i,
    esp_ms_a_wr_mask_i,
    esp_ms_a_wr_data_i,
    esp_ms_v_wr_en_i,
    esp_ms_v_wr_line_i,
    esp_ms_v_wr_half_i,
    esp_ms_v_wr_mask_i,
    esp_ms_v_wr_data_i,
    ms_a_rd_keep_o,
    ms_a_rd_off_o,
    ms_v_rd_keep_o,
    ms_v_rd_phase_o,
    ms_a_wr_inject_o,
    ms_v_wr_inject_o,
    ms_a_rd_en_o,
    ms_a_rd_col_o,
    ms_a_rd_line_o,
    ms_a_rd_half_o,
    ms_a_wr_en_o,
    ms_a_wr_col_o,
    ms_a_wr_line_o,
    ms_a_wr_half_o,
    ms_a_wr_mask_o,
    ms_a_wr_data_o,
    ms_v_rd_en_o,
    ms_v_rd_col_o,
    ms_v_rd_line_o,
    ms_v_rd_half_o,
    ms_v_wr_en_o,
    ms_v_wr_col_o,
    ms_v_wr_line_o,
    ms_v_wr_half_o,
    ms_v_wr_mask_o,
    ms_v_wr_data_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire [EJ_OWN_W-1:0] own_i;
  input wire cov_ms_a_wr_inject_i;
  input wire cov_ms_v_wr_inject_i;
  input wire cov_ms_a_wr_en_i;
  input wire cov_ms_a_wr_col_i;
  input wire [EJ_IDX_W-1:0] cov_ms_a_wr_line_i;
  input wire cov_ms_a_wr_half_i;
  input wire [EJ_BANKS-1:0] cov_ms_a_wr_mask_i;
  input wire [EJ_BANKS*EJ_A_W-1:0] cov_ms_a_wr_data_i;
  input wire cov_ms_v_wr_en_i;
  input wire cov_ms_v_wr_col_i;
  input wire [EJ_IDX_W-1:0] cov_ms_v_wr_line_i;
  input wire cov_ms_v_wr_half_i;
  input wire [EJ_BANKS-1:0] cov_ms_v_wr_mask_i;
  input wire [EJ_BANKS*EJ_V_W-1:0] cov_ms_v_wr_data_i;
  input wire [EJ_BANKS-1:0] jac_ms_a_rd_keep_i;
  input wire jac_ms_a_rd_off_i;
  input wire [EJ_BANKS-1:0] jac_ms_v_rd_keep_i;
  input wire jac_ms_a_rd_en_i;
  input wire [EJ_IDX_W-1:0] jac_ms_a_rd_line_i;
  input wire jac_ms_a_rd_half_i;
  input wire jac_ms_a_wr_en_i;
  input wire [EJ_IDX_W-1:0] jac_ms_a_wr_line_i;
  input wire jac_ms_a_wr_half_i;
  input wire [EJ_BANKS-1:0] jac_ms_a_wr_mask_i;
  input wire [EJ_BANKS*EJ_A_W-1:0] jac_ms_a_wr_data_i;
  input wire jac_ms_v_rd_en_i;
  input wire [EJ_IDX_W-1:0] jac_ms_v_rd_line_i;
  input wire jac_ms_v_rd_half_i;
  input wire jac_ms_v_wr_en_i;
  input wire [EJ_IDX_W-1:0] jac_ms_v_wr_line_i;
  input wire jac_ms_v_wr_half_i;
  input wire [EJ_BANKS-1:0] jac_ms_v_wr_mask_i;
  input wire [EJ_BANKS*EJ_V_W-1:0] jac_ms_v_wr_data_i;
  input wire [EJ_BANKS-1:0] spec_ms_v_rd_keep_i;
  input wire spec_ms_v_rd_en_i;
  input wire spec_ms_v_rd_col_i;
  input wire [EJ_IDX_W-1:0] spec_ms_v_rd_line_i;
  input wire spec_ms_v_rd_half_i;
  input wire esp_ms_v_rd_en_i;
  input wire [EJ_IDX_W-1:0] esp_ms_v_rd_line_i;
  input wire esp_ms_v_rd_half_i;
  input wire [EJ_BANKS-1:0] esp_ms_v_rd_keep_i;
  input wire [EJ_MS_PHASE_W-1:0] esp_ms_rd_phase_i;
  input wire esp_ms_a_wr_en_i;
  input wire esp_ms_a_wr_col_i;
  input wire [EJ_IDX_W-1:0] esp_ms_a_wr_line_i;
  input wire esp_ms_a_wr_half_i;
  input wire [EJ_BANKS-1:0] esp_ms_a_wr_mask_i;
  input wire [EJ_BANKS*EJ_A_W-1:0] esp_ms_a_wr_data_i;
  input wire esp_ms_v_wr_en_i;
  input wire [EJ_IDX_W-1:0] esp_ms_v_wr_line_i;
  input wire esp_ms_v_wr_half_i;
  input wire [EJ_BANKS-1:0] esp_ms_v_wr_mask_i;
  input wire [EJ_BANKS*EJ_V_W-1:0] esp_ms_v_wr_data_i;
  output wire [EJ_BANKS-1:0] ms_a_rd_keep_o;
  output wire ms_a_rd_off_o;
  output wire [EJ_BANKS-1:0] ms_v_rd_keep_o;
  output wire [EJ_MS_PHASE_W-1:0] ms_v_rd_phase_o;
  output wire ms_a_wr_inject_o;
  output wire ms_v_wr_inject_o;
  output wire ms_a_rd_en_o;
  output wire ms_a_rd_col_o;
  output wire [EJ_IDX_W-1:0] ms_a_rd_line_o;
  output wire ms_a_rd_half_o;
  output wire ms_a_wr_en_o;
  output wire ms_a_wr_col_o;
  output wire [EJ_IDX_W-1:0] ms_a_wr_line_o;
  output wire ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] ms_a_wr_data_o;
  output wire ms_v_rd_en_o;
  output wire ms_v_rd_col_o;
  output wire [EJ_IDX_W-1:0] ms_v_rd_line_o;
  output wire ms_v_rd_half_o;
  output wire ms_v_wr_en_o;
  output wire ms_v_wr_col_o;
  output wire [EJ_IDX_W-1:0] ms_v_wr_line_o;
  output wire ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] ms_v_wr_data_o;

  assign ms_a_rd_keep_o = {EJ_BANKS{own_i[EJ_OWN_JAC]}} & jac_ms_a_rd_keep_i;
  assign ms_a_rd_off_o = own_i[EJ_OWN_JAC] & jac_ms_a_rd_off_i;
  assign ms_v_rd_keep_o =
      ({EJ_BANKS{own_i[EJ_OWN_JAC]}} & jac_ms_v_rd_keep_i) |
      ({EJ_BANKS{own_i[EJ_OWN_SPEC]}} & spec_ms_v_rd_keep_i) |
      ({EJ_BANKS{own_i[EJ_OWN_ESP]}} & esp_ms_v_rd_keep_i);
  assign ms_v_rd_phase_o = {EJ_MS_PHASE_W{own_i[EJ_OWN_ESP]}} & esp_ms_rd_phase_i;
  assign ms_a_wr_inject_o = own_i[EJ_OWN_COV] & cov_ms_a_wr_inject_i;
  assign ms_v_wr_inject_o = own_i[EJ_OWN_COV] & cov_ms_v_wr_inject_i;
  assign ms_a_rd_en_o = (own_i[EJ_OWN_JAC] & jac_ms_a_rd_en_i);
  assign ms_a_rd_col_o = 1'b0;
  assign ms_a_rd_line_o = ({EJ_IDX_W{own_i[EJ_OWN_JAC]}} & jac_ms_a_rd_line_i);
  assign ms_a_rd_half_o = (own_i[EJ_OWN_JAC] & jac_ms_a_rd_half_i);
  assign ms_a_wr_en_o =
      (own_i[EJ_OWN_COV] & cov_ms_a_wr_en_i) |
      (own_i[EJ_OWN_JAC] & jac_ms_a_wr_en_i) |
      (own_i[EJ_OWN_ESP] & esp_ms_a_wr_en_i);
  assign ms_a_wr_col_o = (own_i[EJ_OWN_COV] & cov_ms_a_wr_col_i) | (own_i[EJ_OWN_ESP] & esp_ms_a_wr_col_i);
  assign ms_a_wr_line_o =
      ({EJ_IDX_W{own_i[EJ_OWN_COV]}} & cov_ms_a_wr_line_i) |
      ({EJ_IDX_W{own_i[EJ_OWN_JAC]}} & jac_ms_a_wr_line_i) |
      ({EJ_IDX_W{own_i[EJ_OWN_ESP]}} & esp_ms_a_wr_line_i);
  assign ms_a_wr_half_o =
      (own_i[EJ_OWN_COV] & cov_ms_a_wr_half_i) |
      (own_i[EJ_OWN_JAC] & jac_ms_a_wr_half_i) |
      (own_i[EJ_OWN_ESP] & esp_ms_a_wr_half_i);
  assign ms_a_wr_mask_o =
      ({EJ_BANKS{own_i[EJ_OWN_COV]}} & cov_ms_a_wr_mask_i) |
      ({EJ_BANKS{own_i[EJ_OWN_JAC]}} & jac_ms_a_wr_mask_i) |
      ({EJ_BANKS{own_i[EJ_OWN_ESP]}} & esp_ms_a_wr_mask_i);
  assign ms_a_wr_data_o =
      ({EJ_BANKS*EJ_A_W{own_i[EJ_OWN_COV]}} & cov_ms_a_wr_data_i) |
      ({EJ_BANKS*EJ_A_W{own_i[EJ_OWN_JAC]}} & jac_ms_a_wr_data_i) |
      ({EJ_BANKS*EJ_A_W{own_i[EJ_OWN_ESP]}} & esp_ms_a_wr_data_i);
  assign ms_v_rd_en_o =
      (own_i[EJ_OWN_JAC] & jac_ms_v_rd_en_i) |
      (own_i[EJ_OWN_SPEC] & spec_ms_v_rd_en_i) |
      (own_i[EJ_OWN_ESP] & esp_ms_v_rd_en_i);
  assign ms_v_rd_col_o = own_i[EJ_OWN_SPEC] & spec_ms_v_rd_col_i;
  assign ms_v_rd_line_o =
      ({EJ_IDX_W{own_i[EJ_OWN_JAC]}} & jac_ms_v_rd_line_i) |
      ({EJ_IDX_W{own_i[EJ_OWN_SPEC]}} & spec_ms_v_rd_line_i) |
      ({EJ_IDX_W{own_i[EJ_OWN_ESP]}} & esp_ms_v_rd_line_i);
  assign ms_v_rd_half_o =
      (own_i[EJ_OWN_JAC] & jac_ms_v_rd_half_i) |
      (own_i[EJ_OWN_SPEC] & spec_ms_v_rd_half_i) |
      (own_i[EJ_OWN_ESP] & esp_ms_v_rd_half_i);
  assign ms_v_wr_en_o =
      (own_i[EJ_OWN_COV] & cov_ms_v_wr_en_i) |
      (own_i[EJ_OWN_JAC] & jac_ms_v_wr_en_i) |
      (own_i[EJ_OWN_ESP] & esp_ms_v_wr_en_i);
  assign ms_v_wr_col_o = own_i[EJ_OWN_COV] & cov_ms_v_wr_col_i;
  assign ms_v_wr_line_o =
      ({EJ_IDX_W{own_i[EJ_OWN_COV]}} & cov_ms_v_wr_line_i) |
      ({EJ_IDX_W{own_i[EJ_OWN_JAC]}} & jac_ms_v_wr_line_i) |
      ({EJ_IDX_W{own_i[EJ_OWN_ESP]}} & esp_ms_v_wr_line_i);
  assign ms_v_wr_half_o =
      (own_i[EJ_OWN_COV] & cov_ms_v_wr_half_i) |
      (own_i[EJ_OWN_JAC] & jac_ms_v_wr_half_i) |
      (own_i[EJ_OWN_ESP] & esp_ms_v_wr_half_i);
  assign ms_v_wr_mask_o =
      ({EJ_BANKS{own_i[EJ_OWN_COV]}} & cov_ms_v_wr_mask_i) |
      ({EJ_BANKS{own_i[EJ_OWN_JAC]}} & jac_ms_v_wr_mask_i) |
      ({EJ_BANKS{own_i[EJ_OWN_ESP]}} & esp_ms_v_wr_mask_i);
  assign ms_v_wr_data_o =
      ({EJ_BANKS*EJ_V_W{own_i[EJ_OWN_COV]}} & cov_ms_v_wr_data_i) |
      ({EJ_BANKS*EJ_V_W{own_i[EJ_OWN_JAC]}} & jac_ms_v_wr_data_i) |
      ({EJ_BANKS*EJ_V_W{own_i[EJ_OWN_ESP]}} & esp_ms_v_wr_data_i);

endmodule
