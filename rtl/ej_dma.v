module ej_dma (
    clk,
    rst_n,
    axi_awid_o,
    axi_awaddr_o,
    axi_awlen_o,
    axi_awsize_o,
    axi_awburst_o,
    axi_awlock_o,
    axi_awcache_o,
    axi_awprot_o,
    axi_awqos_o,
    axi_awvalid_o,
    axi_awready_i,
    axi_wdata_o,
    axi_wstrb_o,
    axi_wlast_o,
    axi_wvalid_o,
    axi_wready_i,
    axi_bid_i,
    axi_bresp_i,
    axi_bvalid_i,
    axi_bready_o,
    axi_arid_o,
    axi_araddr_o,
    axi_arlen_o,
    axi_arsize_o,
    axi_arburst_o,
    axi_arlock_o,
    axi_arcache_o,
    axi_arprot_o,
    axi_arqos_o,
    axi_arvalid_o,
    axi_arready_i,
    axi_rid_i,
    axi_rdata_i,
    axi_rresp_i,
    axi_rlast_i,
    axi_rvalid_i,
    axi_rready_o,
    reg_axi_cache_i,
    reg_axi_prot_i,
    jobq_desc_req_valid_i,
    dma_desc_req_ready_o,
    jobq_desc_req_addr_i,
    dma_desc_rsp_valid_o,
    dma_desc_rsp_data_o,
    dma_desc_rsp_err_o,
    jobq_snap_req_valid_i,
    dma_snap_req_ready_o,
    jobq_snap_req_addr_i,
    jobq_snap_req_beats_i,
    jobq_snap_req_buf_i,
    dma_snap_done_valid_o,
    dma_snap_done_buf_o,
    dma_snap_done_err_o,
    jobq_abort_i,
    prep_snap_rd_en_i,
    prep_snap_rd_addr_i,
    dma_snap_rd_data_o,
    res_rec_valid_i,
    dma_rec_ready_o,
    res_rec_addr_i,
    res_rec_data_i,
    dma_rec_done_valid_o,
    dma_rec_done_err_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  output wire [EJ_AXI_ID_W-1:0] axi_awid_o;
  output wire [EJ_ADDR_W-1:0] axi_awaddr_o;
  output wire [EJ_AXI_LEN_W-1:0] axi_awlen_o;
  output wire [2:0] axi_awsize_o;
  output wire [1:0] axi_awburst_o;
  output wire axi_awlock_o;
  output wire [3:0] axi_awcache_o;
  output wire [2:0] axi_awprot_o;
  output wire [3:0] axi_awqos_o;
  output wire axi_awvalid_o;
  input wire axi_awready_i;
  output wire [EJ_AXI_DATA_W-1:0] axi_wdata_o;
  output wire [EJ_AXI_STRB_W-1:0] axi_wstrb_o;
  output wire axi_wlast_o;
  output wire axi_wvalid_o;
  input wire axi_wready_i;
  input wire [EJ_AXI_ID_W-1:0] axi_bid_i;
  input wire [1:0] axi_bresp_i;
  input wire axi_bvalid_i;
  output wire axi_bready_o;
  output wire [EJ_AXI_ID_W-1:0] axi_arid_o;
  output wire [EJ_ADDR_W-1:0] axi_araddr_o;
  output wire [EJ_AXI_LEN_W-1:0] axi_arlen_o;
  output wire [2:0] axi_arsize_o;
  output wire [1:0] axi_arburst_o;
  output wire axi_arlock_o;
  output wire [3:0] axi_arcache_o;
  output wire [2:0] axi_arprot_o;
  output wire [3:0] axi_arqos_o;
  output wire axi_arvalid_o;
  input wire axi_arready_i;
  input wire [EJ_AXI_ID_W-1:0] axi_rid_i;
  input wire [EJ_AXI_DATA_W-1:0] axi_rdata_i;
  input wire [1:0] axi_rresp_i;
  input wire axi_rlast_i;
  input wire axi_rvalid_i;
  output wire axi_rready_o;
  input wire [3:0] reg_axi_cache_i;
  input wire [2:0] reg_axi_prot_i;
  input wire jobq_desc_req_valid_i;
  output wire dma_desc_req_ready_o;
  input wire [EJ_ADDR_W-1:0] jobq_desc_req_addr_i;
  output wire dma_desc_rsp_valid_o;
  output wire [EJ_DESC_W-1:0] dma_desc_rsp_data_o;
  output wire dma_desc_rsp_err_o;
  input wire jobq_snap_req_valid_i;
  output wire dma_snap_req_ready_o;
  input wire [EJ_ADDR_W-1:0] jobq_snap_req_addr_i;
  input wire [EJ_SNAP_WORD_W+1-1:0] jobq_snap_req_beats_i;
  input wire jobq_snap_req_buf_i;
  output wire dma_snap_done_valid_o;
  output wire dma_snap_done_buf_o;
  output wire dma_snap_done_err_o;
  input wire jobq_abort_i;
  input wire prep_snap_rd_en_i;
  input wire [1+EJ_SNAP_WORD_W-1:0] prep_snap_rd_addr_i;
  output wire [EJ_AXI_DATA_W-1:0] dma_snap_rd_data_o;
  input wire res_rec_valid_i;
  output wire dma_rec_ready_o;
  input wire [EJ_ADDR_W-1:0] res_rec_addr_i;
  input wire [EJ_REC_W-1:0] res_rec_data_i;
  output wire dma_rec_done_valid_o;
  output wire dma_rec_done_err_o;

  assign axi_awid_o = 0;
  assign axi_awaddr_o = 0;
  assign axi_awlen_o = 0;
  assign axi_awsize_o = 0;
  assign axi_awburst_o = 0;
  assign axi_awlock_o = 0;
  assign axi_awcache_o = 0;
  assign axi_awprot_o = 0;
  assign axi_awqos_o = 0;
  assign axi_awvalid_o = 0;
  assign axi_wdata_o = 0;
  assign axi_wstrb_o = 0;
  assign axi_wlast_o = 0;
  assign axi_wvalid_o = 0;
  assign axi_bready_o = 0;
  assign axi_arid_o = 0;
  assign axi_araddr_o = 0;
  assign axi_arlen_o = 0;
  assign axi_arsize_o = 0;
  assign axi_arburst_o = 0;
  assign axi_arlock_o = 0;
  assign axi_arcache_o = 0;
  assign axi_arprot_o = 0;
  assign axi_arqos_o = 0;
  assign axi_arvalid_o = 0;
  assign axi_rready_o = 0;
  assign dma_desc_req_ready_o = 0;
  assign dma_desc_rsp_valid_o = 0;
  assign dma_desc_rsp_data_o = 0;
  assign dma_desc_rsp_err_o = 0;
  assign dma_snap_req_ready_o = 0;
  assign dma_snap_done_valid_o = 0;
  assign dma_snap_done_buf_o = 0;
  assign dma_snap_done_err_o = 0;
  assign dma_snap_rd_data_o = 0;
  assign dma_rec_ready_o = 0;
  assign dma_rec_done_valid_o = 0;
  assign dma_rec_done_err_o = 0;

endmodule
