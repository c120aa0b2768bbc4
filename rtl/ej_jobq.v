module ej_jobq (
    clk,
    rst_n,
    reg_enable_i,
    reg_abort_i,
    reg_starve_i,
    reg_urg_base_i,
    reg_urg_size_i,
    reg_urg_prod_i,
    reg_nrm_base_i,
    reg_nrm_size_i,
    reg_nrm_prod_i,
    reg_ring_clear_i,
    reg_chmap_pmax_i,
    jobq_urg_cons_o,
    jobq_nrm_cons_o,
    jobq_busy_o,
    jobq_abort_o,
    jobq_abort_done_o,
    jobq_stopped_o,
    jobq_desc_req_valid_o,
    dma_desc_req_ready_i,
    jobq_desc_req_addr_o,
    dma_desc_rsp_valid_i,
    dma_desc_rsp_data_i,
    dma_desc_rsp_err_i,
    jobq_snap_req_valid_o,
    dma_snap_req_ready_i,
    jobq_snap_req_addr_o,
    jobq_snap_req_beats_o,
    jobq_snap_req_buf_o,
    dma_snap_done_valid_i,
    dma_snap_done_buf_i,
    dma_snap_done_err_i,
    prep_buf_release_i,
    prep_buf_release_id_i,
    jobq_ctx_valid_o,
    prep_ctx_ready_i,
    jobq_ctx_o,
    res_rec_done_i,
    res_wr_err_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire reg_enable_i;
  input wire reg_abort_i;
  input wire [EJ_STARVE_W-1:0] reg_starve_i;
  input wire [EJ_ADDR_W-1:0] reg_urg_base_i;
  input wire [EJ_RING_SIZE_W-1:0] reg_urg_size_i;
  input wire [EJ_RING_IDX_W-1:0] reg_urg_prod_i;
  input wire [EJ_ADDR_W-1:0] reg_nrm_base_i;
  input wire [EJ_RING_SIZE_W-1:0] reg_nrm_size_i;
  input wire [EJ_RING_IDX_W-1:0] reg_nrm_prod_i;
  input wire [1:0] reg_ring_clear_i;
  input wire [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap_pmax_i;
  output wire [EJ_RING_IDX_W-1:0] jobq_urg_cons_o;
  output wire [EJ_RING_IDX_W-1:0] jobq_nrm_cons_o;
  output wire jobq_busy_o;
  output wire jobq_abort_o;
  output wire jobq_abort_done_o;
  output wire jobq_stopped_o;
  output wire jobq_desc_req_valid_o;
  input wire dma_desc_req_ready_i;
  output wire [EJ_ADDR_W-1:0] jobq_desc_req_addr_o;
  input wire dma_desc_rsp_valid_i;
  input wire [EJ_DESC_W-1:0] dma_desc_rsp_data_i;
  input wire dma_desc_rsp_err_i;
  output wire jobq_snap_req_valid_o;
  input wire dma_snap_req_ready_i;
  output wire [EJ_ADDR_W-1:0] jobq_snap_req_addr_o;
  output wire [EJ_SNAP_WORD_W+1-1:0] jobq_snap_req_beats_o;
  output wire jobq_snap_req_buf_o;
  input wire dma_snap_done_valid_i;
  input wire dma_snap_done_buf_i;
  input wire dma_snap_done_err_i;
  input wire prep_buf_release_i;
  input wire prep_buf_release_id_i;
  output wire jobq_ctx_valid_o;
  input wire prep_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] jobq_ctx_o;
  input wire res_rec_done_i;
  input wire res_wr_err_i;

  assign jobq_urg_cons_o = 0;
  assign jobq_nrm_cons_o = 0;
  assign jobq_busy_o = 0;
  assign jobq_abort_o = 0;
  assign jobq_abort_done_o = 0;
  assign jobq_stopped_o = 0;
  assign jobq_desc_req_valid_o = 0;
  assign jobq_desc_req_addr_o = 0;
  assign jobq_snap_req_valid_o = 0;
  assign jobq_snap_req_addr_o = 0;
  assign jobq_snap_req_beats_o = 0;
  assign jobq_snap_req_buf_o = 0;
  assign jobq_ctx_valid_o = 0;
  assign jobq_ctx_o = 0;

endmodule
