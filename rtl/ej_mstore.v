module ej_mstore (
    clk,
    rst_n,
    ms_a_rd_en_i,
    ms_a_rd_col_i,
    ms_a_rd_line_i,
    ms_a_rd_half_i,
    ms_a_rd_data_o,
    ms_a_wr_en_i,
    ms_a_wr_col_i,
    ms_a_wr_line_i,
    ms_a_wr_half_i,
    ms_a_wr_mask_i,
    ms_a_wr_data_i,
    ms_v_rd_en_i,
    ms_v_rd_col_i,
    ms_v_rd_line_i,
    ms_v_rd_half_i,
    ms_v_rd_data_o,
    ms_v_wr_en_i,
    ms_v_wr_col_i,
    ms_v_wr_line_i,
    ms_v_wr_half_i,
    ms_v_wr_mask_i,
    ms_v_wr_data_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire ms_a_rd_en_i;
  input wire ms_a_rd_col_i;
  input wire [EJ_IDX_W-1:0] ms_a_rd_line_i;
  input wire ms_a_rd_half_i;
  output wire [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data_o;
  input wire ms_a_wr_en_i;
  input wire ms_a_wr_col_i;
  input wire [EJ_IDX_W-1:0] ms_a_wr_line_i;
  input wire ms_a_wr_half_i;
  input wire [EJ_BANKS-1:0] ms_a_wr_mask_i;
  input wire [EJ_BANKS*EJ_A_W-1:0] ms_a_wr_data_i;
  input wire ms_v_rd_en_i;
  input wire ms_v_rd_col_i;
  input wire [EJ_IDX_W-1:0] ms_v_rd_line_i;
  input wire ms_v_rd_half_i;
  output wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_o;
  input wire ms_v_wr_en_i;
  input wire ms_v_wr_col_i;
  input wire [EJ_IDX_W-1:0] ms_v_wr_line_i;
  input wire ms_v_wr_half_i;
  input wire [EJ_BANKS-1:0] ms_v_wr_mask_i;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_wr_data_i;

  assign ms_a_rd_data_o = 0;
  assign ms_v_rd_data_o = 0;

endmodule
