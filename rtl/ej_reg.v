module ej_reg (
    clk,
    rst_n,
    paddr_i,
    psel_i,
    penable_i,
    pwrite_i,
    pwdata_i,
    pstrb_i,
    pprot_i,
    prdata_o,
    pready_o,
    pslverr_o,
    irq_o,
    reg_enable_o,
    reg_abort_o,
    reg_thresh_o,
    reg_load_o,
    reg_starve_o,
    reg_axi_cache_o,
    reg_axi_prot_o,
    reg_urg_base_o,
    reg_urg_size_o,
    reg_urg_prod_o,
    reg_nrm_base_o,
    reg_nrm_size_o,
    reg_nrm_prod_o,
    reg_res_base_o,
    reg_res_size_o,
    reg_res_cons_o,
    reg_ring_clear_o,
    reg_chmap_o,
    reg_chmap_pmax_o,
    prep_cal_rd_en_i,
    prep_cal_rd_addr_i,
    reg_cal_rd_data_o,
    jobq_urg_cons_i,
    jobq_nrm_cons_i,
    jobq_busy_i,
    jobq_abort_i,
    jobq_abort_done_i,
    jobq_stopped_i,
    res_prod_i,
    res_wr_err_i,
    res_wr_err_index_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"
  `include "ej_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire [EJ_APB_ADDR_W-1:0] paddr_i;
  input wire psel_i;
  input wire penable_i;
  input wire pwrite_i;
  input wire [EJ_APB_DATA_W-1:0] pwdata_i;
  input wire [EJ_APB_DATA_W/8-1:0] pstrb_i;
  input wire [2:0] pprot_i;
  output wire [EJ_APB_DATA_W-1:0] prdata_o;
  output wire pready_o;
  output wire pslverr_o;
  output wire irq_o;
  output wire reg_enable_o;
  output wire reg_abort_o;
  output wire [EJ_THRESH_W-1:0] reg_thresh_o;
  output wire [EJ_LOAD_W-1:0] reg_load_o;
  output wire [EJ_STARVE_W-1:0] reg_starve_o;
  output wire [3:0] reg_axi_cache_o;
  output wire [2:0] reg_axi_prot_o;
  output wire [EJ_ADDR_W-1:0] reg_urg_base_o;
  output wire [EJ_RING_SIZE_W-1:0] reg_urg_size_o;
  output wire [EJ_RING_IDX_W-1:0] reg_urg_prod_o;
  output wire [EJ_ADDR_W-1:0] reg_nrm_base_o;
  output wire [EJ_RING_SIZE_W-1:0] reg_nrm_size_o;
  output wire [EJ_RING_IDX_W-1:0] reg_nrm_prod_o;
  output wire [EJ_ADDR_W-1:0] reg_res_base_o;
  output wire [EJ_RING_SIZE_W-1:0] reg_res_size_o;
  output wire [EJ_RING_IDX_W-1:0] reg_res_cons_o;
  output wire [2:0] reg_ring_clear_o;
  output wire [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap_o;
  output wire [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap_pmax_o;
  input wire prep_cal_rd_en_i;
  input wire [EJ_CALSET_W+EJ_CH_W-1:0] prep_cal_rd_addr_i;
  output wire [2*EJ_CAL_W-1:0] reg_cal_rd_data_o;
  input wire [EJ_RING_IDX_W-1:0] jobq_urg_cons_i;
  input wire [EJ_RING_IDX_W-1:0] jobq_nrm_cons_i;
  input wire jobq_busy_i;
  input wire jobq_abort_i;
  input wire jobq_abort_done_i;
  input wire jobq_stopped_i;
  input wire [EJ_RING_IDX_W-1:0] res_prod_i;
  input wire res_wr_err_i;
  input wire [EJ_RING_IDX_W-1:0] res_wr_err_index_i;

  assign prdata_o = 0;
  assign pready_o = 0;
  assign pslverr_o = 0;
  assign irq_o = 0;
  assign reg_enable_o = 0;
  assign reg_abort_o = 0;
  assign reg_thresh_o = 0;
  assign reg_load_o = 0;
  assign reg_starve_o = 0;
  assign reg_axi_cache_o = 0;
  assign reg_axi_prot_o = 0;
  assign reg_urg_base_o = 0;
  assign reg_urg_size_o = 0;
  assign reg_urg_prod_o = 0;
  assign reg_nrm_base_o = 0;
  assign reg_nrm_size_o = 0;
  assign reg_nrm_prod_o = 0;
  assign reg_res_base_o = 0;
  assign reg_res_size_o = 0;
  assign reg_res_cons_o = 0;
  assign reg_ring_clear_o = 0;
  assign reg_chmap_o = 0;
  assign reg_chmap_pmax_o = 0;
  assign reg_cal_rd_data_o = 0;

endmodule
