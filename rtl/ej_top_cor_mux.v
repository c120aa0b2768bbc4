module ej_top_cor_mux (
    clk,
    rst_n,
    own_i,
    jac_cor_valid_i,
    jac_cor_op_i,
    jac_cor_tag_i,
    jac_cor_gain_i,
    jac_cor_x_i,
    jac_cor_y_i,
    jac_cor_z_i,
    spec_cor_valid_i,
    spec_cor_op_i,
    spec_cor_tag_i,
    spec_cor_gain_i,
    spec_cor_x_i,
    spec_cor_y_i,
    spec_cor_z_i,
    esp_cor_valid_i,
    esp_cor_op_i,
    esp_cor_tag_i,
    esp_cor_gain_i,
    esp_cor_x_i,
    esp_cor_y_i,
    esp_cor_z_i,
    cor_req_valid_o,
    cor_req_op_o,
    cor_req_tag_o,
    cor_req_gain_o,
    cor_req_x_o,
    cor_req_y_o,
    cor_req_z_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire [EJ_OWN_W-1:0] own_i;
  input wire jac_cor_valid_i;
  input wire [EJ_COR_OP_W-1:0] jac_cor_op_i;
  input wire [EJ_COR_TAG_W-1:0] jac_cor_tag_i;
  input wire jac_cor_gain_i;
  input wire [EJ_COR_W-1:0] jac_cor_x_i;
  input wire [EJ_COR_W-1:0] jac_cor_y_i;
  input wire [EJ_ANG_W-1:0] jac_cor_z_i;
  input wire spec_cor_valid_i;
  input wire [EJ_COR_OP_W-1:0] spec_cor_op_i;
  input wire [EJ_COR_TAG_W-1:0] spec_cor_tag_i;
  input wire spec_cor_gain_i;
  input wire [EJ_COR_W-1:0] spec_cor_x_i;
  input wire [EJ_COR_W-1:0] spec_cor_y_i;
  input wire [EJ_ANG_W-1:0] spec_cor_z_i;
  input wire esp_cor_valid_i;
  input wire [EJ_COR_OP_W-1:0] esp_cor_op_i;
  input wire [EJ_COR_TAG_W-1:0] esp_cor_tag_i;
  input wire esp_cor_gain_i;
  input wire [EJ_COR_W-1:0] esp_cor_x_i;
  input wire [EJ_COR_W-1:0] esp_cor_y_i;
  input wire [EJ_ANG_W-1:0] esp_cor_z_i;
  output wire cor_req_valid_o;
  output wire [EJ_COR_OP_W-1:0] cor_req_op_o;
  output wire [EJ_COR_TAG_W-1:0] cor_req_tag_o;
  output wire cor_req_gain_o;
  output wire [EJ_COR_W-1:0] cor_req_x_o;
  output wire [EJ_COR_W-1:0] cor_req_y_o;
  output wire [EJ_ANG_W-1:0] cor_req_z_o;

  wire cor_req_valid;
  wire [EJ_COR_OP_W-1:0] cor_req_op;
  wire [EJ_COR_TAG_W-1:0] cor_req_tag;
  wire cor_req_gain;
  wire [EJ_COR_W-1:0] cor_req_x;
  wire [EJ_COR_W-1:0] cor_req_y;
  wire [EJ_ANG_W-1:0] cor_req_z;

  assign cor_req_valid =
      (own_i[EJ_OWN_JAC] & jac_cor_valid_i) |
      (own_i[EJ_OWN_SPEC] & spec_cor_valid_i) |
      (own_i[EJ_OWN_ESP] & esp_cor_valid_i);
  assign cor_req_op =
      ({EJ_COR_OP_W{own_i[EJ_OWN_JAC]}} & jac_cor_op_i) |
      ({EJ_COR_OP_W{own_i[EJ_OWN_SPEC]}} & spec_cor_op_i) |
      ({EJ_COR_OP_W{own_i[EJ_OWN_ESP]}} & esp_cor_op_i);
  assign cor_req_tag =
      ({EJ_COR_TAG_W{own_i[EJ_OWN_JAC]}} & jac_cor_tag_i) |
      ({EJ_COR_TAG_W{own_i[EJ_OWN_SPEC]}} & spec_cor_tag_i) |
      ({EJ_COR_TAG_W{own_i[EJ_OWN_ESP]}} & esp_cor_tag_i);
  assign cor_req_gain =
      (own_i[EJ_OWN_JAC] & jac_cor_gain_i) |
      (own_i[EJ_OWN_SPEC] & spec_cor_gain_i) |
      (own_i[EJ_OWN_ESP] & esp_cor_gain_i);
  assign cor_req_x =
      ({EJ_COR_W{own_i[EJ_OWN_JAC]}} & jac_cor_x_i) |
      ({EJ_COR_W{own_i[EJ_OWN_SPEC]}} & spec_cor_x_i) |
      ({EJ_COR_W{own_i[EJ_OWN_ESP]}} & esp_cor_x_i);
  assign cor_req_y =
      ({EJ_COR_W{own_i[EJ_OWN_JAC]}} & jac_cor_y_i) |
      ({EJ_COR_W{own_i[EJ_OWN_SPEC]}} & spec_cor_y_i) |
      ({EJ_COR_W{own_i[EJ_OWN_ESP]}} & esp_cor_y_i);
  assign cor_req_z =
      ({EJ_ANG_W{own_i[EJ_OWN_JAC]}} & jac_cor_z_i) |
      ({EJ_ANG_W{own_i[EJ_OWN_SPEC]}} & spec_cor_z_i) |
      ({EJ_ANG_W{own_i[EJ_OWN_ESP]}} & esp_cor_z_i);

  // the request is registered after the multiplexer to take the path from a
  // unit's state through its owner bit out of the input fold. Units match
  // results by tag, so the extra cycle needs no change in them.
  reg cor_req_valid_q;
  reg [EJ_COR_OP_W-1:0] cor_req_op_q;
  reg [EJ_COR_TAG_W-1:0] cor_req_tag_q;
  reg cor_req_gain_q;
  reg [EJ_COR_W-1:0] cor_req_x_q;
  reg [EJ_COR_W-1:0] cor_req_y_q;
  reg [EJ_ANG_W-1:0] cor_req_z_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_req_valid_q <= 1'b0;
      cor_req_op_q <= {EJ_COR_OP_W{1'b0}};
      cor_req_tag_q <= {EJ_COR_TAG_W{1'b0}};
      cor_req_gain_q <= 1'b0;
    end else begin
      cor_req_valid_q <= cor_req_valid;
      cor_req_op_q <= cor_req_op;
      cor_req_tag_q <= cor_req_tag;
      cor_req_gain_q <= cor_req_gain;
    end
  end

  always @(posedge clk) begin
    cor_req_x_q <= cor_req_x;
    cor_req_y_q <= cor_req_y;
    cor_req_z_q <= cor_req_z;
  end

  assign cor_req_valid_o = cor_req_valid_q;
  assign cor_req_op_o = cor_req_op_q;
  assign cor_req_tag_o = cor_req_tag_q;
  assign cor_req_gain_o = cor_req_gain_q;
  assign cor_req_x_o = cor_req_x_q;
  assign cor_req_y_o = cor_req_y_q;
  assign cor_req_z_o = cor_req_z_q;

endmodule
