module ej_cordic (
    clk,
    rst_n,
    cor_valid_i,
    cor_op_i,
    cor_tag_i,
    cor_gain_i,
    cor_x_i,
    cor_y_i,
    cor_z_i,
    cor_valid_o,
    cor_tag_o,
    cor_x_o,
    cor_y_o,
    cor_z_o,
    cor_shift_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire cor_valid_i;
  input wire [EJ_COR_OP_W-1:0] cor_op_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire cor_gain_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;
  output wire cor_valid_o;
  output wire [EJ_COR_TAG_W-1:0] cor_tag_o;
  output wire [EJ_COR_W-1:0] cor_x_o;
  output wire [EJ_COR_W-1:0] cor_y_o;
  output wire [EJ_ANG_W-1:0] cor_z_o;
  output wire [EJ_COR_SHIFT_W-1:0] cor_shift_o;

  assign cor_valid_o = 0;
  assign cor_tag_o = 0;
  assign cor_x_o = 0;
  assign cor_y_o = 0;
  assign cor_z_o = 0;
  assign cor_shift_o = 0;

endmodule
