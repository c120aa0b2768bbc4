module ej_top (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    awid,
    awaddr,
    awlen,
    awsize,
    awburst,
    awlock,
    awcache,
    awprot,
    awqos,
    awvalid,
    awready,
    wdata,
    wstrb,
    wlast,
    wvalid,
    wready,
    bid,
    bresp,
    bvalid,
    bready,
    arid,
    araddr,
    arlen,
    arsize,
    arburst,
    arlock,
    arcache,
    arprot,
    arqos,
    arvalid,
    arready,
    rid,
    rdata,
    rresp,
    rlast,
    rvalid,
    rready
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire [EJ_APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [EJ_APB_DATA_W-1:0] pwdata;
  input wire [EJ_APB_DATA_W/8-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [EJ_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire [EJ_AXI_ID_W-1:0] awid;
  output wire [EJ_ADDR_W-1:0] awaddr;
  output wire [EJ_AXI_LEN_W-1:0] awlen;
  output wire [2:0] awsize;
  output wire [1:0] awburst;
  output wire awlock;
  output wire [3:0] awcache;
  output wire [2:0] awprot;
  output wire [3:0] awqos;
  output wire awvalid;
  input wire awready;
  output wire [EJ_AXI_DATA_W-1:0] wdata;
  output wire [EJ_AXI_STRB_W-1:0] wstrb;
  output wire wlast;
  output wire wvalid;
  input wire wready;
  input wire [EJ_AXI_ID_W-1:0] bid;
  input wire [1:0] bresp;
  input wire bvalid;
  output wire bready;
  output wire [EJ_AXI_ID_W-1:0] arid;
  output wire [EJ_ADDR_W-1:0] araddr;
  output wire [EJ_AXI_LEN_W-1:0] arlen;
  output wire [2:0] arsize;
  output wire [1:0] arburst;
  output wire arlock;
  output wire [3:0] arcache;
  output wire [2:0] arprot;
  output wire [3:0] arqos;
  output wire arvalid;
  input wire arready;
  input wire [EJ_AXI_ID_W-1:0] rid;
  input wire [EJ_AXI_DATA_W-1:0] rdata;
  input wire [1:0] rresp;
  input wire rlast;
  input wire rvalid;
  output wire rready;

  wire rst_n_sync;
  wire rst_live;
  wire [EJ_OWN_W-1:0] own;
  wire cor_req_gain;
  wire [EJ_COR_OP_W-1:0] cor_req_op;
  wire [EJ_COR_TAG_W-1:0] cor_req_tag;
  wire cor_req_valid;
  wire [EJ_COR_W-1:0] cor_req_x;
  wire [EJ_COR_W-1:0] cor_req_y;
  wire [EJ_ANG_W-1:0] cor_req_z;
  wire [EJ_COR_SHIFT_W-1:0] cor_shift;
  wire [EJ_COR_TAG_W-1:0] cor_tag;
  wire cor_valid;
  wire [EJ_COR_W-1:0] cor_x;
  wire [EJ_COR_W-1:0] cor_y;
  wire [EJ_ANG_W-1:0] cor_z;
  wire [EJ_CTX_W-1:0] cov_ctx;
  wire cov_ctx_ready;
  wire cov_ctx_valid;
  wire cov_ms_a_wr_col;
  wire [EJ_BANKS*EJ_A_W-1:0] cov_ms_a_wr_data;
  wire cov_ms_a_wr_en;
  wire cov_ms_a_wr_half;
  wire [EJ_IDX_W-1:0] cov_ms_a_wr_line;
  wire [EJ_BANKS-1:0] cov_ms_a_wr_mask;
  wire cov_ms_v_wr_col;
  wire [EJ_BANKS*EJ_V_W-1:0] cov_ms_v_wr_data;
  wire cov_ms_v_wr_en;
  wire cov_ms_v_wr_half;
  wire [EJ_IDX_W-1:0] cov_ms_v_wr_line;
  wire [EJ_BANKS-1:0] cov_ms_v_wr_mask;
  wire cov_own;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b3;
  wire [EJ_ROT_OP_W-1:0] cov_rot_op;
  wire [EJ_ROT_SHIFT_W-1:0] cov_rot_shift;
  wire [EJ_ROT_TAG_W-1:0] cov_rot_tag;
  wire cov_rot_valid;
  wire cov_rot_vsat;
  wire dma_desc_req_ready;
  wire [EJ_DESC_W-1:0] dma_desc_rsp_data;
  wire dma_desc_rsp_err;
  wire dma_desc_rsp_valid;
  wire dma_rec_done_err;
  wire dma_rec_done_valid;
  wire dma_rec_ready;
  wire dma_snap_done_buf;
  wire dma_snap_done_err;
  wire dma_snap_done_valid;
  wire [EJ_AXI_DATA_W-1:0] dma_snap_rd_data;
  wire dma_snap_req_ready;
  wire jac_cor_gain;
  wire [EJ_COR_OP_W-1:0] jac_cor_op;
  wire [EJ_COR_TAG_W-1:0] jac_cor_tag;
  wire jac_cor_valid;
  wire [EJ_COR_W-1:0] jac_cor_x;
  wire [EJ_COR_W-1:0] jac_cor_y;
  wire [EJ_ANG_W-1:0] jac_cor_z;
  wire [EJ_CTX_W-1:0] jac_ctx;
  wire jac_ctx_ready;
  wire jac_ctx_valid;
  wire [EJ_M_MAX*EJ_A_W-1:0] jac_eig;
  wire [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx;
  wire jac_ms_a_rd_en;
  wire jac_ms_a_rd_half;
  wire [EJ_IDX_W-1:0] jac_ms_a_rd_line;
  wire [EJ_BANKS*EJ_A_W-1:0] jac_ms_a_wr_data;
  wire jac_ms_a_wr_en;
  wire jac_ms_a_wr_half;
  wire [EJ_IDX_W-1:0] jac_ms_a_wr_line;
  wire [EJ_BANKS-1:0] jac_ms_a_wr_mask;
  wire jac_ms_v_rd_en;
  wire jac_ms_v_rd_half;
  wire [EJ_IDX_W-1:0] jac_ms_v_rd_line;
  wire [EJ_BANKS*EJ_V_W-1:0] jac_ms_v_wr_data;
  wire jac_ms_v_wr_en;
  wire jac_ms_v_wr_half;
  wire [EJ_IDX_W-1:0] jac_ms_v_wr_line;
  wire [EJ_BANKS-1:0] jac_ms_v_wr_mask;
  wire jac_own;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b3;
  wire [EJ_ROT_OP_W-1:0] jac_rot_op;
  wire [EJ_ROT_SHIFT_W-1:0] jac_rot_shift;
  wire [EJ_ROT_TAG_W-1:0] jac_rot_tag;
  wire jac_rot_valid;
  wire jac_rot_vsat;
  wire jobq_abort;
  wire jobq_abort_done;
  wire jobq_busy;
  wire [EJ_CTX_W-1:0] jobq_ctx;
  wire jobq_ctx_valid;
  wire [EJ_ADDR_W-1:0] jobq_desc_req_addr;
  wire jobq_desc_req_valid;
  wire [EJ_RING_IDX_W-1:0] jobq_nrm_cons;
  wire [EJ_ADDR_W-1:0] jobq_snap_req_addr;
  wire [EJ_SNAP_WORD_W+1-1:0] jobq_snap_req_beats;
  wire jobq_snap_req_buf;
  wire [EJ_SNAP_IDX_W-1:0] jobq_snap_req_snap;
  wire jobq_snap_req_valid;
  wire jobq_stopped;
  wire [EJ_RING_IDX_W-1:0] jobq_urg_cons;
  wire [EJ_CTX_W-1:0] mdl_ctx;
  wire mdl_ctx_ready;
  wire mdl_ctx_valid;
  wire mdl_own;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b3;
  wire [EJ_ROT_OP_W-1:0] mdl_rot_op;
  wire [EJ_ROT_SHIFT_W-1:0] mdl_rot_shift;
  wire [EJ_ROT_TAG_W-1:0] mdl_rot_tag;
  wire mdl_rot_valid;
  wire mdl_rot_vsat;
  wire [EJ_BANKS-1:0] jac_ms_a_rd_keep;
  wire jac_ms_a_rd_off;
  wire [EJ_BANKS-1:0] jac_ms_v_rd_keep;
  wire [EJ_BANKS-1:0] spec_ms_v_rd_keep;
  wire cov_ms_a_wr_inject;
  wire cov_ms_v_wr_inject;
  wire cov_inject_done;
  wire [EJ_INJ_W-1:0] reg_inject;
  wire [EJ_BANKS-1:0] ms_a_rd_keep;
  wire ms_a_rd_off;
  wire [EJ_BANKS-1:0] ms_v_rd_keep;
  wire ms_a_wr_inject;
  wire ms_v_wr_inject;
  wire ms_perr_valid;
  wire ms_perr_field;
  wire [2:0] ms_perr_bank;
  wire [EJ_BANK_ADDR_W-1:0] ms_perr_word;
  wire [EJ_MS_PHASE_W-1:0] ms_perr_phase;
  wire ms_a_rd_col;
  wire [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data;
  wire ms_a_rd_en;
  wire ms_a_rd_half;
  wire [EJ_IDX_W-1:0] ms_a_rd_line;
  wire ms_a_wr_col;
  wire [EJ_BANKS*EJ_A_W-1:0] ms_a_wr_data;
  wire ms_a_wr_en;
  wire ms_a_wr_half;
  wire [EJ_IDX_W-1:0] ms_a_wr_line;
  wire [EJ_BANKS-1:0] ms_a_wr_mask;
  wire ms_v_rd_col;
  wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data;
  wire ms_v_rd_en;
  wire ms_v_rd_half;
  wire [EJ_IDX_W-1:0] ms_v_rd_line;
  wire ms_v_wr_col;
  wire [EJ_BANKS*EJ_V_W-1:0] ms_v_wr_data;
  wire ms_v_wr_en;
  wire ms_v_wr_half;
  wire [EJ_IDX_W-1:0] ms_v_wr_line;
  wire [EJ_BANKS-1:0] ms_v_wr_mask;
  wire prep_buf_release;
  wire prep_buf_release_id;
  wire [EJ_CALSET_W+EJ_CH_W-1:0] prep_cal_rd_addr;
  wire prep_cal_rd_en;
  wire [EJ_CTX_W-1:0] prep_ctx;
  wire prep_ctx_ready;
  wire prep_ctx_valid;
  wire prep_own;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b3;
  wire [EJ_ROT_OP_W-1:0] prep_rot_op;
  wire [EJ_ROT_SHIFT_W-1:0] prep_rot_shift;
  wire [EJ_ROT_TAG_W-1:0] prep_rot_tag;
  wire prep_rot_valid;
  wire prep_rot_vsat;
  wire prep_sat_clear;
  wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap;
  wire [EJ_SNAP_BUF_ADDR_W-1:0] prep_snap_rd_addr;
  wire prep_snap_valid;
  wire cov_snap_next;
  wire spec_arm0_stop;
  wire spec_pair_next;
  wire [EJ_SNAP_IDX_W-1:0] spec_pair_snap;
  wire prep_snap_rd_en;
  wire reg_abort;
  wire [3:0] reg_axi_cache;
  wire [2:0] reg_axi_prot;
  wire [2*EJ_CAL_W-1:0] reg_cal_rd_data;
  wire [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap;
  wire [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap_pmax;
  wire [EJ_L_W-1:0] reg_ly;
  wire reg_enable;
  wire [EJ_LOAD_W-1:0] reg_load;
  wire [EJ_ADDR_W-1:0] reg_nrm_base;
  wire [EJ_RING_IDX_W-1:0] reg_nrm_prod;
  wire [EJ_RING_SIZE_W-1:0] reg_nrm_size;
  wire [EJ_ADDR_W-1:0] reg_res_base;
  wire [EJ_RING_IDX_W-1:0] reg_res_cons;
  wire [EJ_RING_SIZE_W-1:0] reg_res_size;
  wire [2:0] reg_ring_clear;
  wire [EJ_STARVE_W-1:0] reg_starve;
  wire [EJ_THRESH_W-1:0] reg_thresh;
  wire [EJ_ADDR_W-1:0] reg_urg_base;
  wire [EJ_RING_IDX_W-1:0] reg_urg_prod;
  wire [EJ_RING_SIZE_W-1:0] reg_urg_size;
  wire res_ctx_ready;
  wire [EJ_RING_IDX_W-1:0] res_prod;
  wire [EJ_ADDR_W-1:0] res_rec_addr;
  wire [EJ_REC_W-1:0] res_rec_data;
  wire res_rec_done;
  wire res_rec_valid;
  wire res_wr_err;
  wire [EJ_RING_IDX_W-1:0] res_wr_err_index;
  wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0;
  wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1;
  wire [EJ_LANES*EJ_A_W-1:0] rot_r0;
  wire [EJ_LANES*EJ_A_W-1:0] rot_r1;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] rot_req_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] rot_req_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b3;
  wire [EJ_ROT_OP_W-1:0] rot_req_op;
  wire [EJ_ROT_SHIFT_W-1:0] rot_req_shift;
  wire [EJ_ROT_TAG_W-1:0] rot_req_tag;
  wire rot_req_valid;
  wire rot_req_vsat;
  wire [EJ_SAT_W-1:0] rot_sat_count;
  wire [EJ_ROT_TAG_W-1:0] rot_tag;
  wire rot_valid;
  wire spec_cor_gain;
  wire [EJ_COR_OP_W-1:0] spec_cor_op;
  wire [EJ_COR_TAG_W-1:0] spec_cor_tag;
  wire spec_cor_valid;
  wire [EJ_COR_W-1:0] spec_cor_x;
  wire [EJ_COR_W-1:0] spec_cor_y;
  wire [EJ_ANG_W-1:0] spec_cor_z;
  wire [EJ_CTX_W-1:0] spec_ctx;
  wire spec_ctx_ready;
  wire spec_ctx_valid;
  wire spec_ctx_hold;
  wire spec_ms_v_rd_col;
  wire spec_ms_v_rd_en;
  wire spec_ms_v_rd_half;
  wire [EJ_IDX_W-1:0] spec_ms_v_rd_line;
  wire spec_own;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b3;
  wire [EJ_ROT_OP_W-1:0] spec_rot_op;
  wire [EJ_ROT_SHIFT_W-1:0] spec_rot_shift;
  wire [EJ_ROT_TAG_W-1:0] spec_rot_tag;
  wire spec_rot_valid;
  wire spec_rot_vsat;
  wire [EJ_CTX_W-1:0] esp_ctx;
  wire esp_ctx_ready;
  wire esp_ctx_valid;
  wire [EJ_CTX_W-1:0] esp_jac_ctx;
  wire esp_jac_valid;
  wire esp_jac_ready;
  wire jac_esp_valid;
  wire esp_own;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b3;
  wire [EJ_ROT_OP_W-1:0] esp_rot_op;
  wire [EJ_ROT_SHIFT_W-1:0] esp_rot_shift;
  wire [EJ_ROT_TAG_W-1:0] esp_rot_tag;
  wire esp_rot_valid;
  wire esp_rot_vsat;
  wire esp_cor_gain;
  wire [EJ_COR_OP_W-1:0] esp_cor_op;
  wire [EJ_COR_TAG_W-1:0] esp_cor_tag;
  wire esp_cor_valid;
  wire [EJ_COR_W-1:0] esp_cor_x;
  wire [EJ_COR_W-1:0] esp_cor_y;
  wire [EJ_ANG_W-1:0] esp_cor_z;
  wire esp_ms_v_rd_en;
  wire [EJ_IDX_W-1:0] esp_ms_v_rd_line;
  wire esp_ms_v_rd_half;
  wire [EJ_BANKS-1:0] esp_ms_v_rd_keep;
  wire [EJ_MS_PHASE_W-1:0] esp_ms_rd_phase;
  wire esp_ms_a_wr_en;
  wire esp_ms_a_wr_col;
  wire [EJ_IDX_W-1:0] esp_ms_a_wr_line;
  wire esp_ms_a_wr_half;
  wire [EJ_BANKS-1:0] esp_ms_a_wr_mask;
  wire [EJ_BANKS*EJ_A_W-1:0] esp_ms_a_wr_data;
  wire esp_ms_v_wr_en;
  wire [EJ_IDX_W-1:0] esp_ms_v_wr_line;
  wire esp_ms_v_wr_half;
  wire [EJ_BANKS-1:0] esp_ms_v_wr_mask;
  wire [EJ_BANKS*EJ_V_W-1:0] esp_ms_v_wr_data;
  wire [EJ_MS_PHASE_W-1:0] ms_v_rd_phase;

  ej_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_n_sync),
      .live_o(rst_live)
  );

  // chain owners
  assign own = {esp_own, spec_own, mdl_own, jac_own, cov_own, prep_own};

  // owner multiplexers of the lanes, the CORDIC and the matrix store
  ej_top_rot_mux u_rot_mux (
      .own_i(own),
      .prep_rot_valid_i(prep_rot_valid),
      .prep_rot_op_i(prep_rot_op),
      .prep_rot_tag_i(prep_rot_tag),
      .prep_rot_shift_i(prep_rot_shift),
      .prep_rot_vsat_i(prep_rot_vsat),
      .prep_rot_a0_i(prep_rot_a0),
      .prep_rot_a1_i(prep_rot_a1),
      .prep_rot_b0_i(prep_rot_b0),
      .prep_rot_b1_i(prep_rot_b1),
      .prep_rot_b2_i(prep_rot_b2),
      .prep_rot_b3_i(prep_rot_b3),
      .cov_rot_valid_i(cov_rot_valid),
      .cov_rot_op_i(cov_rot_op),
      .cov_rot_tag_i(cov_rot_tag),
      .cov_rot_shift_i(cov_rot_shift),
      .cov_rot_vsat_i(cov_rot_vsat),
      .cov_rot_a0_i(cov_rot_a0),
      .cov_rot_a1_i(cov_rot_a1),
      .cov_rot_b0_i(cov_rot_b0),
      .cov_rot_b1_i(cov_rot_b1),
      .cov_rot_b2_i(cov_rot_b2),
      .cov_rot_b3_i(cov_rot_b3),
      .jac_rot_valid_i(jac_rot_valid),
      .jac_rot_op_i(jac_rot_op),
      .jac_rot_tag_i(jac_rot_tag),
      .jac_rot_shift_i(jac_rot_shift),
      .jac_rot_vsat_i(jac_rot_vsat),
      .jac_rot_a0_i(jac_rot_a0),
      .jac_rot_a1_i(jac_rot_a1),
      .jac_rot_b0_i(jac_rot_b0),
      .jac_rot_b1_i(jac_rot_b1),
      .jac_rot_b2_i(jac_rot_b2),
      .jac_rot_b3_i(jac_rot_b3),
      .mdl_rot_valid_i(mdl_rot_valid),
      .mdl_rot_op_i(mdl_rot_op),
      .mdl_rot_tag_i(mdl_rot_tag),
      .mdl_rot_shift_i(mdl_rot_shift),
      .mdl_rot_vsat_i(mdl_rot_vsat),
      .mdl_rot_a0_i(mdl_rot_a0),
      .mdl_rot_a1_i(mdl_rot_a1),
      .mdl_rot_b0_i(mdl_rot_b0),
      .mdl_rot_b1_i(mdl_rot_b1),
      .mdl_rot_b2_i(mdl_rot_b2),
      .mdl_rot_b3_i(mdl_rot_b3),
      .spec_rot_valid_i(spec_rot_valid),
      .spec_rot_op_i(spec_rot_op),
      .spec_rot_tag_i(spec_rot_tag),
      .spec_rot_shift_i(spec_rot_shift),
      .spec_rot_vsat_i(spec_rot_vsat),
      .spec_rot_a0_i(spec_rot_a0),
      .spec_rot_a1_i(spec_rot_a1),
      .spec_rot_b0_i(spec_rot_b0),
      .spec_rot_b1_i(spec_rot_b1),
      .spec_rot_b2_i(spec_rot_b2),
      .spec_rot_b3_i(spec_rot_b3),
      .esp_rot_valid_i(esp_rot_valid),
      .esp_rot_op_i(esp_rot_op),
      .esp_rot_tag_i(esp_rot_tag),
      .esp_rot_shift_i(esp_rot_shift),
      .esp_rot_vsat_i(esp_rot_vsat),
      .esp_rot_a0_i(esp_rot_a0),
      .esp_rot_a1_i(esp_rot_a1),
      .esp_rot_b0_i(esp_rot_b0),
      .esp_rot_b1_i(esp_rot_b1),
      .esp_rot_b2_i(esp_rot_b2),
      .esp_rot_b3_i(esp_rot_b3),
      .rot_req_valid_o(rot_req_valid),
      .rot_req_op_o(rot_req_op),
      .rot_req_tag_o(rot_req_tag),
      .rot_req_shift_o(rot_req_shift),
      .rot_req_vsat_o(rot_req_vsat),
      .rot_req_a0_o(rot_req_a0),
      .rot_req_a1_o(rot_req_a1),
      .rot_req_b0_o(rot_req_b0),
      .rot_req_b1_o(rot_req_b1),
      .rot_req_b2_o(rot_req_b2),
      .rot_req_b3_o(rot_req_b3)
  );

  ej_top_cor_mux u_cor_mux (
      .clk(clk),
      .rst_n(rst_n_sync),
      .own_i(own),
      .jac_cor_valid_i(jac_cor_valid),
      .jac_cor_op_i(jac_cor_op),
      .jac_cor_tag_i(jac_cor_tag),
      .jac_cor_gain_i(jac_cor_gain),
      .jac_cor_x_i(jac_cor_x),
      .jac_cor_y_i(jac_cor_y),
      .jac_cor_z_i(jac_cor_z),
      .spec_cor_valid_i(spec_cor_valid),
      .spec_cor_op_i(spec_cor_op),
      .spec_cor_tag_i(spec_cor_tag),
      .spec_cor_gain_i(spec_cor_gain),
      .spec_cor_x_i(spec_cor_x),
      .spec_cor_y_i(spec_cor_y),
      .spec_cor_z_i(spec_cor_z),
      .esp_cor_valid_i(esp_cor_valid),
      .esp_cor_op_i(esp_cor_op),
      .esp_cor_tag_i(esp_cor_tag),
      .esp_cor_gain_i(esp_cor_gain),
      .esp_cor_x_i(esp_cor_x),
      .esp_cor_y_i(esp_cor_y),
      .esp_cor_z_i(esp_cor_z),
      .cor_req_valid_o(cor_req_valid),
      .cor_req_op_o(cor_req_op),
      .cor_req_tag_o(cor_req_tag),
      .cor_req_gain_o(cor_req_gain),
      .cor_req_x_o(cor_req_x),
      .cor_req_y_o(cor_req_y),
      .cor_req_z_o(cor_req_z)
  );

  ej_top_ms_mux u_ms_mux (
      .own_i(own),
      .cov_ms_a_wr_inject_i(cov_ms_a_wr_inject),
      .cov_ms_v_wr_inject_i(cov_ms_v_wr_inject),
      .cov_ms_a_wr_en_i(cov_ms_a_wr_en),
      .cov_ms_a_wr_col_i(cov_ms_a_wr_col),
      .cov_ms_a_wr_line_i(cov_ms_a_wr_line),
      .cov_ms_a_wr_half_i(cov_ms_a_wr_half),
      .cov_ms_a_wr_mask_i(cov_ms_a_wr_mask),
      .cov_ms_a_wr_data_i(cov_ms_a_wr_data),
      .cov_ms_v_wr_en_i(cov_ms_v_wr_en),
      .cov_ms_v_wr_col_i(cov_ms_v_wr_col),
      .cov_ms_v_wr_line_i(cov_ms_v_wr_line),
      .cov_ms_v_wr_half_i(cov_ms_v_wr_half),
      .cov_ms_v_wr_mask_i(cov_ms_v_wr_mask),
      .cov_ms_v_wr_data_i(cov_ms_v_wr_data),
      .jac_ms_a_rd_keep_i(jac_ms_a_rd_keep),
      .jac_ms_a_rd_off_i(jac_ms_a_rd_off),
      .jac_ms_v_rd_keep_i(jac_ms_v_rd_keep),
      .jac_ms_a_rd_en_i(jac_ms_a_rd_en),
      .jac_ms_a_rd_line_i(jac_ms_a_rd_line),
      .jac_ms_a_rd_half_i(jac_ms_a_rd_half),
      .jac_ms_a_wr_en_i(jac_ms_a_wr_en),
      .jac_ms_a_wr_line_i(jac_ms_a_wr_line),
      .jac_ms_a_wr_half_i(jac_ms_a_wr_half),
      .jac_ms_a_wr_mask_i(jac_ms_a_wr_mask),
      .jac_ms_a_wr_data_i(jac_ms_a_wr_data),
      .jac_ms_v_rd_en_i(jac_ms_v_rd_en),
      .jac_ms_v_rd_line_i(jac_ms_v_rd_line),
      .jac_ms_v_rd_half_i(jac_ms_v_rd_half),
      .jac_ms_v_wr_en_i(jac_ms_v_wr_en),
      .jac_ms_v_wr_line_i(jac_ms_v_wr_line),
      .jac_ms_v_wr_half_i(jac_ms_v_wr_half),
      .jac_ms_v_wr_mask_i(jac_ms_v_wr_mask),
      .jac_ms_v_wr_data_i(jac_ms_v_wr_data),
      .spec_ms_v_rd_keep_i(spec_ms_v_rd_keep),
      .spec_ms_v_rd_en_i(spec_ms_v_rd_en),
      .spec_ms_v_rd_col_i(spec_ms_v_rd_col),
      .spec_ms_v_rd_line_i(spec_ms_v_rd_line),
      .spec_ms_v_rd_half_i(spec_ms_v_rd_half),
      .esp_ms_v_rd_en_i(esp_ms_v_rd_en),
      .esp_ms_v_rd_line_i(esp_ms_v_rd_line),
      .esp_ms_v_rd_half_i(esp_ms_v_rd_half),
      .esp_ms_v_rd_keep_i(esp_ms_v_rd_keep),
      .esp_ms_rd_phase_i(esp_ms_rd_phase),
      .esp_ms_a_wr_en_i(esp_ms_a_wr_en),
      .esp_ms_a_wr_col_i(esp_ms_a_wr_col),
      .esp_ms_a_wr_line_i(esp_ms_a_wr_line),
      .esp_ms_a_wr_half_i(esp_ms_a_wr_half),
      .esp_ms_a_wr_mask_i(esp_ms_a_wr_mask),
      .esp_ms_a_wr_data_i(esp_ms_a_wr_data),
      .esp_ms_v_wr_en_i(esp_ms_v_wr_en),
      .esp_ms_v_wr_line_i(esp_ms_v_wr_line),
      .esp_ms_v_wr_half_i(esp_ms_v_wr_half),
      .esp_ms_v_wr_mask_i(esp_ms_v_wr_mask),
      .esp_ms_v_wr_data_i(esp_ms_v_wr_data),
      .ms_a_rd_keep_o(ms_a_rd_keep),
      .ms_a_rd_off_o(ms_a_rd_off),
      .ms_v_rd_keep_o(ms_v_rd_keep),
      .ms_v_rd_phase_o(ms_v_rd_phase),
      .ms_a_wr_inject_o(ms_a_wr_inject),
      .ms_v_wr_inject_o(ms_v_wr_inject),
      .ms_a_rd_en_o(ms_a_rd_en),
      .ms_a_rd_col_o(ms_a_rd_col),
      .ms_a_rd_line_o(ms_a_rd_line),
      .ms_a_rd_half_o(ms_a_rd_half),
      .ms_a_wr_en_o(ms_a_wr_en),
      .ms_a_wr_col_o(ms_a_wr_col),
      .ms_a_wr_line_o(ms_a_wr_line),
      .ms_a_wr_half_o(ms_a_wr_half),
      .ms_a_wr_mask_o(ms_a_wr_mask),
      .ms_a_wr_data_o(ms_a_wr_data),
      .ms_v_rd_en_o(ms_v_rd_en),
      .ms_v_rd_col_o(ms_v_rd_col),
      .ms_v_rd_line_o(ms_v_rd_line),
      .ms_v_rd_half_o(ms_v_rd_half),
      .ms_v_wr_en_o(ms_v_wr_en),
      .ms_v_wr_col_o(ms_v_wr_col),
      .ms_v_wr_line_o(ms_v_wr_line),
      .ms_v_wr_half_o(ms_v_wr_half),
      .ms_v_wr_mask_o(ms_v_wr_mask),
      .ms_v_wr_data_o(ms_v_wr_data)
  );

  ej_reg u_reg (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rst_live_i(rst_live),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq),
      .reg_enable_o(reg_enable),
      .reg_abort_o(reg_abort),
      .reg_thresh_o(reg_thresh),
      .reg_load_o(reg_load),
      .reg_starve_o(reg_starve),
      .reg_axi_cache_o(reg_axi_cache),
      .reg_axi_prot_o(reg_axi_prot),
      .reg_urg_base_o(reg_urg_base),
      .reg_urg_size_o(reg_urg_size),
      .reg_urg_prod_o(reg_urg_prod),
      .reg_nrm_base_o(reg_nrm_base),
      .reg_nrm_size_o(reg_nrm_size),
      .reg_nrm_prod_o(reg_nrm_prod),
      .reg_res_base_o(reg_res_base),
      .reg_res_size_o(reg_res_size),
      .reg_res_cons_o(reg_res_cons),
      .reg_ring_clear_o(reg_ring_clear),
      .reg_chmap_o(reg_chmap),
      .reg_chmap_pmax_o(reg_chmap_pmax),
      .reg_ly_o(reg_ly),
      .prep_cal_rd_en_i(prep_cal_rd_en),
      .prep_cal_rd_addr_i(prep_cal_rd_addr),
      .reg_cal_rd_data_o(reg_cal_rd_data),
      .jobq_urg_cons_i(jobq_urg_cons),
      .jobq_nrm_cons_i(jobq_nrm_cons),
      .jobq_busy_i(jobq_busy),
      .jobq_abort_i(jobq_abort),
      .jobq_abort_done_i(jobq_abort_done),
      .jobq_stopped_i(jobq_stopped),
      .res_prod_i(res_prod),
      .res_wr_err_i(res_wr_err),
      .res_wr_err_index_i(res_wr_err_index),
      .ms_perr_valid_i(ms_perr_valid),
      .ms_perr_field_i(ms_perr_field),
      .ms_perr_bank_i(ms_perr_bank),
      .ms_perr_word_i(ms_perr_word),
      .ms_perr_phase_i(ms_perr_phase),
      .cov_inject_done_i(cov_inject_done),
      .reg_inject_o(reg_inject)
  );

  ej_jobq u_jobq (
      .clk(clk),
      .rst_n(rst_n_sync),
      .reg_enable_i(reg_enable),
      .reg_abort_i(reg_abort),
      .reg_starve_i(reg_starve),
      .reg_urg_base_i(reg_urg_base),
      .reg_urg_size_i(reg_urg_size),
      .reg_urg_prod_i(reg_urg_prod),
      .reg_nrm_base_i(reg_nrm_base),
      .reg_nrm_size_i(reg_nrm_size),
      .reg_nrm_prod_i(reg_nrm_prod),
      .reg_ring_clear_i(reg_ring_clear[EJ_RING_CLR_NRM:EJ_RING_CLR_URG]),
      .reg_chmap_pmax_i(reg_chmap_pmax),
      .reg_ly_i(reg_ly),
      .jobq_urg_cons_o(jobq_urg_cons),
      .jobq_nrm_cons_o(jobq_nrm_cons),
      .jobq_busy_o(jobq_busy),
      .jobq_abort_o(jobq_abort),
      .jobq_abort_done_o(jobq_abort_done),
      .jobq_stopped_o(jobq_stopped),
      .jobq_desc_req_valid_o(jobq_desc_req_valid),
      .dma_desc_req_ready_i(dma_desc_req_ready),
      .jobq_desc_req_addr_o(jobq_desc_req_addr),
      .dma_desc_rsp_valid_i(dma_desc_rsp_valid),
      .dma_desc_rsp_data_i(dma_desc_rsp_data),
      .dma_desc_rsp_err_i(dma_desc_rsp_err),
      .jobq_snap_req_valid_o(jobq_snap_req_valid),
      .dma_snap_req_ready_i(dma_snap_req_ready),
      .jobq_snap_req_addr_o(jobq_snap_req_addr),
      .jobq_snap_req_beats_o(jobq_snap_req_beats),
      .jobq_snap_req_buf_o(jobq_snap_req_buf),
      .jobq_snap_req_snap_o(jobq_snap_req_snap),
      .dma_snap_done_valid_i(dma_snap_done_valid),
      .dma_snap_done_buf_i(dma_snap_done_buf),
      .dma_snap_done_err_i(dma_snap_done_err),
      .prep_buf_release_i(prep_buf_release),
      .prep_buf_release_id_i(prep_buf_release_id),
      .jobq_ctx_valid_o(jobq_ctx_valid),
      .prep_ctx_ready_i(prep_ctx_ready),
      .jobq_ctx_o(jobq_ctx),
      .res_rec_done_i(res_rec_done),
      .res_wr_err_i(res_wr_err)
  );

  ej_dma u_dma (
      .clk(clk),
      .rst_n(rst_n_sync),
      .axi_awid_o(awid),
      .axi_awaddr_o(awaddr),
      .axi_awlen_o(awlen),
      .axi_awsize_o(awsize),
      .axi_awburst_o(awburst),
      .axi_awlock_o(awlock),
      .axi_awcache_o(awcache),
      .axi_awprot_o(awprot),
      .axi_awqos_o(awqos),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(awready),
      .axi_wdata_o(wdata),
      .axi_wstrb_o(wstrb),
      .axi_wlast_o(wlast),
      .axi_wvalid_o(wvalid),
      .axi_wready_i(wready),
      .axi_bid_i(bid),
      .axi_bresp_i(bresp),
      .axi_bvalid_i(bvalid),
      .axi_bready_o(bready),
      .axi_arid_o(arid),
      .axi_araddr_o(araddr),
      .axi_arlen_o(arlen),
      .axi_arsize_o(arsize),
      .axi_arburst_o(arburst),
      .axi_arlock_o(arlock),
      .axi_arcache_o(arcache),
      .axi_arprot_o(arprot),
      .axi_arqos_o(arqos),
      .axi_arvalid_o(arvalid),
      .axi_arready_i(arready),
      .axi_rid_i(rid),
      .axi_rdata_i(rdata),
      .axi_rresp_i(rresp),
      .axi_rlast_i(rlast),
      .axi_rvalid_i(rvalid),
      .axi_rready_o(rready),
      .reg_axi_cache_i(reg_axi_cache),
      .reg_axi_prot_i(reg_axi_prot),
      .jobq_desc_req_valid_i(jobq_desc_req_valid),
      .dma_desc_req_ready_o(dma_desc_req_ready),
      .jobq_desc_req_addr_i(jobq_desc_req_addr),
      .dma_desc_rsp_valid_o(dma_desc_rsp_valid),
      .dma_desc_rsp_data_o(dma_desc_rsp_data),
      .dma_desc_rsp_err_o(dma_desc_rsp_err),
      .jobq_snap_req_valid_i(jobq_snap_req_valid),
      .dma_snap_req_ready_o(dma_snap_req_ready),
      .jobq_snap_req_addr_i(jobq_snap_req_addr),
      .jobq_snap_req_beats_i(jobq_snap_req_beats),
      .jobq_snap_req_buf_i(jobq_snap_req_buf),
      .jobq_snap_req_snap_i(jobq_snap_req_snap),
      .dma_snap_done_valid_o(dma_snap_done_valid),
      .dma_snap_done_buf_o(dma_snap_done_buf),
      .dma_snap_done_err_o(dma_snap_done_err),
      .jobq_abort_i(jobq_abort),
      .prep_snap_rd_en_i(prep_snap_rd_en),
      .prep_snap_rd_addr_i(prep_snap_rd_addr),
      .dma_snap_rd_data_o(dma_snap_rd_data),
      .res_rec_valid_i(res_rec_valid),
      .dma_rec_ready_o(dma_rec_ready),
      .res_rec_addr_i(res_rec_addr),
      .res_rec_data_i(res_rec_data),
      .dma_rec_done_valid_o(dma_rec_done_valid),
      .dma_rec_done_err_o(dma_rec_done_err)
  );

  ej_prep u_prep (
      .clk(clk),
      .rst_n(rst_n_sync),
      .jobq_ctx_valid_i(jobq_ctx_valid),
      .prep_ctx_ready_o(prep_ctx_ready),
      .jobq_ctx_i(jobq_ctx),
      .prep_ctx_valid_o(prep_ctx_valid),
      .cov_ctx_ready_i(cov_ctx_ready),
      .prep_ctx_o(prep_ctx),
      .prep_own_o(prep_own),
      .jobq_abort_i(jobq_abort),
      .own_i(own),
      .prep_snap_rd_en_o(prep_snap_rd_en),
      .prep_snap_rd_addr_o(prep_snap_rd_addr),
      .dma_snap_rd_data_i(dma_snap_rd_data),
      .prep_buf_release_o(prep_buf_release),
      .prep_buf_release_id_o(prep_buf_release_id),
      .reg_chmap_i(reg_chmap),
      .prep_cal_rd_en_o(prep_cal_rd_en),
      .prep_cal_rd_addr_o(prep_cal_rd_addr),
      .reg_cal_rd_data_i(reg_cal_rd_data),
      .prep_sat_clear_o(prep_sat_clear),
      .prep_snap_o(prep_snap),
      .prep_snap_valid_o(prep_snap_valid),
      .cov_snap_next_i(cov_snap_next),
      .spec_arm0_stop_i(spec_arm0_stop),
      .spec_pair_next_i(spec_pair_next),
      .spec_pair_snap_i(spec_pair_snap),
      .prep_rot_valid_o(prep_rot_valid),
      .prep_rot_op_o(prep_rot_op),
      .prep_rot_tag_o(prep_rot_tag),
      .prep_rot_shift_o(prep_rot_shift),
      .prep_rot_vsat_o(prep_rot_vsat),
      .prep_rot_a0_o(prep_rot_a0),
      .prep_rot_a1_o(prep_rot_a1),
      .prep_rot_b0_o(prep_rot_b0),
      .prep_rot_b1_o(prep_rot_b1),
      .prep_rot_b2_o(prep_rot_b2),
      .prep_rot_b3_o(prep_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1)
  );

  ej_cov u_cov (
      .clk(clk),
      .rst_n(rst_n_sync),
      .prep_ctx_valid_i(prep_ctx_valid),
      .cov_ctx_ready_o(cov_ctx_ready),
      .prep_ctx_i(prep_ctx),
      .cov_ctx_valid_o(cov_ctx_valid),
      .jac_ctx_ready_i(jac_ctx_ready),
      .cov_ctx_o(cov_ctx),
      .cov_own_o(cov_own),
      .jobq_abort_i(jobq_abort),
      .prep_snap_i(prep_snap),
      .prep_snap_valid_i(prep_snap_valid),
      .cov_snap_next_o(cov_snap_next),
      .reg_load_i(reg_load),
      .cov_rot_valid_o(cov_rot_valid),
      .cov_rot_op_o(cov_rot_op),
      .cov_rot_tag_o(cov_rot_tag),
      .cov_rot_shift_o(cov_rot_shift),
      .cov_rot_vsat_o(cov_rot_vsat),
      .cov_rot_a0_o(cov_rot_a0),
      .cov_rot_a1_o(cov_rot_a1),
      .cov_rot_b0_o(cov_rot_b0),
      .cov_rot_b1_o(cov_rot_b1),
      .cov_rot_b2_o(cov_rot_b2),
      .cov_rot_b3_o(cov_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1),
      .cov_ms_a_wr_en_o(cov_ms_a_wr_en),
      .cov_ms_a_wr_col_o(cov_ms_a_wr_col),
      .cov_ms_a_wr_line_o(cov_ms_a_wr_line),
      .cov_ms_a_wr_half_o(cov_ms_a_wr_half),
      .cov_ms_a_wr_mask_o(cov_ms_a_wr_mask),
      .cov_ms_a_wr_data_o(cov_ms_a_wr_data),
      .cov_ms_v_wr_en_o(cov_ms_v_wr_en),
      .cov_ms_v_wr_col_o(cov_ms_v_wr_col),
      .cov_ms_v_wr_line_o(cov_ms_v_wr_line),
      .cov_ms_v_wr_half_o(cov_ms_v_wr_half),
      .cov_ms_v_wr_mask_o(cov_ms_v_wr_mask),
      .cov_ms_v_wr_data_o(cov_ms_v_wr_data),
      .reg_inject_i(reg_inject),
      .cov_ms_a_wr_inject_o(cov_ms_a_wr_inject),
      .cov_ms_v_wr_inject_o(cov_ms_v_wr_inject),
      .cov_inject_done_o(cov_inject_done)
  );

  ej_jac u_jac (
      .clk(clk),
      .rst_n(rst_n_sync),
      .cov_ctx_valid_i(cov_ctx_valid),
      .jac_ctx_ready_o(jac_ctx_ready),
      .cov_ctx_i(cov_ctx),
      .esp_jac_valid_i(esp_jac_valid),
      .esp_jac_ctx_i(esp_jac_ctx),
      .jac_ctx_valid_o(jac_ctx_valid),
      .mdl_ctx_ready_i(mdl_ctx_ready),
      .jac_esp_valid_o(jac_esp_valid),
      .esp_jac_ready_i(esp_jac_ready),
      .jac_ctx_o(jac_ctx),
      .jac_own_o(jac_own),
      .jobq_abort_i(jobq_abort),
      .reg_thresh_i(reg_thresh),
      .jac_eig_o(jac_eig),
      .jac_eig_idx_o(jac_eig_idx),
      .jac_rot_valid_o(jac_rot_valid),
      .jac_rot_op_o(jac_rot_op),
      .jac_rot_tag_o(jac_rot_tag),
      .jac_rot_shift_o(jac_rot_shift),
      .jac_rot_vsat_o(jac_rot_vsat),
      .jac_rot_a0_o(jac_rot_a0),
      .jac_rot_a1_o(jac_rot_a1),
      .jac_rot_b0_o(jac_rot_b0),
      .jac_rot_b1_o(jac_rot_b1),
      .jac_rot_b2_o(jac_rot_b2),
      .jac_rot_b3_o(jac_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1),
      .jac_cor_valid_o(jac_cor_valid),
      .jac_cor_op_o(jac_cor_op),
      .jac_cor_tag_o(jac_cor_tag),
      .jac_cor_gain_o(jac_cor_gain),
      .jac_cor_x_o(jac_cor_x),
      .jac_cor_y_o(jac_cor_y),
      .jac_cor_z_o(jac_cor_z),
      .cor_valid_i(cor_valid),
      .cor_tag_i(cor_tag),
      .cor_x_i(cor_x),
      .cor_y_i(cor_y),
      .cor_z_i(cor_z),
      .cor_shift_i(cor_shift),
      .jac_ms_a_rd_en_o(jac_ms_a_rd_en),
      .jac_ms_a_rd_line_o(jac_ms_a_rd_line),
      .jac_ms_a_rd_half_o(jac_ms_a_rd_half),
      .ms_a_rd_data_i(ms_a_rd_data),
      .jac_ms_a_wr_en_o(jac_ms_a_wr_en),
      .jac_ms_a_wr_line_o(jac_ms_a_wr_line),
      .jac_ms_a_wr_half_o(jac_ms_a_wr_half),
      .jac_ms_a_wr_mask_o(jac_ms_a_wr_mask),
      .jac_ms_a_wr_data_o(jac_ms_a_wr_data),
      .jac_ms_v_rd_en_o(jac_ms_v_rd_en),
      .jac_ms_v_rd_line_o(jac_ms_v_rd_line),
      .jac_ms_v_rd_half_o(jac_ms_v_rd_half),
      .ms_v_rd_data_i(ms_v_rd_data),
      .jac_ms_v_wr_en_o(jac_ms_v_wr_en),
      .jac_ms_v_wr_line_o(jac_ms_v_wr_line),
      .jac_ms_v_wr_half_o(jac_ms_v_wr_half),
      .jac_ms_v_wr_mask_o(jac_ms_v_wr_mask),
      .jac_ms_v_wr_data_o(jac_ms_v_wr_data),
      .jac_ms_a_rd_keep_o(jac_ms_a_rd_keep),
      .jac_ms_a_rd_off_o(jac_ms_a_rd_off),
      .jac_ms_v_rd_keep_o(jac_ms_v_rd_keep),
      .ms_perr_valid_i(ms_perr_valid)
  );

  ej_mdl u_mdl (
      .clk(clk),
      .rst_n(rst_n_sync),
      .jac_ctx_valid_i(jac_ctx_valid),
      .mdl_ctx_ready_o(mdl_ctx_ready),
      .jac_ctx_i(jac_ctx),
      .mdl_ctx_valid_o(mdl_ctx_valid),
      .spec_ctx_ready_i(esp_ctx_ready),
      .mdl_ctx_o(mdl_ctx),
      .mdl_own_o(mdl_own),
      .jobq_abort_i(jobq_abort),
      .jac_eig_i(jac_eig),
      .jac_eig_idx_i(jac_eig_idx),
      .mdl_rot_valid_o(mdl_rot_valid),
      .mdl_rot_op_o(mdl_rot_op),
      .mdl_rot_tag_o(mdl_rot_tag),
      .mdl_rot_shift_o(mdl_rot_shift),
      .mdl_rot_vsat_o(mdl_rot_vsat),
      .mdl_rot_a0_o(mdl_rot_a0),
      .mdl_rot_a1_o(mdl_rot_a1),
      .mdl_rot_b0_o(mdl_rot_b0),
      .mdl_rot_b1_o(mdl_rot_b1),
      .mdl_rot_b2_o(mdl_rot_b2),
      .mdl_rot_b3_o(mdl_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1)
  );

  ej_esp u_esp (
      .clk(clk),
      .rst_n(rst_n_sync),
      .mdl_ctx_valid_i(mdl_ctx_valid),
      .esp_ctx_ready_o(esp_ctx_ready),
      .mdl_ctx_i(mdl_ctx),
      .esp_ctx_valid_o(esp_ctx_valid),
      .spec_ctx_ready_i(spec_ctx_ready),
      .esp_ctx_o(esp_ctx),
      .esp_jac_valid_o(esp_jac_valid),
      .jac_ctx_ready_i(jac_ctx_ready),
      .esp_jac_ctx_o(esp_jac_ctx),
      .jac_esp_valid_i(jac_esp_valid),
      .esp_jac_ready_o(esp_jac_ready),
      .jac_ctx_i(jac_ctx),
      .jac_eig_idx_i(jac_eig_idx),
      .esp_own_o(esp_own),
      .jobq_abort_i(jobq_abort),
      .ms_perr_valid_i(ms_perr_valid),
      .esp_rot_valid_o(esp_rot_valid),
      .esp_rot_op_o(esp_rot_op),
      .esp_rot_tag_o(esp_rot_tag),
      .esp_rot_shift_o(esp_rot_shift),
      .esp_rot_vsat_o(esp_rot_vsat),
      .esp_rot_a0_o(esp_rot_a0),
      .esp_rot_a1_o(esp_rot_a1),
      .esp_rot_b0_o(esp_rot_b0),
      .esp_rot_b1_o(esp_rot_b1),
      .esp_rot_b2_o(esp_rot_b2),
      .esp_rot_b3_o(esp_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1),
      .esp_cor_valid_o(esp_cor_valid),
      .esp_cor_op_o(esp_cor_op),
      .esp_cor_tag_o(esp_cor_tag),
      .esp_cor_gain_o(esp_cor_gain),
      .esp_cor_x_o(esp_cor_x),
      .esp_cor_y_o(esp_cor_y),
      .esp_cor_z_o(esp_cor_z),
      .cor_valid_i(cor_valid),
      .cor_tag_i(cor_tag),
      .cor_x_i(cor_x),
      .cor_y_i(cor_y),
      .cor_z_i(cor_z),
      .esp_ms_v_rd_en_o(esp_ms_v_rd_en),
      .esp_ms_v_rd_line_o(esp_ms_v_rd_line),
      .esp_ms_v_rd_half_o(esp_ms_v_rd_half),
      .esp_ms_v_rd_keep_o(esp_ms_v_rd_keep),
      .esp_ms_rd_phase_o(esp_ms_rd_phase),
      .ms_v_rd_data_i(ms_v_rd_data),
      .esp_ms_a_wr_en_o(esp_ms_a_wr_en),
      .esp_ms_a_wr_col_o(esp_ms_a_wr_col),
      .esp_ms_a_wr_line_o(esp_ms_a_wr_line),
      .esp_ms_a_wr_half_o(esp_ms_a_wr_half),
      .esp_ms_a_wr_mask_o(esp_ms_a_wr_mask),
      .esp_ms_a_wr_data_o(esp_ms_a_wr_data),
      .esp_ms_v_wr_en_o(esp_ms_v_wr_en),
      .esp_ms_v_wr_line_o(esp_ms_v_wr_line),
      .esp_ms_v_wr_half_o(esp_ms_v_wr_half),
      .esp_ms_v_wr_mask_o(esp_ms_v_wr_mask),
      .esp_ms_v_wr_data_o(esp_ms_v_wr_data)
  );

  ej_spec u_spec (
      .clk(clk),
      .rst_n(rst_n_sync),
      .mdl_ctx_valid_i(esp_ctx_valid),
      .spec_ctx_ready_o(spec_ctx_ready),
      .mdl_ctx_i(esp_ctx),
      .spec_ctx_valid_o(spec_ctx_valid),
      .res_ctx_ready_i(res_ctx_ready),
      .spec_ctx_o(spec_ctx),
      .spec_ctx_hold_o(spec_ctx_hold),
      .spec_own_o(spec_own),
      .jobq_abort_i(jobq_abort),
      .rot_sat_count_i(rot_sat_count),
      .spec_rot_valid_o(spec_rot_valid),
      .spec_rot_op_o(spec_rot_op),
      .spec_rot_tag_o(spec_rot_tag),
      .spec_rot_shift_o(spec_rot_shift),
      .spec_rot_vsat_o(spec_rot_vsat),
      .spec_rot_a0_o(spec_rot_a0),
      .spec_rot_a1_o(spec_rot_a1),
      .spec_rot_b0_o(spec_rot_b0),
      .spec_rot_b1_o(spec_rot_b1),
      .spec_rot_b2_o(spec_rot_b2),
      .spec_rot_b3_o(spec_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1),
      .spec_cor_valid_o(spec_cor_valid),
      .spec_cor_op_o(spec_cor_op),
      .spec_cor_tag_o(spec_cor_tag),
      .spec_cor_gain_o(spec_cor_gain),
      .spec_cor_x_o(spec_cor_x),
      .spec_cor_y_o(spec_cor_y),
      .spec_cor_z_o(spec_cor_z),
      .cor_valid_i(cor_valid),
      .cor_tag_i(cor_tag),
      .cor_x_i(cor_x),
      .cor_y_i(cor_y),
      .cor_z_i(cor_z),
      .cor_shift_i(cor_shift),
      .spec_ms_v_rd_en_o(spec_ms_v_rd_en),
      .spec_ms_v_rd_col_o(spec_ms_v_rd_col),
      .spec_ms_v_rd_line_o(spec_ms_v_rd_line),
      .spec_ms_v_rd_half_o(spec_ms_v_rd_half),
      .ms_v_rd_data_i(ms_v_rd_data),
      .spec_ms_v_rd_keep_o(spec_ms_v_rd_keep),
      .ms_perr_valid_i(ms_perr_valid),
      .spec_arm0_stop_o(spec_arm0_stop),
      .spec_pair_next_o(spec_pair_next),
      .spec_pair_snap_o(spec_pair_snap),
      .prep_snap_i(prep_snap),
      .prep_snap_valid_i(prep_snap_valid)
  );

  ej_res u_res (
      .clk(clk),
      .rst_n(rst_n_sync),
      .spec_ctx_valid_i(spec_ctx_valid),
      .res_ctx_ready_o(res_ctx_ready),
      .spec_ctx_i(spec_ctx),
      .spec_ctx_hold_i(spec_ctx_hold),
      .reg_res_base_i(reg_res_base),
      .reg_res_size_i(reg_res_size),
      .reg_res_cons_i(reg_res_cons),
      .reg_ring_clear_i(reg_ring_clear[EJ_RING_CLR_RES]),
      .res_prod_o(res_prod),
      .res_rec_valid_o(res_rec_valid),
      .dma_rec_ready_i(dma_rec_ready),
      .res_rec_addr_o(res_rec_addr),
      .res_rec_data_o(res_rec_data),
      .dma_rec_done_valid_i(dma_rec_done_valid),
      .dma_rec_done_err_i(dma_rec_done_err),
      .res_rec_done_o(res_rec_done),
      .res_wr_err_o(res_wr_err),
      .res_wr_err_index_o(res_wr_err_index)
  );

  ej_rot u_rot (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rot_valid_i(rot_req_valid),
      .rot_op_i(rot_req_op),
      .rot_tag_i(rot_req_tag),
      .rot_shift_i(rot_req_shift),
      .rot_vsat_i(rot_req_vsat),
      .rot_a0_i(rot_req_a0),
      .rot_a1_i(rot_req_a1),
      .rot_b0_i(rot_req_b0),
      .rot_b1_i(rot_req_b1),
      .rot_b2_i(rot_req_b2),
      .rot_b3_i(rot_req_b3),
      .rot_sat_clear_i(prep_sat_clear),
      .rot_valid_o(rot_valid),
      .rot_tag_o(rot_tag),
      .rot_r0_o(rot_r0),
      .rot_r1_o(rot_r1),
      .rot_acc0_o(rot_acc0),
      .rot_acc1_o(rot_acc1),
      .rot_sat_count_o(rot_sat_count)
  );

  ej_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n_sync),
      .cor_valid_i(cor_req_valid),
      .cor_op_i(cor_req_op),
      .cor_tag_i(cor_req_tag),
      .cor_gain_i(cor_req_gain),
      .cor_x_i(cor_req_x),
      .cor_y_i(cor_req_y),
      .cor_z_i(cor_req_z),
      .cor_valid_o(cor_valid),
      .cor_tag_o(cor_tag),
      .cor_x_o(cor_x),
      .cor_y_o(cor_y),
      .cor_z_o(cor_z),
      .cor_shift_o(cor_shift)
  );

  ej_mstore u_mstore (
      .clk(clk),
      .rst_n(rst_n_sync),
      .ms_a_rd_en_i(ms_a_rd_en),
      .ms_a_rd_col_i(ms_a_rd_col),
      .ms_a_rd_line_i(ms_a_rd_line),
      .ms_a_rd_half_i(ms_a_rd_half),
      .ms_a_rd_data_o(ms_a_rd_data),
      .ms_a_wr_en_i(ms_a_wr_en),
      .ms_a_wr_col_i(ms_a_wr_col),
      .ms_a_wr_line_i(ms_a_wr_line),
      .ms_a_wr_half_i(ms_a_wr_half),
      .ms_a_wr_mask_i(ms_a_wr_mask),
      .ms_a_wr_data_i(ms_a_wr_data),
      .ms_v_rd_en_i(ms_v_rd_en),
      .ms_v_rd_col_i(ms_v_rd_col),
      .ms_v_rd_line_i(ms_v_rd_line),
      .ms_v_rd_half_i(ms_v_rd_half),
      .ms_v_rd_data_o(ms_v_rd_data),
      .ms_v_wr_en_i(ms_v_wr_en),
      .ms_v_wr_col_i(ms_v_wr_col),
      .ms_v_wr_line_i(ms_v_wr_line),
      .ms_v_wr_half_i(ms_v_wr_half),
      .ms_v_wr_mask_i(ms_v_wr_mask),
      .ms_v_wr_data_i(ms_v_wr_data),
      .ms_a_rd_keep_i(ms_a_rd_keep),
      .ms_a_rd_off_i(ms_a_rd_off),
      .ms_v_rd_keep_i(ms_v_rd_keep),
      .ms_v_rd_phase_i(ms_v_rd_phase),
      .ms_a_wr_inject_i(ms_a_wr_inject),
      .ms_v_wr_inject_i(ms_v_wr_inject),
      .ms_perr_valid_o(ms_perr_valid),
      .ms_perr_field_o(ms_perr_field),
      .ms_perr_bank_o(ms_perr_bank),
      .ms_perr_word_o(ms_perr_word),
      .ms_perr_phase_o(ms_perr_phase)
  );

endmodule
