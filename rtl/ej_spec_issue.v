module ej_spec_issue (
    clk,
    rst_n,
    issue_own_i,
    issue_steer_i,
    issue_recip_i,
    issue_peak_i,
    scan_cor_z_i,
    scan_cor_tag_i,
    scan_rot_valid_i,
    scan_rot_tag_i,
    scan_rot_a0_i,
    scan_rot_a1_i,
    scan_rot_b0_i,
    scan_rot_b1_i,
    scan_rot_b2_i,
    scan_rot_b3_i,
    peak_cor_x_i,
    peak_cor_y_i,
    peak_cor_tag_i,
    peak_rot_tag_i,
    peak_rot_shift_i,
    peak_rot_a0_i,
    peak_rot_b0_i,
    pair_cor_valid_i,
    pair_cor_z_i,
    pair_cor_tag_i,
    pair_rot_valid_i,
    pair_rot_op_i,
    pair_rot_tag_i,
    pair_rot_a0_i,
    pair_rot_a1_i,
    pair_rot_b0_i,
    pair_rot_b1_i,
    pair_rot_b2_i,
    pair_rot_b3_i,
    cor_valid_i,
    rot_valid_i,
    issue_cor_valid_o,
    issue_cor_op_o,
    issue_cor_tag_o,
    issue_cor_gain_o,
    issue_cor_x_o,
    issue_cor_y_o,
    issue_cor_z_o,
    issue_rot_valid_o,
    issue_rot_op_o,
    issue_rot_tag_o,
    issue_rot_shift_o,
    issue_rot_a0_o,
    issue_rot_a1_o,
    issue_rot_b0_o,
    issue_rot_b1_o,
    issue_rot_b2_o,
    issue_rot_b3_o,
    issue_busy_o
);

  `include "ej_defs.vh"
  `include "ej_spec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire issue_own_i;
  input wire issue_steer_i;
  input wire issue_recip_i;
  input wire issue_peak_i;
  input wire [EJ_ANG_W-1:0] scan_cor_z_i;
  input wire [EJ_COR_TAG_W-1:0] scan_cor_tag_i;
  input wire scan_rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] scan_rot_tag_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] scan_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] scan_rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] scan_rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] scan_rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] scan_rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] scan_rot_b3_i;
  input wire [EJ_COR_W-1:0] peak_cor_x_i;
  input wire [EJ_COR_W-1:0] peak_cor_y_i;
  input wire [EJ_COR_TAG_W-1:0] peak_cor_tag_i;
  input wire [EJ_ROT_TAG_W-1:0] peak_rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] peak_rot_shift_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] peak_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] peak_rot_b0_i;
  input wire pair_cor_valid_i;
  input wire [EJ_ANG_W-1:0] pair_cor_z_i;
  input wire [EJ_COR_TAG_W-1:0] pair_cor_tag_i;
  input wire pair_rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] pair_rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] pair_rot_tag_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] pair_rot_a0_i;
  input wire [EJ_LANES*EJ_LANE_A_W-1:0] pair_rot_a1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] pair_rot_b0_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] pair_rot_b1_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] pair_rot_b2_i;
  input wire [EJ_LANES*EJ_LANE_B_W-1:0] pair_rot_b3_i;
  input wire cor_valid_i;
  input wire rot_valid_i;
  output wire issue_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] issue_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] issue_cor_tag_o;
  output wire issue_cor_gain_o;
  output wire [EJ_COR_W-1:0] issue_cor_x_o;
  output wire [EJ_COR_W-1:0] issue_cor_y_o;
  output wire [EJ_ANG_W-1:0] issue_cor_z_o;
  output wire issue_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] issue_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] issue_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] issue_rot_shift_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] issue_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] issue_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] issue_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] issue_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] issue_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] issue_rot_b3_o;
  output wire issue_busy_o;

  // cordic requests
  reg spec_cor_valid_q;
  reg [EJ_COR_OP_W-1:0] spec_cor_op_q;
  reg [EJ_COR_TAG_W-1:0] spec_cor_tag_q;
  reg spec_cor_gain_q;
  reg [EJ_COR_W-1:0] spec_cor_x_q;
  reg [EJ_COR_W-1:0] spec_cor_y_q;
  reg [EJ_ANG_W-1:0] spec_cor_z_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_cor_valid_q <= 1'b0;
      spec_cor_op_q <= EJ_COR_OP_RECIP;
      spec_cor_gain_q <= 1'b0;
      spec_cor_tag_q <= {EJ_COR_TAG_W{1'b0}};
    end else begin
      spec_cor_valid_q <= issue_steer_i || issue_recip_i || pair_cor_valid_i;
      spec_cor_op_q <= (issue_steer_i || pair_cor_valid_i) ? EJ_COR_OP_ROTATE : EJ_COR_OP_RECIP;
      spec_cor_gain_q <= issue_steer_i;
      if (issue_steer_i) begin
        spec_cor_tag_q <= scan_cor_tag_i;
      end else if (pair_cor_valid_i) begin
        spec_cor_tag_q <= pair_cor_tag_i;
      end else if (issue_recip_i) begin
        spec_cor_tag_q <= peak_cor_tag_i;
      end else begin
        spec_cor_tag_q <= {EJ_COR_TAG_W{1'b0}};
      end
    end
  end

  // operands are rewritten every cycle and reach the cordic only while spec owns it
  always @(posedge clk) begin
    spec_cor_x_q <= {EJ_COR_W{1'b0}};
    spec_cor_y_q <= {EJ_COR_W{1'b0}};
    spec_cor_z_q <= {EJ_ANG_W{1'b0}};
    if (issue_steer_i) begin
      spec_cor_z_q <= scan_cor_z_i;
    end else if (pair_cor_valid_i) begin
      spec_cor_z_q <= pair_cor_z_i;
    end else if (issue_recip_i) begin
      spec_cor_x_q <= peak_cor_x_i;
      spec_cor_y_q <= peak_cor_y_i;
    end
  end

  // lane requests
  reg spec_req_valid_q;
  reg [EJ_ROT_OP_W-1:0] spec_req_op_q;
  reg [EJ_ROT_TAG_W-1:0] spec_req_tag_q;
  reg [EJ_ROT_SHIFT_W-1:0] spec_req_shift_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_req_a0_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_req_a1_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_req_b0_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_req_b1_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_req_b2_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_req_b3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_req_valid_q <= 1'b0;
      spec_req_op_q <= EJ_ROT_OP_DOT;
      spec_req_tag_q <= {EJ_ROT_TAG_W{1'b0}};
    end else begin
      spec_req_valid_q <= scan_rot_valid_i || issue_peak_i || pair_rot_valid_i;
      if (issue_peak_i) begin
        spec_req_op_q  <= EJ_ROT_OP_CMUL;
        spec_req_tag_q <= peak_rot_tag_i;
      end else if (pair_rot_valid_i) begin
        spec_req_op_q  <= pair_rot_op_i;
        spec_req_tag_q <= pair_rot_tag_i;
      end else begin
        spec_req_op_q  <= EJ_ROT_OP_DOT;
        spec_req_tag_q <= scan_rot_tag_i;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_peak_i) begin
      spec_req_shift_q <= peak_rot_shift_i;
      spec_req_a0_q <= peak_rot_a0_i;
      spec_req_a1_q <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
      spec_req_b0_q <= peak_rot_b0_i;
      spec_req_b1_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
      spec_req_b2_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
      spec_req_b3_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    end else if (pair_rot_valid_i) begin
      spec_req_shift_q <= {EJ_ROT_SHIFT_W{1'b0}};
      spec_req_a0_q <= pair_rot_a0_i;
      spec_req_a1_q <= pair_rot_a1_i;
      spec_req_b0_q <= pair_rot_b0_i;
      spec_req_b1_q <= pair_rot_b1_i;
      spec_req_b2_q <= pair_rot_b2_i;
      spec_req_b3_q <= pair_rot_b3_i;
    end else begin
      spec_req_shift_q <= {EJ_ROT_SHIFT_W{1'b0}};
      spec_req_a0_q <= scan_rot_a0_i;
      spec_req_a1_q <= scan_rot_a1_i;
      spec_req_b0_q <= scan_rot_b0_i;
      spec_req_b1_q <= scan_rot_b1_i;
      spec_req_b2_q <= scan_rot_b2_i;
      spec_req_b3_q <= scan_rot_b3_i;
    end
  end

  // outstanding results
  reg [SPEC_PEND_W-1:0] spec_cor_pend_q;
  reg [SPEC_PEND_W-1:0] spec_rot_pend_q;
  wire spec_cor_back;
  wire spec_rot_back;
  wire spec_busy;

  assign spec_cor_back = cor_valid_i && issue_own_i;
  assign spec_rot_back = rot_valid_i && issue_own_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_cor_pend_q <= {SPEC_PEND_W{1'b0}};
      spec_rot_pend_q <= {SPEC_PEND_W{1'b0}};
    end else begin
      spec_cor_pend_q <= spec_cor_pend_q + {{(SPEC_PEND_W - 1) {1'b0}}, spec_cor_valid_q} -
          {{(SPEC_PEND_W - 1) {1'b0}}, spec_cor_back};
      spec_rot_pend_q <= spec_rot_pend_q + {{(SPEC_PEND_W - 1) {1'b0}}, spec_req_valid_q} -
          {{(SPEC_PEND_W - 1) {1'b0}}, spec_rot_back};
    end
  end

  assign spec_busy = (spec_cor_pend_q != {SPEC_PEND_W{1'b0}}) ||
      (spec_rot_pend_q != {SPEC_PEND_W{1'b0}}) || spec_cor_valid_q || spec_req_valid_q ||
      scan_rot_valid_i || pair_rot_valid_i;

  assign issue_cor_valid_o = spec_cor_valid_q;
  assign issue_cor_op_o = spec_cor_op_q;
  assign issue_cor_tag_o = spec_cor_tag_q;
  assign issue_cor_gain_o = spec_cor_gain_q;
  assign issue_cor_x_o = spec_cor_x_q;
  assign issue_cor_y_o = spec_cor_y_q;
  assign issue_cor_z_o = spec_cor_z_q;
  assign issue_rot_valid_o = spec_req_valid_q;
  assign issue_rot_op_o = spec_req_op_q;
  assign issue_rot_tag_o = spec_req_tag_q;
  assign issue_rot_shift_o = spec_req_shift_q;
  assign issue_rot_a0_o = spec_req_a0_q;
  assign issue_rot_a1_o = spec_req_a1_q;
  assign issue_rot_b0_o = spec_req_b0_q;
  assign issue_rot_b1_o = spec_req_b1_q;
  assign issue_rot_b2_o = spec_req_b2_q;
  assign issue_rot_b3_o = spec_req_b3_q;
  assign issue_busy_o = spec_busy;

endmodule
