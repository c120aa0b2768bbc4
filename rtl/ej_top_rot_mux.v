module ej_top_rot_mux (
    own_i,
    prep_rot_valid_i,
    prep_rot_op_i,
    prep_rot_tag_i,
    prep_rot_shift_i,
    prep_rot_vsat_i,
    prep_rot_a0_i,
    prep_rot_a1_i,
    prep_rot_b0_i,
    prep_rot_b1_i,
    prep_rot_b2_i,
    prep_rot_b3_i,
    cov_rot_valid_i,
    cov_rot_op_i,
    cov_rot_tag_i,
    cov_rot_shift_i,
    cov_rot_vsat_i,
    cov_rot_a0_i,
    cov_rot_a1_i,
    cov_rot_b0_i,
    cov_rot_b1_i,
    cov_rot_b2_i,
    cov_rot_b3_i,
    jac_rot_valid_i,
    jac_rot_op_i,
    jac_rot_tag_i,
    jac_rot_shift_i,
    jac_rot_vsat_i,
    jac_rot_a0_i,
    jac_rot_a1_i,
    jac_rot_b0_i,
    jac_rot_b1_i,
    jac_rot_b2_i,
    jac_rot_b3_i,
    mdl_rot_valid_i,
    mdl_rot_op_i,
    mdl_rot_tag_i,
    mdl_rot_shift_i,
    mdl_rot_vsat_i,
    mdl_rot_a0_i,
    mdl_rot_a1_i,
    mdl_rot_b0_i,
    mdl_rot_b1_i,
    mdl_rot_b2_i,
    mdl_rot_b3_i,
    spec_rot_valid_i,
    spec_rot_op_i,
    spec_rot_tag_i,
    spec_rot_shift_i,
    spec_rot_vsat_i,
    spec_rot_a0_i,
    spec_rot_a1_i,
    spec_rot_b0_i,
    spec_rot_b1_i,
    spec_rot_b2_i,
    spec_rot_b3_i,
    esp_rot_valid_i,
    esp_rot_op_i,
    esp_rot_tag_i,
    esp_rot_shift_i,
    esp_rot_vsat_i,
    esp_rot_a0_i,
    esp_rot_a1_i,
    esp_rot_b0_i,
    esp_rot_b1_i,
    esp_rot_b2_i,
    esp_rot_b3_i,
    rot_req_valid_o,
    rot_req_op_o,
    rot_req_tag_o,
    rot_req_shift_o,
    rot_req_vsat_o,
    rot_req_a0_o,
    rot_req_a1_o,
    rot_req_b0_o,
    rot_req_b1_o,
    rot_req_b2_o,
    rot_req_b3_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire [EJ_OWN_W-1:0] own_i;
  input wire prep_rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] prep_rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] prep_rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] prep_rot_shift_i;
  input wire prep_rot_vsat_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b3_i;
  input wire cov_rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] cov_rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] cov_rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] cov_rot_shift_i;
  input wire cov_rot_vsat_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b3_i;
  input wire jac_rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] jac_rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] jac_rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] jac_rot_shift_i;
  input wire jac_rot_vsat_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b3_i;
  input wire mdl_rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] mdl_rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] mdl_rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] mdl_rot_shift_i;
  input wire mdl_rot_vsat_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b3_i;
  input wire spec_rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] spec_rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] spec_rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] spec_rot_shift_i;
  input wire spec_rot_vsat_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b3_i;
  input wire esp_rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] esp_rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] esp_rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] esp_rot_shift_i;
  input wire esp_rot_vsat_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b3_i;
  output wire rot_req_valid_o;
  output wire [EJ_ROT_OP_W-1:0] rot_req_op_o;
  output wire [EJ_ROT_TAG_W-1:0] rot_req_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] rot_req_shift_o;
  output wire rot_req_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] rot_req_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] rot_req_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b3_o;

  assign rot_req_valid_o =
      (own_i[EJ_OWN_PREP] & prep_rot_valid_i) |
      (own_i[EJ_OWN_COV] & cov_rot_valid_i) |
      (own_i[EJ_OWN_JAC] & jac_rot_valid_i) |
      (own_i[EJ_OWN_MDL] & mdl_rot_valid_i) |
      (own_i[EJ_OWN_SPEC] & spec_rot_valid_i) |
      (own_i[EJ_OWN_ESP] & esp_rot_valid_i);
  assign rot_req_op_o =
      ({EJ_ROT_OP_W{own_i[EJ_OWN_PREP]}} & prep_rot_op_i) |
      ({EJ_ROT_OP_W{own_i[EJ_OWN_COV]}} & cov_rot_op_i) |
      ({EJ_ROT_OP_W{own_i[EJ_OWN_JAC]}} & jac_rot_op_i) |
      ({EJ_ROT_OP_W{own_i[EJ_OWN_MDL]}} & mdl_rot_op_i) |
      ({EJ_ROT_OP_W{own_i[EJ_OWN_SPEC]}} & spec_rot_op_i) |
      ({EJ_ROT_OP_W{own_i[EJ_OWN_ESP]}} & esp_rot_op_i);
  assign rot_req_tag_o =
      ({EJ_ROT_TAG_W{own_i[EJ_OWN_PREP]}} & prep_rot_tag_i) |
      ({EJ_ROT_TAG_W{own_i[EJ_OWN_COV]}} & cov_rot_tag_i) |
      ({EJ_ROT_TAG_W{own_i[EJ_OWN_JAC]}} & jac_rot_tag_i) |
      ({EJ_ROT_TAG_W{own_i[EJ_OWN_MDL]}} & mdl_rot_tag_i) |
      ({EJ_ROT_TAG_W{own_i[EJ_OWN_SPEC]}} & spec_rot_tag_i) |
      ({EJ_ROT_TAG_W{own_i[EJ_OWN_ESP]}} & esp_rot_tag_i);
  assign rot_req_shift_o =
      ({EJ_ROT_SHIFT_W{own_i[EJ_OWN_PREP]}} & prep_rot_shift_i) |
      ({EJ_ROT_SHIFT_W{own_i[EJ_OWN_COV]}} & cov_rot_shift_i) |
      ({EJ_ROT_SHIFT_W{own_i[EJ_OWN_JAC]}} & jac_rot_shift_i) |
      ({EJ_ROT_SHIFT_W{own_i[EJ_OWN_MDL]}} & mdl_rot_shift_i) |
      ({EJ_ROT_SHIFT_W{own_i[EJ_OWN_SPEC]}} & spec_rot_shift_i) |
      ({EJ_ROT_SHIFT_W{own_i[EJ_OWN_ESP]}} & esp_rot_shift_i);
  assign rot_req_vsat_o =
      (own_i[EJ_OWN_PREP] & prep_rot_vsat_i) |
      (own_i[EJ_OWN_COV] & cov_rot_vsat_i) |
      (own_i[EJ_OWN_JAC] & jac_rot_vsat_i) |
      (own_i[EJ_OWN_MDL] & mdl_rot_vsat_i) |
      (own_i[EJ_OWN_SPEC] & spec_rot_vsat_i) |
      (own_i[EJ_OWN_ESP] & esp_rot_vsat_i);
  assign rot_req_a0_o =
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_PREP]}} & prep_rot_a0_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_COV]}} & cov_rot_a0_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_JAC]}} & jac_rot_a0_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_MDL]}} & mdl_rot_a0_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_SPEC]}} & spec_rot_a0_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_ESP]}} & esp_rot_a0_i);
  assign rot_req_a1_o =
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_PREP]}} & prep_rot_a1_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_COV]}} & cov_rot_a1_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_JAC]}} & jac_rot_a1_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_MDL]}} & mdl_rot_a1_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_SPEC]}} & spec_rot_a1_i) |
      ({EJ_LANES*EJ_LANE_A_W{own_i[EJ_OWN_ESP]}} & esp_rot_a1_i);
  assign rot_req_b0_o =
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_PREP]}} & prep_rot_b0_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_COV]}} & cov_rot_b0_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_JAC]}} & jac_rot_b0_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_MDL]}} & mdl_rot_b0_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_SPEC]}} & spec_rot_b0_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_ESP]}} & esp_rot_b0_i);
  assign rot_req_b1_o =
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_PREP]}} & prep_rot_b1_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_COV]}} & cov_rot_b1_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_JAC]}} & jac_rot_b1_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_MDL]}} & mdl_rot_b1_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_SPEC]}} & spec_rot_b1_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_ESP]}} & esp_rot_b1_i);
  assign rot_req_b2_o =
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_PREP]}} & prep_rot_b2_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_COV]}} & cov_rot_b2_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_JAC]}} & jac_rot_b2_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_MDL]}} & mdl_rot_b2_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_SPEC]}} & spec_rot_b2_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_ESP]}} & esp_rot_b2_i);
  assign rot_req_b3_o =
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_PREP]}} & prep_rot_b3_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_COV]}} & cov_rot_b3_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_JAC]}} & jac_rot_b3_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_MDL]}} & mdl_rot_b3_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_SPEC]}} & spec_rot_b3_i) |
      ({EJ_LANES*EJ_LANE_B_W{own_i[EJ_OWN_ESP]}} & esp_rot_b3_i);

endmodule
