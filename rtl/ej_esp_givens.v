module ej_esp_givens (
    clk,
    rst_n,
    giv_start_i,
    giv_x_i,
    giv_y_i,
    giv_done_o,
    giv_identity_o,
    giv_turn_o,
    giv_omc_o,
    giv_sin_o,
    giv_cor_valid_o,
    giv_cor_op_o,
    giv_cor_tag_o,
    giv_cor_gain_o,
    giv_cor_x_o,
    giv_cor_y_o,
    giv_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i
);

  `include "ej_defs.vh"

  localparam TURN_W = 2;
  localparam [TURN_W-1:0] TURN_NONE = 2'd0;
  localparam [TURN_W-1:0] TURN_PLUS = 2'd1;
  localparam [TURN_W-1:0] TURN_MINUS = 2'd2;

  localparam [EJ_COR_TAG_W-1:0] TAG_VECTOR = 8'h21;
  localparam [EJ_COR_TAG_W-1:0] TAG_ROTATE = 8'h22;

  localparam THETA_W = EJ_ANG_W + 1;
  localparam signed [THETA_W-1:0] EIGHTH_TURN = 1 <<< (EJ_ANG_W - 3);
  localparam signed [THETA_W-1:0] QUARTER_TURN = 1 <<< (EJ_ANG_W - 2);

  localparam OMC_SUM_W = EJ_COR_W + 2;
  localparam signed [EJ_COR_W:0] SIN_MAX = (1 <<< (EJ_SIN_W - 1)) - 1;
  localparam signed [EJ_COR_W:0] SIN_MIN = -(1 <<< (EJ_SIN_W - 1));
  localparam signed [OMC_SUM_W-1:0] OMC_MAX = (1 <<< EJ_OMC_W) - 1;
  localparam signed [OMC_SUM_W-1:0] OMC_ONE = 1 <<< (EJ_COR_W - 2);

  input wire clk;
  input wire rst_n;
  input wire giv_start_i;
  input wire [EJ_A_W-1:0] giv_x_i;
  input wire [EJ_A_W-1:0] giv_y_i;
  output reg giv_done_o;
  output reg giv_identity_o;
  output reg [TURN_W-1:0] giv_turn_o;
  output reg [EJ_OMC_W-1:0] giv_omc_o;
  output reg [EJ_SIN_W-1:0] giv_sin_o;
  output reg giv_cor_valid_o;
  output reg [EJ_COR_OP_W-1:0] giv_cor_op_o;
  output reg [EJ_COR_TAG_W-1:0] giv_cor_tag_o;
  output wire giv_cor_gain_o;
  output reg [EJ_COR_W-1:0] giv_cor_x_o;
  output reg [EJ_COR_W-1:0] giv_cor_y_o;
  output reg [EJ_ANG_W-1:0] giv_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;

  assign giv_cor_gain_o = 1'b0;

  reg  giv_wait_vec_q;
  reg  giv_wait_rot_q;
  wire giv_skip;
  wire giv_vec_result;
  wire giv_rot_result;

  assign giv_skip = (giv_y_i == {EJ_A_W{1'b0}});
  assign giv_vec_result = giv_wait_vec_q && cor_valid_i && (cor_tag_i == TAG_VECTOR);
  assign giv_rot_result = giv_wait_rot_q && cor_valid_i && (cor_tag_i == TAG_ROTATE);

  // theta = -alpha, split into a quarter turn and a remainder within an eighth
  wire signed [THETA_W-1:0] giv_alpha;
  wire signed [THETA_W-1:0] giv_theta;
  reg signed [THETA_W-1:0] giv_rho;
  reg [TURN_W-1:0] giv_turn_d;

  wire giv_unused = giv_rho[THETA_W-1];

  assign giv_alpha = {cor_z_i[EJ_ANG_W-1], cor_z_i};
  assign giv_theta = -giv_alpha;

  always @(*) begin
    if (giv_theta > EIGHTH_TURN) begin
      giv_turn_d = TURN_PLUS;
      giv_rho = giv_theta - QUARTER_TURN;
    end else if (giv_theta < -EIGHTH_TURN) begin
      giv_turn_d = TURN_MINUS;
      giv_rho = giv_theta + QUARTER_TURN;
    end else begin
      giv_turn_d = TURN_NONE;
      giv_rho = giv_theta;
    end
  end

  // cordic requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      giv_cor_valid_o <= 1'b0;
      giv_cor_op_o <= EJ_COR_OP_ROTATE;
      giv_cor_tag_o <= {EJ_COR_TAG_W{1'b0}};
      giv_cor_x_o <= {EJ_COR_W{1'b0}};
      giv_cor_y_o <= {EJ_COR_W{1'b0}};
      giv_cor_z_o <= {EJ_ANG_W{1'b0}};
    end else if (giv_start_i && !giv_skip) begin
      giv_cor_valid_o <= 1'b1;
      giv_cor_op_o <= EJ_COR_OP_VECTOR;
      giv_cor_tag_o <= TAG_VECTOR;
      giv_cor_x_o <= giv_x_i;
      giv_cor_y_o <= giv_y_i;
      giv_cor_z_o <= {EJ_ANG_W{1'b0}};
    end else if (giv_vec_result) begin
      giv_cor_valid_o <= 1'b1;
      giv_cor_op_o <= EJ_COR_OP_ROTATE;
      giv_cor_tag_o <= TAG_ROTATE;
      giv_cor_x_o <= {EJ_COR_W{1'b0}};
      giv_cor_y_o <= {EJ_COR_W{1'b0}};
      giv_cor_z_o <= giv_rho[EJ_ANG_W-1:0];
    end else begin
      giv_cor_valid_o <= 1'b0;
      giv_cor_op_o <= EJ_COR_OP_ROTATE;
      giv_cor_tag_o <= {EJ_COR_TAG_W{1'b0}};
      giv_cor_x_o <= {EJ_COR_W{1'b0}};
      giv_cor_y_o <= {EJ_COR_W{1'b0}};
      giv_cor_z_o <= {EJ_ANG_W{1'b0}};
    end
  end

  // coefficient rounding, as for a jacobi rotation
  wire signed [EJ_COR_W-1:0] giv_cos;
  wire signed [EJ_COR_W-1:0] giv_sin;
  wire signed [EJ_COR_W:0] giv_sin_sum;
  wire signed [EJ_COR_W:0] giv_sin_round;
  wire signed [OMC_SUM_W-1:0] giv_omc_diff;
  wire signed [OMC_SUM_W-1:0] giv_omc_sum;
  wire signed [OMC_SUM_W-1:0] giv_omc_round;
  reg [EJ_SIN_W-1:0] giv_sin_code;
  reg [EJ_OMC_W-1:0] giv_omc_code;

  assign giv_cos = cor_x_i;
  assign giv_sin = cor_y_i;
  assign giv_sin_sum = {giv_sin[EJ_COR_W-1], giv_sin} + 16 - {{EJ_COR_W{1'b0}}, giv_sin[EJ_COR_W-1]};
  assign giv_sin_round = giv_sin_sum >>> 5;
  assign giv_omc_diff = OMC_ONE - {{2{giv_cos[EJ_COR_W-1]}}, giv_cos};
  assign giv_omc_sum = giv_omc_diff + 4 - {{(OMC_SUM_W - 1) {1'b0}}, giv_omc_diff[OMC_SUM_W-1]};
  assign giv_omc_round = giv_omc_sum >>> 3;

  always @(*) begin
    if (giv_sin_round > SIN_MAX) begin
      giv_sin_code = {1'b0, {(EJ_SIN_W - 1) {1'b1}}};
    end else if (giv_sin_round < SIN_MIN) begin
      giv_sin_code = {1'b1, {(EJ_SIN_W - 1) {1'b0}}};
    end else begin
      giv_sin_code = giv_sin_round[EJ_SIN_W-1:0];
    end
    if (giv_omc_round[OMC_SUM_W-1]) begin
      giv_omc_code = {EJ_OMC_W{1'b0}};
    end else if (giv_omc_round > OMC_MAX) begin
      giv_omc_code = {EJ_OMC_W{1'b1}};
    end else begin
      giv_omc_code = giv_omc_round[EJ_OMC_W-1:0];
    end
  end

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      giv_wait_vec_q <= 1'b0;
      giv_wait_rot_q <= 1'b0;
      giv_done_o <= 1'b0;
      giv_identity_o <= 1'b1;
      giv_turn_o <= TURN_NONE;
      giv_omc_o <= {EJ_OMC_W{1'b0}};
      giv_sin_o <= {EJ_SIN_W{1'b0}};
    end else begin
      giv_done_o <= 1'b0;
      if (giv_start_i) begin
        giv_wait_vec_q <= !giv_skip;
        giv_done_o <= giv_skip;
        giv_identity_o <= giv_skip;
        giv_turn_o <= TURN_NONE;
        giv_omc_o <= {EJ_OMC_W{1'b0}};
        giv_sin_o <= {EJ_SIN_W{1'b0}};
      end else if (giv_vec_result) begin
        giv_wait_vec_q <= 1'b0;
        giv_wait_rot_q <= 1'b1;
        giv_turn_o <= giv_turn_d;
      end else if (giv_rot_result) begin
        giv_wait_rot_q <= 1'b0;
        giv_done_o <= 1'b1;
        giv_omc_o <= giv_omc_code;
        giv_sin_o <= giv_sin_code;
      end
    end
  end

endmodule
