module ej_res (
    clk,
    rst_n,
    spec_ctx_valid_i,
    res_ctx_ready_o,
    spec_ctx_i,
    reg_res_base_i,
    reg_res_size_i,
    reg_res_cons_i,
    reg_ring_clear_i,
    res_prod_o,
    res_rec_valid_o,
    dma_rec_ready_i,
    res_rec_addr_o,
    res_rec_data_o,
    dma_rec_done_valid_i,
    dma_rec_done_err_i,
    res_rec_done_o,
    res_wr_err_o,
    res_wr_err_index_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire spec_ctx_valid_i;
  output wire res_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] spec_ctx_i;
  input wire [EJ_ADDR_W-1:0] reg_res_base_i;
  input wire [EJ_RING_SIZE_W-1:0] reg_res_size_i;
  input wire [EJ_RING_IDX_W-1:0] reg_res_cons_i;
  input wire reg_ring_clear_i;
  output wire [EJ_RING_IDX_W-1:0] res_prod_o;
  output wire res_rec_valid_o;
  input wire dma_rec_ready_i;
  output wire [EJ_ADDR_W-1:0] res_rec_addr_o;
  output wire [EJ_REC_W-1:0] res_rec_data_o;
  input wire dma_rec_done_valid_i;
  input wire dma_rec_done_err_i;
  output wire res_rec_done_o;
  output wire res_wr_err_o;
  output wire [EJ_RING_IDX_W-1:0] res_wr_err_index_o;

  assign res_ctx_ready_o = 0;
  assign res_prod_o = 0;
  assign res_rec_valid_o = 0;
  assign res_rec_addr_o = 0;
  assign res_rec_data_o = 0;
  assign res_rec_done_o = 0;
  assign res_wr_err_o = 0;
  assign res_wr_err_index_o = 0;

endmodule
