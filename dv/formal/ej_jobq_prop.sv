module ej_jobq_prop #(
    parameter BOUNDED = 0,
    parameter UNITS = 0
) (
    clk,
    rst_n,
    reg_enable_i,
    reg_abort_i,
    reg_starve_i,
    reg_urg_prod_i,
    reg_nrm_prod_i,
    reg_ring_clear_i,
    reg_res_clear_i,
    reg_res_cons_i,
    reg_chmap_pmax_i,
    reg_ly_i,
    dma_desc_req_ready_i,
    dma_desc_rsp_valid_i,
    dma_desc_rsp_data_i,
    dma_desc_rsp_err_i,
    dma_snap_req_ready_i,
    dma_snap_done_valid_i,
    dma_snap_done_buf_i,
    dma_snap_done_err_i,
    prep_buf_release_i,
    prep_buf_release_id_i,
    chain_take_i,
    chain_give_i,
    chain_abort_i,
    chain_store_error_i,
    chain_result_i,
    unit_go_i,
    chain_method_i,
    chain_kbig_i,
    dma_rec_ready_i,
    dma_rec_done_valid_i,
    dma_rec_done_err_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"
  `include "ej_regmap.vh"

  input logic clk;
  input logic rst_n;
  input logic reg_enable_i;
  input logic reg_abort_i;
  input logic [7:0] reg_starve_i;
  input logic [EJ_RING_IDX_W-1:0] reg_urg_prod_i;
  input logic [EJ_RING_IDX_W-1:0] reg_nrm_prod_i;
  input logic [1:0] reg_ring_clear_i;
  input logic reg_res_clear_i;
  input logic [EJ_RING_IDX_W-1:0] reg_res_cons_i;
  input logic [EJ_CH_MAX * EJ_CH_W-1:0] reg_chmap_pmax_i;
  input logic [EJ_L_W-1:0] reg_ly_i;
  input logic dma_desc_req_ready_i;
  input logic dma_desc_rsp_valid_i;
  input logic [EJ_DESC_W-1:0] dma_desc_rsp_data_i;
  input logic dma_desc_rsp_err_i;
  input logic dma_snap_req_ready_i;
  input logic dma_snap_done_valid_i;
  input logic dma_snap_done_buf_i;
  input logic dma_snap_done_err_i;
  input logic prep_buf_release_i;
  input logic prep_buf_release_id_i;
  input logic chain_take_i;
  input logic chain_give_i;
  input logic chain_abort_i;
  input logic chain_store_error_i;
  input logic [EJ_CTX_W-1:0] chain_result_i;
  input logic [EJ_OWN_W-1:0] unit_go_i;
  input logic chain_method_i;
  input logic chain_kbig_i;
  input logic dma_rec_ready_i;
  input logic dma_rec_done_valid_i;
  input logic dma_rec_done_err_i;

  // smallest rings that wrap, ring named by address
  localparam [EJ_RING_SIZE_W-1:0] RING_SIZE = 2;
  localparam [EJ_ADDR_W-1:0] NRM_BASE = 0;
  localparam [EJ_ADDR_W-1:0] URG_BASE = 1 << 20;
  localparam RING_BIT = 20;
  localparam INDEX_LSB = 5;
  localparam [EJ_ADDR_W-1:0] RES_BASE = 0;
  localparam CHAIN_DEPTH = 2;
  localparam SEQ_W = 3;
  localparam FLIGHT_W = 3;
  localparam TAG_W = 32;
  localparam CHAIN_JOBS = UNITS ? 1 : CHAIN_DEPTH;
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = 1 + CHAIN_JOBS + 1;

  logic [EJ_RING_IDX_W-1:0] jobq_urg_cons_o;
  logic [EJ_RING_IDX_W-1:0] jobq_nrm_cons_o;
  logic jobq_busy_o;
  logic jobq_abort_o;
  logic jobq_abort_done_o;
  logic jobq_stopped_o;
  logic jobq_desc_req_valid_o;
  logic [EJ_ADDR_W-1:0] jobq_desc_req_addr_o;
  logic jobq_snap_req_valid_o;
  logic [EJ_ADDR_W-1:0] jobq_snap_req_addr_o;
  logic [EJ_SNAP_WORD_W:0] jobq_snap_req_beats_o;
  logic jobq_snap_req_buf_o;
  logic [EJ_SNAP_IDX_W-1:0] jobq_snap_req_snap_o;
  logic jobq_ctx_valid_o;
  logic prep_ctx_ready_i;
  logic [EJ_CTX_W-1:0] jobq_ctx_o;
  logic spec_ctx_valid_i;
  logic res_ctx_ready_o;
  logic [EJ_CTX_W-1:0] spec_ctx_i;
  // the hold flag that ej_spec decodes from the same fields
  wire spec_ctx_hold_i = (spec_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK) &&
      (spec_ctx_i[EJ_X_ALT_M_LSB+:EJ_M_W] != 0) && !spec_ctx_i[EJ_X_ARM_LSB] &&
      !spec_ctx_i[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL];
  logic [EJ_RING_IDX_W-1:0] res_prod_o;
  logic res_rec_valid_o;
  logic [EJ_ADDR_W-1:0] res_rec_addr_o;
  logic [EJ_REC_W-1:0] res_rec_data_o;
  logic res_rec_done_o;
  logic res_wr_err_o;
  logic [EJ_RING_IDX_W-1:0] res_wr_err_index_o;

  ej_jobq u_jobq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_enable_i         (reg_enable_i),
      .reg_abort_i          (reg_abort_i),
      .reg_starve_i         (reg_starve_i),
      .reg_urg_base_i       (URG_BASE),
      .reg_urg_size_i       (RING_SIZE),
      .reg_urg_prod_i       (reg_urg_prod_i),
      .reg_nrm_base_i       (NRM_BASE),
      .reg_nrm_size_i       (RING_SIZE),
      .reg_nrm_prod_i       (reg_nrm_prod_i),
      .reg_ring_clear_i     (reg_ring_clear_i),
      .reg_chmap_pmax_i     (reg_chmap_pmax_i),
      .reg_ly_i             (reg_ly_i),
      .jobq_urg_cons_o      (jobq_urg_cons_o),
      .jobq_nrm_cons_o      (jobq_nrm_cons_o),
      .jobq_busy_o          (jobq_busy_o),
      .jobq_abort_o         (jobq_abort_o),
      .jobq_abort_done_o    (jobq_abort_done_o),
      .jobq_stopped_o       (jobq_stopped_o),
      .jobq_desc_req_valid_o(jobq_desc_req_valid_o),
      .dma_desc_req_ready_i (dma_desc_req_ready_i),
      .jobq_desc_req_addr_o (jobq_desc_req_addr_o),
      .dma_desc_rsp_valid_i (dma_desc_rsp_valid_i),
      .dma_desc_rsp_data_i  (dma_desc_rsp_data_i),
      .dma_desc_rsp_err_i   (dma_desc_rsp_err_i),
      .jobq_snap_req_valid_o(jobq_snap_req_valid_o),
      .dma_snap_req_ready_i (dma_snap_req_ready_i),
      .jobq_snap_req_addr_o (jobq_snap_req_addr_o),
      .jobq_snap_req_beats_o(jobq_snap_req_beats_o),
      .jobq_snap_req_buf_o  (jobq_snap_req_buf_o),
      .jobq_snap_req_snap_o (jobq_snap_req_snap_o),
      .dma_snap_done_valid_i(dma_snap_done_valid_i),
      .dma_snap_done_buf_i  (dma_snap_done_buf_i),
      .dma_snap_done_err_i  (dma_snap_done_err_i),
      .prep_buf_release_i   (prep_buf_release_i),
      .prep_buf_release_id_i(prep_buf_release_id_i),
      .jobq_ctx_valid_o     (jobq_ctx_valid_o),
      .prep_ctx_ready_i     (prep_ctx_ready_i),
      .jobq_ctx_o           (jobq_ctx_o),
      .res_rec_done_i       (res_rec_done_o),
      .res_wr_err_i         (res_wr_err_o)
  );

  ej_res u_res (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spec_ctx_valid_i    (spec_ctx_valid_i),
      .res_ctx_ready_o     (res_ctx_ready_o),
      .spec_ctx_i          (spec_ctx_i),
      .spec_ctx_hold_i     (spec_ctx_hold_i),
      .reg_res_base_i      (RES_BASE),
      .reg_res_size_i      (RING_SIZE),
      .reg_res_cons_i      (reg_res_cons_i),
      .reg_ring_clear_i    (reg_res_clear_i),
      .res_prod_o          (res_prod_o),
      .res_rec_valid_o     (res_rec_valid_o),
      .dma_rec_ready_i     (dma_rec_ready_i),
      .res_rec_addr_o      (res_rec_addr_o),
      .res_rec_data_o      (res_rec_data_o),
      .dma_rec_done_valid_i(dma_rec_done_valid_i),
      .dma_rec_done_err_i  (dma_rec_done_err_i),
      .res_rec_done_o      (res_rec_done_o),
      .res_wr_err_o        (res_wr_err_o),
      .res_wr_err_index_o  (res_wr_err_index_o)
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // handshakes
  logic desc_accept;
  logic snap_accept;
  logic ctx_out;
  logic ctx_in;
  logic rec_take;

  assign desc_accept = jobq_desc_req_valid_o && dma_desc_req_ready_i;
  assign snap_accept = jobq_snap_req_valid_o && dma_snap_req_ready_i;
  assign ctx_out = jobq_ctx_valid_o && prep_ctx_ready_i;
  assign ctx_in = spec_ctx_valid_i && res_ctx_ready_o;
  assign rec_take = res_rec_valid_o && dma_rec_ready_i;

  // bus replies and ring indices
  logic desc_open_q;
  logic [3:0] snap_open_q;
  logic snap_buf_q;
  logic rec_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_open_q <= 1'b0;
      snap_open_q <= '0;
      snap_buf_q  <= 1'b0;
      rec_open_q  <= 1'b0;
    end else begin
      if (desc_accept) desc_open_q <= 1'b1;
      else if (dma_desc_rsp_valid_i) desc_open_q <= 1'b0;
      snap_open_q <= snap_open_q + {3'b000, snap_accept} - {3'b000, dma_snap_done_valid_i};
      if (snap_accept) snap_buf_q <= jobq_snap_req_buf_o;
      if (rec_take) rec_open_q <= 1'b1;
      else if (dma_rec_done_valid_i) rec_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (dma_desc_rsp_valid_i) assume (desc_open_q);
      if (dma_snap_done_valid_i) assume (snap_open_q != 0 && dma_snap_done_buf_i == snap_buf_q);
      if (dma_rec_done_valid_i) assume (rec_open_q);
    end
    assume (reg_urg_prod_i < RING_SIZE);
    assume (reg_nrm_prod_i < RING_SIZE);
    assume (reg_res_cons_i < RING_SIZE);
    assume (reg_ly_i <= EJ_LY_MAX);
  end

  // sequence numbers in the low tag bits
  logic [SEQ_W-1:0] accept_seq_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic [SEQ_W-1:0] write_seq_q;
  logic exp_ring_q;
  logic [EJ_RING_IDX_W-1:0] exp_index_q;

  always_comb begin
    if (rst_n && dma_desc_rsp_valid_i) begin
      assume (dma_desc_rsp_data_i[EJ_D_TAG_LSB+:SEQ_W] == accept_seq_q - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seq_q <= '0;
      out_seq_q <= '0;
      write_seq_q <= '0;
      exp_ring_q <= 1'b0;
      exp_index_q <= '0;
    end else begin
      if (desc_accept) begin
        accept_seq_q <= accept_seq_q + 1'b1;
        exp_ring_q   <= jobq_desc_req_addr_o[RING_BIT];
        exp_index_q  <= jobq_desc_req_addr_o[INDEX_LSB+:EJ_RING_IDX_W];
      end
      if (ctx_out) out_seq_q <= out_seq_q + 1'b1;
      if (rec_take) write_seq_q <= write_seq_q + 1'b1;
    end
  end

  logic [TAG_W-1:0] out_tag;
  logic [EJ_CODE_W-1:0] out_code;

  logic out_two_d;

  assign out_tag   = jobq_ctx_o[EJ_X_TAG_LSB+:TAG_W];
  assign out_code  = jobq_ctx_o[EJ_X_CODE_LSB+:EJ_CODE_W];
  assign out_two_d = jobq_ctx_o[EJ_X_ALT_M_LSB+:EJ_M_W] != 0;

  // In-order chain that may abort a job or end it on a parity error, which
  // takes precedence. A 2-D job leaves it as arm 0 and then arm 1, unless arm 0
  // ends the job with a code that is not OK or with ZERO_SIGNAL.
  localparam MARK_W = SEQ_W + 1;
  localparam STATUS_W = 8;
  localparam [EJ_FLAG_W-1:0] ARM0_FLAGS = (1 << EJ_FLAG_SWEEP_CAP) | (1 << EJ_FLAG_FEWER_PEAKS);

  logic [1:0] chain_count_q;
  logic [TAG_W-1:0] chain_tag_q[CHAIN_DEPTH];
  logic [EJ_CODE_W-1:0] chain_code_q[CHAIN_DEPTH];
  logic chain_ring_q[CHAIN_DEPTH];
  logic [EJ_RING_IDX_W-1:0] chain_index_q[CHAIN_DEPTH];
  logic chain_two_d_q[CHAIN_DEPTH];
  logic arm1_q;
  logic [EJ_FLAG_W-1:0] arm0_flag_q;
  logic [EJ_CODE_W-1:0] chain_code;
  logic [EJ_FLAG_W-1:0] chain_flag;
  logic [MARK_W-1:0] chain_mark;
  logic ctx_last;
  logic job_out;

  logic unit_prep_ready;
  logic unit_spec_valid;
  logic [EJ_CODE_W-1:0] unit_spec_code;

  assign prep_ctx_ready_i = UNITS ? unit_prep_ready : chain_take_i && (chain_count_q < CHAIN_DEPTH);
  assign spec_ctx_valid_i = UNITS ? unit_spec_valid : chain_give_i && (chain_count_q != 0);
  assign chain_code = UNITS ? unit_spec_code : (chain_code_q[0] != EJ_CODE_OK) ? chain_code_q[0] :
      chain_store_error_i ? EJ_CODE_STORE_ERROR : chain_abort_i ? EJ_CODE_ABORTED : EJ_CODE_OK;
  assign chain_flag = chain_result_i[EJ_X_FLAG_LSB+:EJ_FLAG_W];
  assign chain_mark = {arm1_q, chain_tag_q[0][SEQ_W-1:0]};
  assign ctx_last = !chain_two_d_q[0] || arm1_q || chain_code != EJ_CODE_OK ||
      chain_flag[EJ_FLAG_ZERO_SIGNAL];
  assign job_out = ctx_in && ctx_last;

  // The sweep count, exponent and noise of each arm carry the arm and the
  // sequence number of its job, so a record shows where its fields came from.
  always_comb begin
    spec_ctx_i = chain_result_i;
    spec_ctx_i[EJ_X_TAG_LSB+:TAG_W] = chain_tag_q[0];
    spec_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] = chain_code;
    spec_ctx_i[EJ_X_RING_LSB] = chain_ring_q[0];
    spec_ctx_i[EJ_X_INDEX_LSB+:EJ_RING_IDX_W] = chain_index_q[0];
    spec_ctx_i[EJ_X_ARM_LSB] = arm1_q;
    if (!chain_two_d_q[0]) spec_ctx_i[EJ_X_ALT_M_LSB+:EJ_M_W] = '0;
    spec_ctx_i[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] = chain_mark;
    spec_ctx_i[EJ_X_EXP_LSB+:MARK_W] = chain_mark;
    spec_ctx_i[EJ_X_NOISE_LSB+:MARK_W] = chain_mark;
  end

  // both arm contexts of a 2-D job keep the other arm's M
  always_comb begin
    assume (chain_result_i[EJ_X_ALT_M_LSB+:EJ_M_W] != 0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_count_q <= '0;
      arm1_q <= 1'b0;
    end else begin
      chain_count_q <= chain_count_q + {1'b0, ctx_out} - {1'b0, job_out};
      if (job_out) arm1_q <= 1'b0;
      else if (ctx_in) arm1_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_in && !ctx_last) arm0_flag_q <= chain_flag & ARM0_FLAGS;
  end

  // entry for the incoming job
  logic chain_slot;

  assign chain_slot = (chain_count_q == 2'd2) || (chain_count_q == 2'd1 && !job_out);

  always_ff @(posedge clk) begin
    if (job_out) begin
      chain_tag_q[0]   <= chain_tag_q[1];
      chain_code_q[0]  <= chain_code_q[1];
      chain_ring_q[0]  <= chain_ring_q[1];
      chain_index_q[0] <= chain_index_q[1];
      chain_two_d_q[0] <= chain_two_d_q[1];
    end
    if (ctx_out && !chain_slot) begin
      chain_tag_q[0]   <= out_tag;
      chain_code_q[0]  <= out_code;
      chain_ring_q[0]  <= jobq_ctx_o[EJ_X_RING_LSB];
      chain_index_q[0] <= jobq_ctx_o[EJ_X_INDEX_LSB+:EJ_RING_IDX_W];
      chain_two_d_q[0] <= out_two_d;
    end
    if (ctx_out && chain_slot) begin
      chain_tag_q[1]   <= out_tag;
      chain_code_q[1]  <= out_code;
      chain_ring_q[1]  <= jobq_ctx_o[EJ_X_RING_LSB];
      chain_index_q[1] <= jobq_ctx_o[EJ_X_INDEX_LSB+:EJ_RING_IDX_W];
      chain_two_d_q[1] <= out_two_d;
    end
  end

  // jobs held by each stage
  logic fetch_q;
  logic format_q;
  logic write_q;
  logic report_q;
  logic [FLIGHT_W-1:0] in_flight;
  logic [FLIGHT_W-1:0] unwritten;
  logic [TAG_W-1:0] rec_tag_q;
  logic [STATUS_W-1:0] rec_status_q;
  logic rec_arm1_q;
  logic [STATUS_W-1:0] chain_status;

  assign unwritten = {2'b00, fetch_q} + {1'b0, chain_count_q} + {2'b00, format_q};
  assign in_flight = unwritten + {2'b00, write_q} + {2'b00, report_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q  <= 1'b0;
      format_q <= 1'b0;
      write_q  <= 1'b0;
      report_q <= 1'b0;
    end else begin
      if (desc_accept) fetch_q <= 1'b1;
      else if (ctx_out) fetch_q <= 1'b0;
      if (job_out) format_q <= 1'b1;
      else if (rec_take) format_q <= 1'b0;
      if (rec_take) write_q <= 1'b1;
      else if (dma_rec_done_valid_i) write_q <= 1'b0;
      report_q <= dma_rec_done_valid_i;
    end
  end

  // status of the record, flags and the 2-D marks only with code OK
  always_comb begin
    chain_status = '0;
    chain_status[EJ_ST_CODE_LSB+:EJ_CODE_W] = chain_code;
    if (chain_code == EJ_CODE_OK) begin
      chain_status[EJ_ST_FLAG_LSB+:EJ_FLAG_W] = chain_flag | (arm1_q ? arm0_flag_q : '0);
      chain_status[EJ_ST_WEAK_PAIR_BIT] = arm1_q && chain_result_i[EJ_X_WEAK_PAIR_LSB];
      chain_status[EJ_ST_TWO_D_BIT] = chain_two_d_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (job_out) begin
      rec_tag_q <= (chain_code_q[0] == EJ_CODE_DESC_ERROR) ?
          {chain_ring_q[0], {(TAG_W - EJ_RING_IDX_W - 1) {1'b0}}, chain_index_q[0]} :
          chain_tag_q[0];
      rec_status_q <= chain_status;
      rec_arm1_q <= arm1_q;
    end
  end

  logic [TAG_W-1:0] rec_tag;
  logic [EJ_CODE_W-1:0] rec_code;
  logic [STATUS_W-1:0] rec_status;
  logic [MARK_W-1:0] rec_x_mark;
  logic [MARK_W-1:0] rec_y_mark;

  assign rec_tag = res_rec_data_o[EJ_R_TAG_LSB+:TAG_W];
  assign rec_code = res_rec_data_o[EJ_R_STATUS_LSB+EJ_ST_CODE_LSB+:EJ_CODE_W];
  assign rec_status = res_rec_data_o[EJ_R_STATUS_LSB+:STATUS_W];
  assign rec_x_mark = {1'b0, rec_tag[SEQ_W-1:0]};
  assign rec_y_mark = {1'b1, rec_tag[SEQ_W-1:0]};

  // one job per stage, one held arm 0, that of the oldest job in the chain
  always_comb begin
    if (rst_n) begin
      if (desc_accept) assert (!fetch_q);
      if (ctx_out) assert (fetch_q);
      if (job_out) assert (!format_q && !write_q);
      if (rec_take) assert (format_q);
      assert (res_rec_done_o == report_q);
      assert (u_res.held_q == arm1_q);
      if (arm1_q) begin
        assert (chain_count_q != 0 && chain_two_d_q[0] && chain_code_q[0] == EJ_CODE_OK);
        assert (u_res.held_sweeps_q == {1'b0, chain_tag_q[0][SEQ_W-1:0]});
        assert (u_res.held_flag_q == arm0_flag_q);
      end
    end
  end

  // snapshot requests of the job held by ej_jobq
  localparam REACH_W = EJ_ADDR_W + 2;

  logic [REACH_W-1:0] snap_addr_q;
  logic [REACH_W-1:0] snap_next_q;
  logic [REACH_W-1:0] stride_reach;
  logic [EJ_STRIDE_W-1:0] stride_q;
  logic [EJ_D_NX_W-1:0] nx_q;
  logic [EJ_SNAP_WORD_W:0] beats_q;
  logic [EJ_D_BYTE_W-1:0] my_q;
  logic [EJ_L_W-1:0] ly_q;
  logic [3:0] issued_q;
  logic job_buf_q;
  logic snap_err_q;
  logic abort_seen_q;
  logic [EJ_D_BYTE_W-1:0] desc_l;
  logic [EJ_D_BYTE_W-1:0] desc_my;
  logic [EJ_D_BYTE_W:0] desc_channels;

  // a 2-D snapshot holds both arms, the corner once
  assign desc_l = dma_desc_rsp_data_i[EJ_D_L_LSB+:EJ_D_BYTE_W];
  assign desc_my = dma_desc_rsp_data_i[EJ_D_MY_LSB+:EJ_D_BYTE_W];
  assign desc_channels = (desc_my != 0) ? {1'b0, desc_l} + {3'b000, reg_ly_i} - 1'b1 : {1'b0, desc_l};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      snap_err_q <= 1'b0;
      abort_seen_q <= 1'b0;
    end else if (desc_accept) begin
      issued_q <= '0;
      snap_err_q <= 1'b0;
      abort_seen_q <= 1'b0;
    end else begin
      if (snap_accept) issued_q <= issued_q + 1'b1;
      if (dma_snap_done_valid_i && dma_snap_done_err_i) snap_err_q <= 1'b1;
      if (fetch_q && (reg_abort_i || jobq_abort_o)) abort_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && dma_desc_rsp_valid_i) begin
      snap_addr_q <= {2'b00, dma_desc_rsp_data_i[EJ_D_ADDR_LSB+:EJ_ADDR_W]};
      stride_q <= dma_desc_rsp_data_i[EJ_D_STRIDE_LSB+:EJ_STRIDE_W];
      nx_q <= dma_desc_rsp_data_i[EJ_D_NX_LSB+:EJ_D_NX_W];
      beats_q <= desc_channels[EJ_SNAP_WORD_W+2:2] + {3'b000, desc_channels[1:0] != 0};
      my_q <= desc_my;
      ly_q <= reg_ly_i;
    end else if (snap_accept) begin
      snap_addr_q <= snap_next_q;
    end
    if (u_jobq.state_q == u_jobq.ST_CHECK) begin
      snap_next_q <= snap_addr_q + stride_reach;
    end else if (snap_accept) begin
      snap_next_q <= snap_next_q + stride_reach;
    end
    if (snap_accept) job_buf_q <= jobq_snap_req_buf_o;
  end

  // The shadow address of snapshot n + 1 is summed one stage ahead, in the
  // check state of ej_jobq and on each accept, as the design sums it. The
  // shadow then matches the design's two address registers bit for bit, an
  // invariant that pdr finds, where a shadow summed on the accept would need
  // the sum of a 40-bit add as an invariant. The stage adds STRIDE to ADDR
  // only if the check state comes after the job's descriptor and before its
  // first snapshot request, and every request follows a check state of its
  // job, which is asserted here.
  assign stride_reach = {{(REACH_W - EJ_STRIDE_W) {stride_q[EJ_STRIDE_W-1]}}, stride_q};

  logic checked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
    end else if (desc_accept) begin
      checked_q <= 1'b0;
    end else if (u_jobq.state_q == u_jobq.ST_CHECK) begin
      checked_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && u_jobq.state_q == u_jobq.ST_CHECK) begin
      assert (fetch_q && !desc_open_q && issued_q == 0 && !jobq_snap_req_valid_o);
    end
    if (rst_n && snap_accept) assert (checked_q);
  end

  // prep holds the buffer of a job taken with code OK until it releases it
  logic [1:0] prep_holds_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_holds_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (ctx_out && out_code == EJ_CODE_OK && jobq_ctx_o[EJ_X_BUF_LSB] == b) begin
          prep_holds_q[b] <= 1'b1;
        end else if (prep_buf_release_i && prep_buf_release_id_i == b) begin
          prep_holds_q[b] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && prep_buf_release_i) assume (prep_holds_q[prep_buf_release_id_i]);
  end

  // snapshot n at ADDR + n STRIDE, in order, one request each, into a buffer
  // that prep does not hold, none after an abort
  always_comb begin
    if (rst_n) begin
      if (jobq_desc_req_valid_o) assert (snap_open_q == 0 && !jobq_snap_req_valid_o);
      if (jobq_snap_req_valid_o) assert (!desc_open_q);
    end
    if (rst_n && snap_accept) begin
      assert (fetch_q && !desc_open_q && !jobq_abort_o);
      assert ({4'h0, issued_q} <= nx_q);
      assert (jobq_snap_req_addr_o == snap_addr_q[EJ_ADDR_W-1:0]);
      assert (jobq_snap_req_beats_o == beats_q);
      assert (jobq_snap_req_snap_o == issued_q[EJ_SNAP_IDX_W-1:0]);
      assert (!prep_holds_q[jobq_snap_req_buf_o]);
      if (issued_q != 0) assert (jobq_snap_req_buf_o == job_buf_q);
      if (snap_open_q != 0) assert (jobq_snap_req_buf_o == snap_buf_q);
    end
  end

  // context after every snapshot read, with the code the reads give
  logic [EJ_D_NX_W:0] snaps;

  assign snaps = {1'b0, nx_q} + 1'b1;

  always_comb begin
    if (rst_n && jobq_ctx_valid_o) begin
      assert (snap_open_q == 0);
      if (out_code == EJ_CODE_MALFORMED || out_code == EJ_CODE_DESC_ERROR) assert (issued_q == 0);
      if (out_code == EJ_CODE_OK) begin
        assert ({5'h00, issued_q} == snaps && !snap_err_q);
        assert (jobq_ctx_o[EJ_X_BUF_LSB] == job_buf_q);
        assert (jobq_ctx_o[EJ_X_NX_LSB+:EJ_SNAP_IDX_W] == nx_q[EJ_SNAP_IDX_W-1:0]);
        assert (jobq_ctx_o[EJ_X_ALT_M_LSB+:EJ_M_W] == my_q[EJ_M_W-1:0]);
        assert (my_q == 0 || my_q >= 4 && my_q <= 16 && my_q <= {2'b00, ly_q});
        if (my_q != 0) assert (jobq_ctx_o[EJ_X_ALT_L_LSB+:EJ_L_W] == ly_q);
      end
      if (snap_err_q) assert (out_code == EJ_CODE_SNAP_ERROR);
      if (out_code == EJ_CODE_SNAP_ERROR) assert (snap_err_q);
      if (out_code == EJ_CODE_ABORTED) assert (abort_seen_q);
      if (issued_q != 0 && !abort_seen_q) assert ({5'h00, issued_q} == snaps);
    end
  end

  // jobs in flight
  always_comb begin
    if (rst_n) begin
      assert (in_flight <= FLIGHT_MAX);
      assert (jobq_busy_o == (in_flight != 0));
      assert (u_jobq.accepted_q == {1'b0, in_flight});
      assert (accept_seq_q == write_seq_q + unwritten[SEQ_W-1:0]);
    end
  end

  // no job dropped
  logic jobq_holds;

  assign jobq_holds = (u_jobq.state_q != u_jobq.ST_IDLE) && (u_jobq.state_q != u_jobq.ST_DESC_REQ);

  always_comb begin
    if (rst_n) begin
      assert (fetch_q == jobq_holds);
      assert (format_q == u_res.rec_valid_q);
      assert ((format_q || write_q) == u_res.res_busy_q);
    end
  end

  // acceptance order
  always_comb begin
    if (rst_n && ctx_out) begin
      assert (jobq_ctx_o[EJ_X_RING_LSB] == exp_ring_q);
      assert (jobq_ctx_o[EJ_X_INDEX_LSB+:EJ_RING_IDX_W] == exp_index_q);
      if (out_code == EJ_CODE_DESC_ERROR) begin
        assert (out_tag == {exp_ring_q, {(TAG_W - EJ_RING_IDX_W - 1) {1'b0}}, exp_index_q});
      end else begin
        assert (out_tag[SEQ_W-1:0] == out_seq_q);
      end
    end
    if (rst_n && rec_take) begin
      assert (rec_tag == rec_tag_q);
      assert (rec_status == rec_status_q);
      if (rec_code != EJ_CODE_DESC_ERROR) assert (rec_tag[SEQ_W-1:0] == write_seq_q);
    end
  end

  // x-arm fields from arm 0 of the same job, y-arm fields from its arm 1 only
  always_comb begin
    if (rst_n && rec_take && rec_code == EJ_CODE_OK) begin
      assert (res_rec_data_o[EJ_R_SWEEPS_LSB+:EJ_SWEEP_W] == rec_x_mark);
      assert (res_rec_data_o[EJ_R_EXP_LSB+:MARK_W] == rec_x_mark);
      assert (res_rec_data_o[EJ_R_NOISE_LSB+:MARK_W] == rec_x_mark);
      if (rec_arm1_q) begin
        assert (res_rec_data_o[EJ_R_SWEEPS_Y_LSB+:EJ_SWEEP_W] == rec_y_mark);
        assert (res_rec_data_o[EJ_R_EXP_Y_LSB+:MARK_W] == rec_y_mark);
        assert (res_rec_data_o[EJ_R_NOISE_Y_LSB+:MARK_W] == rec_y_mark);
      end else begin
        assert (res_rec_data_o[EJ_R_SWEEPS_Y_LSB+:16] == 0);
      end
    end
  end

  // bounded response
  localparam ABORT_OFFER_MAX = 10;
  localparam OFFER_W = 4;

  logic fetch_allowed;
  logic ring_waiting;
  logic fetch_wanted;
  logic res_space;
  logic live_q;
  logic fetch_wanted_q;
  logic job_out_q;
  logic abort_idle_q;
  logic [OFFER_W-1:0] abort_offer_q;

  assign fetch_allowed = reg_enable_i && !reg_abort_i && !jobq_abort_o && !jobq_stopped_o;
  assign ring_waiting = (reg_urg_prod_i != jobq_urg_cons_o) || (reg_nrm_prod_i != jobq_nrm_cons_o);
  assign fetch_wanted = fetch_allowed && ring_waiting && !fetch_q && !jobq_desc_req_valid_o;
  assign res_space = ((res_prod_o + 1'b1) % RING_SIZE) != reg_res_cons_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      fetch_wanted_q <= 1'b0;
      job_out_q <= 1'b0;
      abort_idle_q <= 1'b0;
      abort_offer_q <= '0;
    end else begin
      live_q <= 1'b1;
      fetch_wanted_q <= fetch_wanted;
      job_out_q <= job_out;
      abort_idle_q <= reg_abort_i && in_flight == 0;
      if (jobq_abort_o && fetch_q && !desc_open_q && snap_open_q == 0 && !jobq_ctx_valid_o) begin
        abort_offer_q <= abort_offer_q + 1'b1;
      end else begin
        abort_offer_q <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (fetch_wanted_q && fetch_allowed) assert (jobq_desc_req_valid_o);
      if (job_out_q) assert (res_rec_valid_o);
      if (live_q && !format_q && !write_q && res_space) assert (res_ctx_ready_o);
      if (live_q && spec_ctx_valid_i && !ctx_last) assert (res_ctx_ready_o);
      if (jobq_abort_o && in_flight == 0) assert (jobq_abort_done_o);
      if (abort_idle_q) assert (jobq_abort_done_o);
      assert (abort_offer_q <= ABORT_OFFER_MAX);
    end
  end

  // Progress needs an environment that answers, so the bus takes and answers
  // every request within BUS_WAIT cycles and the chain and prep take, offer
  // and release a job within CHAIN_WAIT cycles. Software keeps the result ring
  // empty, because the abort bound of the specification assumes ring space.
  // Short waits keep the proof small, and the bounds grow with them.
  localparam BUS_WAIT = 2;
  localparam CHAIN_WAIT = 2;
  localparam REC_GAP_MAX = UNITS ? 120 : 29;
  localparam ABORT_MAX = UNITS ? 120 : 20;
  localparam WAIT_W = 2;
  localparam AGE_W = UNITS ? 8 : 6;

  if (BOUNDED) begin : g_bounded
    logic [WAIT_W-1:0] desc_req_wait_q;
    logic [WAIT_W-1:0] desc_rsp_wait_q;
    logic [WAIT_W-1:0] snap_req_wait_q;
    logic [WAIT_W-1:0] snap_done_wait_q;
    logic [WAIT_W-1:0] rec_req_wait_q;
    logic [WAIT_W-1:0] rec_done_wait_q;
    logic [WAIT_W-1:0] take_wait_q;
    logic [WAIT_W-1:0] give_wait_q;
    logic give_held_q;
    logic [1:0] release_due_q;
    logic [WAIT_W-1:0] release_wait_q[2];
    logic [AGE_W-1:0] rec_gap_q;
    logic [AGE_W-1:0] abort_age_q;
    logic chain_room;
    logic out_buf;

    assign chain_room = chain_count_q < CHAIN_DEPTH;
    assign out_buf = jobq_ctx_o[EJ_X_BUF_LSB];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_req_wait_q <= '0;
        desc_rsp_wait_q <= '0;
        snap_req_wait_q <= '0;
        snap_done_wait_q <= '0;
        rec_req_wait_q <= '0;
        rec_done_wait_q <= '0;
        take_wait_q <= '0;
        give_wait_q <= '0;
        give_held_q <= 1'b0;
        release_due_q <= '0;
        release_wait_q[0] <= '0;
        release_wait_q[1] <= '0;
        rec_gap_q <= '0;
        abort_age_q <= '0;
      end else begin
        desc_req_wait_q <= (jobq_desc_req_valid_o && !dma_desc_req_ready_i) ? desc_req_wait_q + 1'b1 : '0;
        desc_rsp_wait_q <= (desc_open_q && !dma_desc_rsp_valid_i) ? desc_rsp_wait_q + 1'b1 : '0;
        snap_req_wait_q <= (jobq_snap_req_valid_o && !dma_snap_req_ready_i) ? snap_req_wait_q + 1'b1 : '0;
        snap_done_wait_q <= (snap_open_q != 0 && !dma_snap_done_valid_i) ? snap_done_wait_q + 1'b1 : '0;
        rec_req_wait_q <= (res_rec_valid_o && !dma_rec_ready_i) ? rec_req_wait_q + 1'b1 : '0;
        rec_done_wait_q <= (rec_open_q && !dma_rec_done_valid_i) ? rec_done_wait_q + 1'b1 : '0;
        take_wait_q <= (jobq_ctx_valid_o && chain_room && !prep_ctx_ready_i) ? take_wait_q + 1'b1 : '0;
        give_wait_q <= (chain_count_q != 0 && !spec_ctx_valid_i) ? give_wait_q + 1'b1 : '0;
        give_held_q <= spec_ctx_valid_i && !res_ctx_ready_o;
        for (int b = 0; b < 2; b++) begin
          if (ctx_out && out_code == EJ_CODE_OK && out_buf == b) begin
            release_due_q[b]  <= 1'b1;
            release_wait_q[b] <= '0;
          end else if (prep_buf_release_i && prep_buf_release_id_i == b) begin
            release_due_q[b] <= 1'b0;
          end else if (release_due_q[b]) begin
            release_wait_q[b] <= release_wait_q[b] + 1'b1;
          end
        end
        rec_gap_q   <= (in_flight != 0 && !res_rec_done_o) ? rec_gap_q + 1'b1 : '0;
        abort_age_q <= (jobq_abort_o && !jobq_abort_done_o) ? abort_age_q + 1'b1 : '0;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (jobq_desc_req_valid_o && desc_req_wait_q == BUS_WAIT - 1) assume (dma_desc_req_ready_i);
        if (desc_open_q && desc_rsp_wait_q == BUS_WAIT - 1) assume (dma_desc_rsp_valid_i);
        if (jobq_snap_req_valid_o && snap_req_wait_q == BUS_WAIT - 1) assume (dma_snap_req_ready_i);
        if (snap_open_q != 0 && snap_done_wait_q == BUS_WAIT - 1) assume (dma_snap_done_valid_i);
        if (res_rec_valid_o && rec_req_wait_q == BUS_WAIT - 1) assume (dma_rec_ready_i);
        if (rec_open_q && rec_done_wait_q == BUS_WAIT - 1) assume (dma_rec_done_valid_i);
        if (jobq_ctx_valid_o && chain_room && take_wait_q == CHAIN_WAIT - 1) assume (chain_take_i);
        if (chain_count_q != 0 && give_wait_q == CHAIN_WAIT - 1) assume (chain_give_i);

        // a context offered to ej_res stays offered until taken
        if (give_held_q) assume (chain_give_i);

        // at most two snapshots a job, which keeps the task within its time
        if (dma_desc_rsp_valid_i) assume (dma_desc_rsp_data_i[EJ_D_NX_LSB+:EJ_D_NX_W] < 2);

        // prep releases only the buffer of a job it holds
        if (prep_buf_release_i) assume (release_due_q[prep_buf_release_id_i]);
        for (int b = 0; b < 2; b++) begin
          if (release_due_q[b] && release_wait_q[b] == CHAIN_WAIT - 1) begin
            assume (prep_buf_release_i && prep_buf_release_id_i == b);
          end
        end
      end
      assume (reg_res_cons_i == res_prod_o);
    end

    always_comb begin
      if (rst_n) begin
        assert (rec_gap_q <= REC_GAP_MAX);
        assert (abort_age_q <= ABORT_MAX);
        cover (rec_gap_q == REC_GAP_MAX);
        cover (abort_age_q == ABORT_MAX);
      end
    end
  end

  // Compute chain as six units. Each unit holds at most one context, owns the
  // chain from the cycle after its input handshake up to its output handshake,
  // offers its context when its work ends and keeps the offer until taken.
  // ej_esp hands an ESPRIT context of K >= 2 to ej_jac with PASS set and waits
  // for it without owning the chain, and ej_jac routes by PASS.
  localparam U_SEQ = 0;
  localparam U_ARM = SEQ_W;
  localparam U_PASS = U_ARM + 1;
  localparam U_CODE = U_PASS + 1;
  localparam U_METHOD = U_CODE + EJ_CODE_W;
  localparam U_KBIG = U_METHOD + 1;
  localparam UNIT_W = U_KBIG + 1;

  logic [EJ_OWN_W-1:0] own;

  if (UNITS) begin : g_units
    logic [EJ_OWN_W-1:0] hold_q;
    logic [EJ_OWN_W-1:0] offer_q;
    logic [UNIT_W-1:0] unit_q[EJ_OWN_W];
    logic esp_to_jac_q;
    logic esp_wait_q;
    logic esp_back_q;
    logic jac_from_esp_q;
    logic arm1_due_q;
    logic job_method_q;
    logic [SEQ_W-1:0] job_seq_q;
    logic loop_open_q;
    logic loop_done_q;
    logic spec_looped_q;

    // hops
    logic prep_in;
    logic arm1_start;
    logic cov_in;
    logic jac_from_cov;
    logic jac_from_esp;
    logic jac_in;
    logic mdl_in;
    logic esp_from_jac;
    logic esp_in;
    logic spec_in;
    logic cov_jac_valid;
    logic esp_jac_valid;
    logic jac_mdl_valid;
    logic jac_esp_valid;
    logic esp_spec_valid;
    logic [EJ_OWN_W-1:0] go;
    logic [EJ_OWN_W-1:0] give;
    logic [EJ_CODE_W-1:0] go_code[EJ_OWN_W];

    assign own = hold_q;
    assign cov_jac_valid = offer_q[EJ_OWN_COV];
    assign esp_jac_valid = offer_q[EJ_OWN_ESP] && esp_to_jac_q;
    assign esp_spec_valid = offer_q[EJ_OWN_ESP] && !esp_to_jac_q;
    assign jac_mdl_valid = offer_q[EJ_OWN_JAC] && !unit_q[EJ_OWN_JAC][U_PASS];
    assign jac_esp_valid = offer_q[EJ_OWN_JAC] && unit_q[EJ_OWN_JAC][U_PASS];

    assign unit_prep_ready = own == 0 && chain_count_q == 0;
    assign arm1_start = arm1_due_q && own == 0;
    assign prep_in = ctx_out || arm1_start;
    assign cov_in = offer_q[EJ_OWN_PREP] && !hold_q[EJ_OWN_COV];
    assign jac_from_cov = cov_jac_valid && !hold_q[EJ_OWN_JAC];
    assign jac_from_esp = esp_jac_valid && !hold_q[EJ_OWN_JAC];
    assign jac_in = jac_from_cov || jac_from_esp;
    assign mdl_in = jac_mdl_valid && !hold_q[EJ_OWN_MDL];
    assign esp_from_jac = jac_esp_valid && esp_wait_q;
    assign esp_in = offer_q[EJ_OWN_MDL] && !hold_q[EJ_OWN_ESP] && !esp_wait_q;
    assign spec_in = esp_spec_valid && !hold_q[EJ_OWN_SPEC];
    assign unit_spec_valid = offer_q[EJ_OWN_SPEC];
    assign unit_spec_code = unit_q[EJ_OWN_SPEC][U_CODE+:EJ_CODE_W];

    assign give[EJ_OWN_PREP] = cov_in;
    assign give[EJ_OWN_COV] = jac_from_cov;
    assign give[EJ_OWN_JAC] = mdl_in || esp_from_jac;
    assign give[EJ_OWN_MDL] = esp_in;
    assign give[EJ_OWN_ESP] = jac_from_esp || spec_in;
    assign give[EJ_OWN_SPEC] = ctx_in;

    // end of work, with the code a unit may set at a step boundary
    for (genvar u = 0; u < EJ_OWN_W; u++) begin : g_go
      assign go[u] = unit_go_i[u] && hold_q[u] && !offer_q[u];
      assign go_code[u] = (unit_q[u][U_CODE+:EJ_CODE_W] != EJ_CODE_OK) ? unit_q[u][U_CODE+:EJ_CODE_W] :
          (chain_store_error_i && (u == EJ_OWN_JAC || u == EJ_OWN_ESP || u == EJ_OWN_SPEC)) ?
          EJ_CODE_STORE_ERROR : chain_abort_i ? EJ_CODE_ABORTED : EJ_CODE_OK;
    end

    logic esp_solve;

    assign esp_solve = !esp_back_q && unit_q[EJ_OWN_ESP][U_METHOD] && unit_q[EJ_OWN_ESP][U_KBIG] &&
        go_code[EJ_OWN_ESP] == EJ_CODE_OK;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q <= '0;
        offer_q <= '0;
        esp_to_jac_q <= 1'b0;
        esp_wait_q <= 1'b0;
        esp_back_q <= 1'b0;
        arm1_due_q <= 1'b0;
        loop_open_q <= 1'b0;
        loop_done_q <= 1'b0;
        spec_looped_q <= 1'b0;
      end else begin
        for (int u = 0; u < EJ_OWN_W; u++) begin
          if (give[u]) begin
            hold_q[u]  <= 1'b0;
            offer_q[u] <= 1'b0;
          end else if (go[u]) begin
            offer_q[u] <= 1'b1;
          end
        end
        if (prep_in) hold_q[EJ_OWN_PREP] <= 1'b1;
        if (cov_in) hold_q[EJ_OWN_COV] <= 1'b1;
        if (jac_in) hold_q[EJ_OWN_JAC] <= 1'b1;
        if (mdl_in) hold_q[EJ_OWN_MDL] <= 1'b1;
        if (esp_in || esp_from_jac) hold_q[EJ_OWN_ESP] <= 1'b1;
        if (spec_in) hold_q[EJ_OWN_SPEC] <= 1'b1;

        if (go[EJ_OWN_ESP]) esp_to_jac_q <= esp_solve;
        if (jac_from_esp) esp_wait_q <= 1'b1;
        else if (esp_from_jac) esp_wait_q <= 1'b0;
        if (esp_from_jac) esp_back_q <= 1'b1;
        else if (spec_in) esp_back_q <= 1'b0;

        if (ctx_in && !ctx_last) arm1_due_q <= 1'b1;
        else if (arm1_start) arm1_due_q <= 1'b0;

        if (jac_from_esp) loop_open_q <= 1'b1;
        else if (esp_from_jac) loop_open_q <= 1'b0;
        if (esp_from_jac) loop_done_q <= 1'b1;
        else if (spec_in) loop_done_q <= 1'b0;
        if (spec_in) spec_looped_q <= loop_done_q;
      end
    end

    // contexts, each unit copying the fields it does not own
    always_ff @(posedge clk) begin
      if (ctx_out) begin
        job_method_q <= chain_method_i;
        job_seq_q <= out_seq_q;
      end
      if (ctx_out) begin
        unit_q[EJ_OWN_PREP] <= '0;
        unit_q[EJ_OWN_PREP][U_SEQ+:SEQ_W] <= out_seq_q;
        unit_q[EJ_OWN_PREP][U_CODE+:EJ_CODE_W] <= out_code;
        unit_q[EJ_OWN_PREP][U_METHOD] <= chain_method_i;
      end else if (arm1_start) begin
        unit_q[EJ_OWN_PREP] <= '0;
        unit_q[EJ_OWN_PREP][U_SEQ+:SEQ_W] <= job_seq_q;
        unit_q[EJ_OWN_PREP][U_ARM] <= 1'b1;
        unit_q[EJ_OWN_PREP][U_METHOD] <= job_method_q;
      end
      for (int u = 0; u < EJ_OWN_W; u++) begin
        if (go[u]) unit_q[u][U_CODE+:EJ_CODE_W] <= go_code[u];
      end
      if (go[EJ_OWN_MDL]) unit_q[EJ_OWN_MDL][U_KBIG] <= chain_kbig_i;
      if (go[EJ_OWN_ESP]) unit_q[EJ_OWN_ESP][U_PASS] <= esp_solve;
      if (cov_in) unit_q[EJ_OWN_COV] <= unit_q[EJ_OWN_PREP];
      if (jac_from_cov) unit_q[EJ_OWN_JAC] <= unit_q[EJ_OWN_COV];
      if (jac_from_esp) unit_q[EJ_OWN_JAC] <= unit_q[EJ_OWN_ESP];
      if (mdl_in) unit_q[EJ_OWN_MDL] <= unit_q[EJ_OWN_JAC];
      if (esp_in) unit_q[EJ_OWN_ESP] <= unit_q[EJ_OWN_MDL];
      if (esp_from_jac) begin
        unit_q[EJ_OWN_ESP][U_CODE+:EJ_CODE_W] <= unit_q[EJ_OWN_JAC][U_CODE+:EJ_CODE_W];
        unit_q[EJ_OWN_ESP][U_PASS] <= 1'b0;
      end
      if (spec_in) unit_q[EJ_OWN_SPEC] <= unit_q[EJ_OWN_ESP];
      if (jac_in) jac_from_esp_q <= jac_from_esp;
    end

    // one owner, one offer to ej_jac, routing by PASS, one context in the chain
    always_comb begin
      if (rst_n) begin
        assert ((own & (own - 1'b1)) == 0);
        assert (!(cov_jac_valid && esp_jac_valid));
        assert ((offer_q & ~hold_q) == 0);
        if (hold_q[EJ_OWN_JAC]) assert (unit_q[EJ_OWN_JAC][U_PASS] == jac_from_esp_q);
        if (jac_esp_valid) assert (esp_wait_q && loop_open_q);
        if (jac_mdl_valid) assert (!esp_wait_q && !hold_q[EJ_OWN_MDL]);
        if (esp_wait_q) assert (own == (1 << EJ_OWN_JAC) && jac_from_esp_q);
        assert (esp_wait_q == loop_open_q);
        if (hold_q[EJ_OWN_ESP]) assert (esp_back_q == loop_done_q);
        if (jac_from_esp) assert (!loop_open_q && !loop_done_q);
        if (spec_in) assert (!loop_open_q);
        if (jac_from_cov || cov_in || mdl_in || esp_in) assert (!esp_back_q && !loop_done_q);
        if (own != 0 || esp_wait_q) assert (chain_count_q == 1);
        if (prep_in) assert (own == 0 && !esp_wait_q);
        if (arm1_due_q) assert (arm1_q && own == 0 && !esp_wait_q);
        if (chain_count_q != 0 && !arm1_due_q) assert (own != 0 || esp_wait_q);
        for (int u = 0; u < EJ_OWN_W; u++) begin
          if (hold_q[u]) begin
            assert (unit_q[u][U_SEQ+:SEQ_W] == job_seq_q);
            assert (unit_q[u][U_ARM] == arm1_q);
            assert (unit_q[u][U_METHOD] == job_method_q);
            if (u != EJ_OWN_JAC && u != EJ_OWN_ESP) assert (!unit_q[u][U_PASS]);
            if (unit_q[u][U_CODE+:EJ_CODE_W] != EJ_CODE_OK) begin
              assert (unit_q[u][U_CODE+:EJ_CODE_W] == chain_code_q[0] ||
                      chain_code_q[0] == EJ_CODE_OK &&
                      (unit_q[u][U_CODE+:EJ_CODE_W] == EJ_CODE_ABORTED ||
                       unit_q[u][U_CODE+:EJ_CODE_W] == EJ_CODE_STORE_ERROR));
            end
            if (chain_code_q[0] != EJ_CODE_OK && !arm1_q) assert (unit_q[u][U_CODE+:EJ_CODE_W] == chain_code_q[0]);
          end
        end
        if (esp_wait_q) begin
          assert (unit_q[EJ_OWN_ESP][U_SEQ+:SEQ_W] == job_seq_q && unit_q[EJ_OWN_ESP][U_PASS]);
          assert (unit_q[EJ_OWN_ESP][U_CODE+:EJ_CODE_W] == EJ_CODE_OK);
        end
        if (hold_q[EJ_OWN_ESP] && !esp_back_q) assert (!unit_q[EJ_OWN_ESP][U_PASS] || offer_q[EJ_OWN_ESP]);
        if (chain_count_q != 0) assert (job_seq_q == write_seq_q + {2'b00, format_q});
        if (esp_from_jac) begin
          assert (unit_q[EJ_OWN_JAC][U_SEQ+:SEQ_W] == unit_q[EJ_OWN_ESP][U_SEQ+:SEQ_W]);
          assert (unit_q[EJ_OWN_JAC][U_ARM] == unit_q[EJ_OWN_ESP][U_ARM]);
        end
        if (!unit_q[EJ_OWN_JAC][U_PASS] && hold_q[EJ_OWN_JAC]) assert (!unit_q[EJ_OWN_JAC][U_KBIG]);
      end
    end

    if (BOUNDED) begin : g_unit_wait
      logic [WAIT_W-1:0] unit_wait_q[EJ_OWN_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int u = 0; u < EJ_OWN_W; u++) unit_wait_q[u] <= '0;
        end else begin
          for (int u = 0; u < EJ_OWN_W; u++) begin
            unit_wait_q[u] <= (hold_q[u] && !offer_q[u] && !go[u]) ? unit_wait_q[u] + 1'b1 : '0;
          end
        end
      end

      always_comb begin
        for (int u = 0; u < EJ_OWN_W; u++) begin
          if (rst_n && hold_q[u] && !offer_q[u] && unit_wait_q[u] == CHAIN_WAIT - 1) assume (unit_go_i[u]);
        end
      end
    end

    // non-vacuity
    always_comb begin
      if (rst_n) begin
        cover (esp_from_jac && unit_q[EJ_OWN_JAC][U_CODE+:EJ_CODE_W] == EJ_CODE_OK && arm1_q);
        cover (esp_from_jac && unit_q[EJ_OWN_JAC][U_CODE+:EJ_CODE_W] == EJ_CODE_STORE_ERROR);
        cover (ctx_in && spec_looped_q && ctx_last && chain_code == EJ_CODE_OK);
        cover (ctx_in && !job_method_q && chain_two_d_q[0] && arm1_q);
      end
    end
  end else begin : g_queue
    assign own = '0;
    assign unit_prep_ready = 1'b0;
    assign unit_spec_valid = 1'b0;
    assign unit_spec_code = '0;
  end

  // non-vacuity, with the deep traces left to the queue, whose jobs are short
  always_comb begin
    if (rst_n) begin
      cover (abort_offer_q == ABORT_OFFER_MAX);
      cover (in_flight == FLIGHT_MAX);
    end
    if (rst_n && !UNITS) begin
      cover (rec_take && rec_code == EJ_CODE_DESC_ERROR && write_seq_q == 3'd2);
      cover (rec_take && rec_code == EJ_CODE_ABORTED && write_seq_q == 3'd1);
      cover (rec_take && rec_code == EJ_CODE_STORE_ERROR && jobq_abort_o);
      cover (rec_take && rec_code == EJ_CODE_OK && write_seq_q == 3'd3);
      cover (rec_take && rec_status[EJ_ST_TWO_D_BIT] && rec_arm1_q && write_seq_q == 3'd1);
      cover (rec_take && rec_status[EJ_ST_TWO_D_BIT] && !rec_arm1_q);
      cover (rec_take && rec_code == EJ_CODE_ABORTED && rec_arm1_q);
    end
  end

  // arm 0 held past a record that waits for the bus or for ring space, which
  // the bounded environment never lets wait that long
  if (!BOUNDED && !UNITS) begin : g_hold_cover
    always_comb begin
      if (rst_n) begin
        cover (ctx_in && !ctx_last && format_q && !res_space);
        cover (rec_take && !rec_status[EJ_ST_TWO_D_BIT] && rec_code == EJ_CODE_OK && !rec_arm1_q &&
               write_seq_q == 3'd0 && u_res.held_q);
      end
    end
  end

endmodule

module ej_dma_read_prop (
    input logic clk,
    input logic rst_n,
    input logic jobq_desc_req_valid_i,
    input logic [39:0] jobq_desc_req_addr_i,
    input logic jobq_snap_req_valid_i,
    input logic [39:0] jobq_snap_req_addr_i,
    input logic [3:0] jobq_snap_req_beats_i,
    input logic jobq_snap_req_buf_i,
    input logic [2:0] jobq_snap_req_snap_i,
    input logic jobq_abort_i,
    input logic axi_arready_i,
    input logic axi_rvalid_i,
    input logic [1:0] axi_rresp_i,
    input logic watch_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  // descriptors in their own gigabyte
  localparam RING_REGION_LSB = 30;
  localparam [EJ_ADDR_W-RING_REGION_LSB-1:0] RING_REGION = 1;
  localparam MEM_DEPTH = 8;
  localparam MARK_BIT = EJ_AXI_DATA_W - 1;
  localparam PAGE_LSB = 12;
  localparam BEAT_LSB = 4;
  localparam BEAT_W = EJ_SNAP_WORD_W;
  localparam TRK_DESC = 0;
  localparam TRK_FINAL = 1;
  localparam TRK_BUF = 2;
  localparam TRK_BEAT_LSB = 3;
  localparam TRK_SNAP_LSB = TRK_BEAT_LSB + BEAT_W;

  logic dma_desc_req_ready_o;
  logic dma_desc_rsp_valid_o;
  logic dma_snap_req_ready_o;
  logic dma_snap_done_valid_o;
  logic dma_snap_done_buf_o;
  logic dma_snap_done_err_o;
  logic [EJ_ADDR_W-1:0] axi_araddr_o;
  logic [EJ_AXI_LEN_W-1:0] axi_arlen_o;
  logic axi_arvalid_o;
  logic axi_rready_o;
  logic axi_rlast_i;
  logic [EJ_AXI_DATA_W-1:0] axi_rdata_i;

  ej_dma u_dma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .axi_awid_o           (),
      .axi_awaddr_o         (),
      .axi_awlen_o          (),
      .axi_awsize_o         (),
      .axi_awburst_o        (),
      .axi_awlock_o         (),
      .axi_awcache_o        (),
      .axi_awprot_o         (),
      .axi_awqos_o          (),
      .axi_awvalid_o        (),
      .axi_awready_i        (1'b0),
      .axi_wdata_o          (),
      .axi_wstrb_o          (),
      .axi_wlast_o          (),
      .axi_wvalid_o         (),
      .axi_wready_i         (1'b0),
      .axi_bid_i            ('0),
      .axi_bresp_i          ('0),
      .axi_bvalid_i         (1'b0),
      .axi_bready_o         (),
      .axi_arid_o           (),
      .axi_araddr_o         (axi_araddr_o),
      .axi_arlen_o          (axi_arlen_o),
      .axi_arsize_o         (),
      .axi_arburst_o        (),
      .axi_arlock_o         (),
      .axi_arcache_o        (),
      .axi_arprot_o         (),
      .axi_arqos_o          (),
      .axi_arvalid_o        (axi_arvalid_o),
      .axi_arready_i        (axi_arready_i),
      .axi_rid_i            ('0),
      .axi_rdata_i          (axi_rdata_i),
      .axi_rresp_i          (axi_rresp_i),
      .axi_rlast_i          (axi_rlast_i),
      .axi_rvalid_i         (axi_rvalid_i),
      .axi_rready_o         (axi_rready_o),
      .reg_axi_cache_i      ('0),
      .reg_axi_prot_i       ('0),
      .jobq_desc_req_valid_i(jobq_desc_req_valid_i),
      .dma_desc_req_ready_o (dma_desc_req_ready_o),
      .jobq_desc_req_addr_i (jobq_desc_req_addr_i),
      .dma_desc_rsp_valid_o (dma_desc_rsp_valid_o),
      .dma_desc_rsp_data_o  (),
      .dma_desc_rsp_err_o   (),
      .jobq_snap_req_valid_i(jobq_snap_req_valid_i),
      .dma_snap_req_ready_o (dma_snap_req_ready_o),
      .jobq_snap_req_addr_i (jobq_snap_req_addr_i),
      .jobq_snap_req_beats_i(jobq_snap_req_beats_i),
      .jobq_snap_req_buf_i  (jobq_snap_req_buf_i),
      .jobq_snap_req_snap_i (jobq_snap_req_snap_i),
      .dma_snap_done_valid_o(dma_snap_done_valid_o),
      .dma_snap_done_buf_o  (dma_snap_done_buf_o),
      .dma_snap_done_err_o  (dma_snap_done_err_o),
      .jobq_abort_i         (jobq_abort_i),
      .prep_snap_rd_en_i    (1'b0),
      .prep_snap_rd_addr_i  ('0),
      .dma_snap_rd_data_o   (),
      .res_rec_valid_i      (1'b0),
      .dma_rec_ready_o      (),
      .res_rec_addr_i       ('0),
      .res_rec_data_i       ('0),
      .dma_rec_done_valid_o (),
      .dma_rec_done_err_o   ()
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // handshakes
  logic desc_take;
  logic snap_take;
  logic ar_take;
  logic ar_desc;
  logic ar_snap;
  logic r_take;
  logic buf_write;
  logic [EJ_SNAP_BUF_ADDR_W-1:0] buf_word;
  logic [EJ_AXI_DATA_W-1:0] buf_data;

  assign desc_take = jobq_desc_req_valid_i && dma_desc_req_ready_o;
  assign snap_take = jobq_snap_req_valid_i && dma_snap_req_ready_o;
  assign ar_take = axi_arvalid_o && axi_arready_i;
  assign ar_desc = axi_araddr_o[EJ_ADDR_W-1:RING_REGION_LSB] == RING_REGION;
  assign ar_snap = ar_take && !ar_desc;
  assign r_take = axi_rvalid_i && axi_rready_o;
  assign buf_write = u_dma.u_snap_ram.wr_en_i;
  assign buf_word = u_dma.u_snap_ram.wr_addr_i;
  assign buf_data = u_dma.u_snap_ram.wr_data_i;

  // requests and bursts outstanding
  logic [3:0] desc_open_q;
  logic [3:0] snaps_open_q;
  logic [1:0] bursts_owed_q;
  logic split_q;
  logic part_q;
  logic request_split;
  logic ar_final;
  logic [EJ_ADDR_W:0] snap_end;

  // request whose bursts are being issued
  logic [EJ_ADDR_W-1:0] current_addr_q;
  logic [BEAT_W:0] current_beats_q;
  logic current_buf_q;
  logic [EJ_SNAP_IDX_W-1:0] current_snap_q;
  logic [8:0] current_room;
  logic [EJ_ADDR_W-1:0] current_next_page;
  logic [BEAT_W:0] current_part_beats;

  always_ff @(posedge clk) begin
    if (snap_take) begin
      current_addr_q  <= jobq_snap_req_addr_i;
      current_beats_q <= jobq_snap_req_beats_i;
      current_buf_q   <= jobq_snap_req_buf_i;
      current_snap_q  <= jobq_snap_req_snap_i;
    end
  end

  assign current_room = 9'd256 - {1'b0, current_addr_q[PAGE_LSB-1:BEAT_LSB]};
  assign current_next_page = {current_addr_q[EJ_ADDR_W-1:PAGE_LSB] + 1'b1, {PAGE_LSB{1'b0}}};
  assign current_part_beats = part_q ? current_beats_q - current_room[BEAT_W:0] : split_q ? current_room[BEAT_W:0] : current_beats_q;

  assign request_split = {1'b0, jobq_snap_req_addr_i[PAGE_LSB-1:BEAT_LSB]} + {5'b00000, jobq_snap_req_beats_i} > 9'd256;
  assign ar_final = ar_desc || !(split_q && !part_q);
  assign snap_end = {1'b0, jobq_snap_req_addr_i} + {jobq_snap_req_beats_i, {BEAT_LSB{1'b0}}} - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_open_q <= '0;
      snaps_open_q <= '0;
      bursts_owed_q <= '0;
      split_q <= 1'b0;
      part_q <= 1'b0;
    end else begin
      desc_open_q <= desc_open_q + {3'b000, desc_take} - {3'b000, dma_desc_rsp_valid_o};
      snaps_open_q <= snaps_open_q + {3'b000, snap_take} - {3'b000, dma_snap_done_valid_o};
      bursts_owed_q <= bursts_owed_q + (snap_take ? (request_split ? 2'd2 : 2'd1) : 2'd0) - {1'b0, ar_snap};
      if (snap_take) begin
        split_q <= request_split;
        part_q  <= 1'b0;
      end else if (ar_snap) begin
        part_q <= 1'b1;
      end
    end
  end

  // requests as ej_jobq makes them, descriptors and snapshots never at once
  always_comb begin
    if (first_q) assume (!rst_n);
    assume (jobq_desc_req_addr_i[EJ_ADDR_W-1:RING_REGION_LSB] == RING_REGION);
    assume (jobq_desc_req_addr_i[4:0] == 0);
    assume (jobq_snap_req_addr_i[BEAT_LSB-1:0] == 0);
    assume (jobq_snap_req_beats_i != 0 && jobq_snap_req_beats_i <= EJ_SNAP_BEATS_MAX);
    assume (!snap_end[EJ_ADDR_W]);
    assume (jobq_snap_req_addr_i[EJ_ADDR_W-1:RING_REGION_LSB] != RING_REGION);
    assume (snap_end[EJ_ADDR_W-1:RING_REGION_LSB] != RING_REGION);
    if (rst_n) begin
      if (jobq_desc_req_valid_i) assume (snaps_open_q == 0);
      if (jobq_snap_req_valid_i) assume (desc_open_q == 0 && !jobq_desc_req_valid_i);
    end
  end

  // memory, bursts answered in order
  logic [3:0] mem_count_q;
  logic [2:0] mem_head_q;
  logic [2:0] mem_tail_q;
  logic [MEM_DEPTH-1:0] mem_desc_q;
  logic [MEM_DEPTH-1:0] mem_final_q;
  logic [MEM_DEPTH-1:0] mem_watch_q;
  logic [MEM_DEPTH-1:0] mem_part_q;
  logic [MEM_DEPTH-1:0][BEAT_W-1:0] mem_len_q;
  logic [BEAT_W-1:0] mem_beat_q;
  logic r_end;
  logic r_held_q;
  logic [1:0] r_resp_q;
  logic head_desc;
  logic head_final;
  logic head_watch;

  assign head_desc = mem_desc_q[mem_head_q];
  assign head_final = mem_final_q[mem_head_q];
  assign head_watch = mem_watch_q[mem_head_q];
  assign axi_rlast_i = mem_beat_q == mem_len_q[mem_head_q];
  assign r_end = r_take && axi_rlast_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_count_q <= '0;
      mem_head_q <= '0;
      mem_tail_q <= '0;
      mem_beat_q <= '0;
      r_held_q <= 1'b0;
    end else begin
      mem_count_q <= mem_count_q + {3'b000, ar_take} - {3'b000, r_end};
      if (ar_take) mem_tail_q <= mem_tail_q + 1'b1;
      if (r_end) mem_head_q <= mem_head_q + 1'b1;
      if (r_end) mem_beat_q <= '0;
      else if (r_take) mem_beat_q <= mem_beat_q + 1'b1;
      r_held_q <= axi_rvalid_i && !axi_rready_o;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (axi_rvalid_i) assume (mem_count_q != 0);
      if (r_held_q) assume (axi_rvalid_i && axi_rresp_i == r_resp_q);
    end
  end

  // one watched request, chosen freely
  logic watch_q;
  logic [EJ_ADDR_W-1:0] watch_addr_q;
  logic [BEAT_W:0] watch_beats_q;
  logic watch_buf_q;
  logic [EJ_SNAP_IDX_W-1:0] watch_snap_q;
  logic watch_split_q;
  logic [1:0] watch_bursts_ahead_q;
  logic [3:0] watch_done_ahead_q;
  logic [1:0] watch_issued_q;
  logic [BEAT_W:0] watch_arrived_q;
  logic watch_err_q;
  logic watch_abort_q;
  logic [BEAT_W:0] watch_written_q;
  logic [BEAT_W-1:0] watch_last_beat_q;
  logic watch_start;
  logic watch_write;
  logic watch_ar;
  logic watch_done;
  logic watch_issued_all;
  logic [8:0] watch_room;
  logic [EJ_ADDR_W-1:0] watch_next_page;
  logic [EJ_ADDR_W-1:0] watch_addr_due;
  logic [BEAT_W:0] watch_beats_due;

  assign watch_start = snap_take && watch_i && !watch_q;
  assign watch_write = buf_write && buf_data[MARK_BIT];
  assign watch_room = 9'd256 - {1'b0, watch_addr_q[PAGE_LSB-1:BEAT_LSB]};
  assign watch_next_page = {watch_addr_q[EJ_ADDR_W-1:PAGE_LSB] + 1'b1, {PAGE_LSB{1'b0}}};
  assign watch_addr_due = (watch_issued_q != 0) ? watch_next_page : watch_addr_q;
  assign watch_beats_due = (watch_issued_q != 0) ? watch_beats_q - watch_room[BEAT_W:0] :
      watch_split_q ? watch_room[BEAT_W:0] : watch_beats_q;
  assign watch_issued_all = watch_split_q ? (watch_issued_q == 2) : (watch_issued_q == 1);
  assign watch_ar = watch_q && ar_snap && watch_bursts_ahead_q == 0 && !watch_issued_all;
  assign watch_done = watch_q && dma_snap_done_valid_o && watch_done_ahead_q == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
    end else if (watch_start) begin
      watch_q <= 1'b1;
    end else if (watch_done) begin
      watch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_addr_q <= jobq_snap_req_addr_i;
      watch_beats_q <= jobq_snap_req_beats_i;
      watch_buf_q <= jobq_snap_req_buf_i;
      watch_snap_q <= jobq_snap_req_snap_i;
      watch_split_q <= request_split;
      watch_bursts_ahead_q <= bursts_owed_q - {1'b0, ar_snap};
      watch_done_ahead_q <= snaps_open_q - {3'b000, dma_snap_done_valid_o};
      watch_issued_q <= '0;
      watch_arrived_q <= '0;
      watch_err_q <= 1'b0;
      watch_abort_q <= jobq_abort_i;
      watch_written_q <= '0;
    end else if (watch_q) begin
      if (ar_snap && watch_bursts_ahead_q != 0) watch_bursts_ahead_q <= watch_bursts_ahead_q - 1'b1;
      if (dma_snap_done_valid_o && watch_done_ahead_q != 0)
        watch_done_ahead_q <= watch_done_ahead_q - 1'b1;
      if (watch_ar) watch_issued_q <= watch_issued_q + 1'b1;
      if (r_take && head_watch) begin
        watch_arrived_q <= watch_arrived_q + 1'b1;
        if (axi_rresp_i[1]) watch_err_q <= 1'b1;
      end
      if (jobq_abort_i) watch_abort_q <= 1'b1;
      if (watch_write) begin
        watch_written_q   <= watch_written_q + 1'b1;
        watch_last_beat_q <= buf_word[BEAT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      mem_desc_q[mem_tail_q]  <= ar_desc;
      mem_final_q[mem_tail_q] <= ar_final;
      mem_watch_q[mem_tail_q] <= watch_ar;
      mem_part_q[mem_tail_q]  <= watch_issued_q[0];
      mem_len_q[mem_tail_q]   <= axi_arlen_o[BEAT_W-1:0];
    end
    r_resp_q <= axi_rresp_i;
  end

  // beats of the watched request carry a mark and their beat number
  always_comb begin
    axi_rdata_i = '0;
    if (head_watch) begin
      axi_rdata_i[MARK_BIT]   = 1'b1;
      axi_rdata_i[BEAT_W-1:0] = watch_arrived_q[BEAT_W-1:0];
    end
  end

  // bursts at the request address and at the next 4 KB page, in order
  always_comb begin
    if (rst_n) begin
      if (ar_take) assert (mem_count_q < MEM_DEPTH);
      if (ar_take && ar_desc) assert (desc_open_q != 0 && axi_arlen_o == EJ_DESC_BEATS - 1);
      if (ar_snap) assert (bursts_owed_q != 0);
      if (watch_ar) begin
        assert (axi_araddr_o == watch_addr_due);
        assert (axi_arlen_o == {4'h0, watch_beats_due - 1'b1});
      end
      if (dma_desc_rsp_valid_o) assert (desc_open_q != 0);
      if (dma_snap_done_valid_o) assert (snaps_open_q != 0);
    end
  end

  // every beat to word {buffer, snapshot, beat} once, in order, and none in an abort
  always_comb begin
    if (rst_n && buf_write) assert (!jobq_abort_i);
    if (rst_n && watch_write) begin
      assert (watch_q);
      assert (buf_word == {watch_buf_q, watch_snap_q, buf_data[BEAT_W-1:0]});
      if (watch_written_q != 0) assert (buf_word[BEAT_W-1:0] > watch_last_beat_q);
    end
  end

  // done after the last beat, with the error of any beat
  always_comb begin
    if (rst_n && watch_done) begin
      assert (watch_issued_all && watch_arrived_q == watch_beats_q);
      assert (dma_snap_done_buf_o == watch_buf_q);
      assert (dma_snap_done_err_o == watch_err_q);
      if (!watch_abort_q && !jobq_abort_i)
        assert (watch_written_q + {3'b000, watch_write} == watch_beats_q);
    end
  end

  // last beat taken, now in the write stage of ej_dma
  logic last_take_q;
  logic last_desc_q;
  logic last_end_q;
  logic last_final_q;
  logic last_watch_q;
  logic last_err_q;
  logic [BEAT_W-1:0] last_label_q;
  logic request_err_q;
  logic request_err_last_q;
  logic mid_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_take_q   <= 1'b0;
      request_err_q <= 1'b0;
      mid_request_q <= 1'b0;
    end else begin
      last_take_q <= r_take;
      if (r_take && !head_desc) begin
        request_err_q <= (r_end && head_final) ? 1'b0 : request_err_q || axi_rresp_i[1];
        mid_request_q <= !(r_end && head_final);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      last_desc_q <= head_desc;
      last_end_q <= axi_rlast_i;
      last_final_q <= head_final;
      last_watch_q <= head_watch;
      last_err_q <= axi_rresp_i[1];
      last_label_q <= watch_arrived_q[BEAT_W-1:0];
      request_err_last_q <= request_err_q || axi_rresp_i[1];
    end
  end

  // The rules below tie the read tracker of ej_dma to the memory model slot for
  // slot, so that k-induction closes at depth 3. They are proved with the rest.
  logic [2:0] pending_slot;
  logic pending_desc;
  logic pending_final;
  logic watch_pending;
  logic watch_split_pending;
  logic stage_snap;
  logic stage_done;
  logic [3:0] finals;
  logic [3:0] finals_ahead;
  logic [3:0] descs;
  logic [3:0] watch_slots;
  logic [1:0] watch_bursts_in;
  logic watch_order_bad;
  logic part_bad;
  logic watch_final_seen;
  logic [8:0] tracker[MEM_DEPTH];

  assign pending_slot = mem_tail_q;
  assign pending_desc = u_dma.ar_addr_q[EJ_ADDR_W-1:RING_REGION_LSB] == RING_REGION;
  assign pending_final = pending_desc || !(split_q && !part_q);
  assign watch_pending = watch_q && u_dma.ar_valid_q && !pending_desc && watch_bursts_ahead_q == 0 && !watch_issued_all;
  assign watch_split_pending = watch_q && u_dma.split_valid_q && watch_split_q && watch_bursts_ahead_q == 0 &&
      watch_issued_q != 2;
  assign stage_snap = u_dma.r_valid_s1 && !u_dma.r_desc_s1;
  assign stage_done = stage_snap && u_dma.r_last_s1 && u_dma.r_final_s1;
  assign watch_bursts_in = watch_split_q ? {1'b0, watch_arrived_q >= watch_room[BEAT_W:0]} + {1'b0, watch_arrived_q == watch_beats_q} :
      {1'b0, watch_arrived_q == watch_beats_q};

  always_comb begin
    for (int i = 0; i < MEM_DEPTH; i++) tracker[i] = u_dma.u_trk_ram.g_flop.mem[i];
  end

  // final bursts in order: write stage, memory, address register, split register
  always_comb begin
    logic [2:0] slot;
    finals = {3'b000, stage_done};
    descs = {3'b000, u_dma.r_valid_s1 && u_dma.r_desc_s1 && u_dma.r_last_s1};
    finals_ahead = {3'b000, stage_done && !last_watch_q};
    watch_final_seen = stage_done && last_watch_q;
    watch_slots = '0;
    watch_order_bad = 1'b0;
    part_bad = 1'b0;
    for (int k = 0; k < MEM_DEPTH; k++) begin
      slot = mem_head_q + k[2:0];
      if (k < mem_count_q && mem_watch_q[slot]) begin
        if (mem_part_q[slot] != (watch_bursts_in[0] ^ watch_slots[0])) watch_order_bad = 1'b1;
        if (watch_slots != 0 && !mem_watch_q[slot-1'b1]) watch_order_bad = 1'b1;
        watch_slots = watch_slots + 1'b1;
      end
      if (k < mem_count_q && !mem_desc_q[slot] && !mem_final_q[slot]) begin
        if (k + 1 < mem_count_q) begin
          if (mem_desc_q[slot+1'b1] || !mem_final_q[slot+1'b1]) part_bad = 1'b1;
          if (mem_watch_q[slot+1'b1] != mem_watch_q[slot]) part_bad = 1'b1;
        end else if (!(u_dma.split_valid_q && !u_dma.ar_valid_q) &&
                     !(u_dma.ar_valid_q && !pending_desc && split_q && part_q)) begin
          part_bad = 1'b1;
        end
      end
      if (k != 0 && k < mem_count_q && mem_watch_q[slot] && !mem_watch_q[slot-1'b1] && watch_arrived_q != 0) begin
        watch_order_bad = 1'b1;
      end
      if (k != 0 && k < mem_count_q && !mem_watch_q[slot] && mem_watch_q[slot-1'b1] && !watch_issued_all) begin
        watch_order_bad = 1'b1;
      end
      if (k < mem_count_q && mem_desc_q[slot]) descs = descs + 1'b1;
      if (k < mem_count_q && mem_final_q[slot] && !mem_desc_q[slot]) begin
        if (mem_watch_q[slot]) watch_final_seen = 1'b1;
        if (!watch_final_seen) finals_ahead = finals_ahead + 1'b1;
        finals = finals + 1'b1;
      end
    end
    if (u_dma.ar_valid_q && pending_desc) descs = descs + 1'b1;
    if (u_dma.ar_valid_q && !pending_desc && pending_final) begin
      if (watch_pending) watch_final_seen = 1'b1;
      if (!watch_final_seen) finals_ahead = finals_ahead + 1'b1;
      finals = finals + 1'b1;
    end
    if (u_dma.split_valid_q) begin
      if (watch_split_pending) watch_final_seen = 1'b1;
      if (!watch_final_seen) finals_ahead = finals_ahead + 1'b1;
      finals = finals + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // tracker slots
      assert (u_dma.trk_cnt_q == mem_count_q + {3'b000, u_dma.ar_valid_q});
      assert (u_dma.trk_cnt_q <= MEM_DEPTH && mem_count_q <= MEM_DEPTH);
      assert (u_dma.trk_wr_ptr_q[2:0] == mem_tail_q + {2'b00, u_dma.ar_valid_q});
      assert (u_dma.trk_wr_ptr_q - u_dma.trk_rd_ptr_q + {3'b000, u_dma.trk_head_valid_q} == u_dma.trk_cnt_q);
      if (u_dma.trk_head_valid_q) begin
        assert (u_dma.trk_head_ptr_q == mem_head_q);
        assert (u_dma.trk_rd_ptr_q[2:0] == mem_head_q + 1'b1);
        assert (u_dma.u_trk_ram.g_flop.rd_data_q == tracker[mem_head_q]);
      end else begin
        assert (u_dma.trk_rd_ptr_q[2:0] == mem_head_q);
      end
      assert (u_dma.r_beat_q == mem_beat_q);
      assert (mem_count_q != 0 ? mem_beat_q <= mem_len_q[mem_head_q] : mem_beat_q == 0);
      if (!u_dma.dma_live_q) assert (u_dma.trk_cnt_q == 0 && !u_dma.split_valid_q && !watch_q);
      for (int i = 0; i < MEM_DEPTH; i++) begin
        if (3'(i - mem_head_q) < mem_count_q) begin
          assert (tracker[i][TRK_DESC] == mem_desc_q[i]);
          assert (tracker[i][TRK_FINAL] == mem_final_q[i]);
          if (mem_desc_q[i]) begin
            assert (mem_len_q[i] == EJ_DESC_BEATS - 1 && !mem_watch_q[i] && mem_final_q[i]);
            assert (snaps_open_q == 0 && bursts_owed_q == 0);
          end
          if (mem_watch_q[i]) begin
            assert (watch_q && !mem_desc_q[i]);
            assert (tracker[i][TRK_BUF] == watch_buf_q);
            assert (tracker[i][TRK_SNAP_LSB+:EJ_SNAP_IDX_W] == watch_snap_q);
            assert (tracker[i][TRK_BEAT_LSB+:BEAT_W] == (mem_part_q[i] ? watch_room[BEAT_W-1:0] : 3'd0));
            assert (mem_len_q[i] == (mem_part_q[i] ? watch_beats_q - watch_room[BEAT_W:0] - 1'b1 :
                watch_split_q ? watch_room[BEAT_W:0] - 1'b1 : watch_beats_q - 1'b1));
            assert (mem_final_q[i] == (mem_part_q[i] || !watch_split_q));
            if (mem_part_q[i]) assert (watch_split_q);
          end
        end
      end

      // address and split registers
      if (u_dma.ar_valid_q) begin
        assert (tracker[pending_slot][TRK_DESC] == pending_desc);
        assert (tracker[pending_slot][TRK_FINAL] == pending_final);
        if (pending_desc) assert (u_dma.ar_len_q == EJ_DESC_BEATS - 1);
        if (!pending_desc) assert (bursts_owed_q != 0);
      end
      assert (bursts_owed_q == {1'b0, u_dma.ar_valid_q && !pending_desc} + {1'b0, u_dma.split_valid_q});
      if (u_dma.split_valid_q) begin
        assert (split_q && part_q == !u_dma.ar_valid_q);
        assert (u_dma.split_addr_q == current_next_page);
        assert (u_dma.split_beats_q == current_beats_q - current_room[BEAT_W:0]);
        assert (u_dma.split_buf_q == current_buf_q && u_dma.split_snap_q == current_snap_q);
        assert (u_dma.split_beat_q == current_room[BEAT_W-1:0]);
      end
      if (u_dma.ar_valid_q && !pending_desc) begin
        assert (u_dma.split_valid_q == (split_q && !part_q));
        assert (u_dma.ar_addr_q == (part_q ? current_next_page : current_addr_q));
        assert (u_dma.ar_len_q == {4'h0, current_part_beats - 1'b1});
        assert (tracker[pending_slot][TRK_BUF] == current_buf_q);
        assert (tracker[pending_slot][TRK_SNAP_LSB+:EJ_SNAP_IDX_W] == current_snap_q);
        assert (tracker[pending_slot][TRK_BEAT_LSB+:BEAT_W] == (part_q ? current_room[BEAT_W-1:0] : 3'd0));
      end
      if (bursts_owed_q != 0) begin
        assert (current_beats_q != 0 && current_beats_q <= EJ_SNAP_BEATS_MAX);
        assert (split_q == ({1'b0, current_addr_q[PAGE_LSB-1:BEAT_LSB]} + {5'b00000, current_beats_q} > 9'd256));
        assert (current_addr_q[EJ_ADDR_W-1:RING_REGION_LSB] != RING_REGION && current_addr_q[BEAT_LSB-1:0] == 0);
        assert (current_next_page[EJ_ADDR_W-1:RING_REGION_LSB] != RING_REGION || !split_q);
      end
      if (watch_q && watch_bursts_ahead_q == 0 && !watch_issued_all) begin
        assert (current_addr_q == watch_addr_q && current_beats_q == watch_beats_q && current_buf_q == watch_buf_q);
        assert (current_snap_q == watch_snap_q && split_q == watch_split_q && part_q == (watch_issued_q != 0));
      end
      if (u_dma.ar_valid_q && pending_desc) begin
        assert (u_dma.ar_addr_q[4:0] == 0);
      end
      if (u_dma.split_valid_q && u_dma.ar_valid_q) assert (!pending_desc);
      if (u_dma.trk_head_valid_q && mem_count_q == 0) assert (u_dma.ar_valid_q);
      if (watch_pending) begin
        assert (u_dma.ar_addr_q == watch_addr_due);
        assert (u_dma.ar_len_q == {4'h0, watch_beats_due - 1'b1});
        assert (tracker[pending_slot][TRK_BUF] == watch_buf_q);
        assert (tracker[pending_slot][TRK_SNAP_LSB+:EJ_SNAP_IDX_W] == watch_snap_q);
        assert (tracker[pending_slot][TRK_BEAT_LSB+:BEAT_W] == ((watch_issued_q != 0) ? watch_room[BEAT_W-1:0] : 3'd0));
        assert (split_q == watch_split_q && part_q == (watch_issued_q != 0));
      end
      if (watch_split_pending) begin
        assert (u_dma.split_addr_q == watch_next_page);
        assert (u_dma.split_beats_q == watch_beats_q - watch_room[BEAT_W:0]);
        assert (u_dma.split_buf_q == watch_buf_q && u_dma.split_snap_q == watch_snap_q);
        assert (u_dma.split_beat_q == watch_room[BEAT_W-1:0]);
      end

      // open requests and the place of the watched one
      assert (snaps_open_q == finals);
      assert (!part_bad);
      assert (desc_open_q == descs);
      if (desc_open_q != 0)
        assert (snaps_open_q == 0 && bursts_owed_q == 0 && !mid_request_q && !watch_q);
      if (watch_q) begin
        assert (watch_done_ahead_q == finals_ahead);
        assert (watch_final_seen);
        assert (!watch_order_bad);
        assert (watch_slots == {2'b00, watch_issued_q - watch_bursts_in});
        if (watch_arrived_q != 0 && watch_arrived_q != watch_beats_q && mem_count_q != 0)
          assert (head_watch);
        if (head_watch && watch_arrived_q == 0) assert (!mid_request_q);
        assert (watch_bursts_ahead_q <= bursts_owed_q);
        if (watch_bursts_ahead_q != 0) assert (watch_issued_q == 0);
        assert (watch_issued_q <= (watch_split_q ? 2'd2 : 2'd1));
        assert (watch_arrived_q <= watch_beats_q);
        if (watch_issued_q == 0) assert (watch_arrived_q == 0);
        if (watch_arrived_q == 0) assert (!watch_err_q && watch_written_q == 0);
        assert (watch_addr_q[BEAT_LSB-1:0] == 0);
        if (mem_count_q != 0 && head_watch) begin
          assert (watch_arrived_q == (mem_part_q[mem_head_q] ? watch_room[BEAT_W:0] : 4'd0) + {1'b0, mem_beat_q});
        end
        if (watch_split_q && watch_issued_q == 1) assert (watch_arrived_q <= watch_room[BEAT_W:0]);
        assert (watch_beats_q != 0 && watch_beats_q <= EJ_SNAP_BEATS_MAX);
        assert (watch_split_q == ({1'b0, watch_addr_q[PAGE_LSB-1:BEAT_LSB]} + {5'b00000, watch_beats_q} > 9'd256));
      end

      // write stage
      assert (u_dma.r_valid_s1 == last_take_q);
      if (u_dma.r_valid_s1) begin
        assert (u_dma.r_desc_s1 == last_desc_q && u_dma.r_last_s1 == last_end_q);
        assert (u_dma.r_final_s1 == last_final_q && u_dma.r_err_s1 == last_err_q);
        assert (u_dma.r_data_s1[MARK_BIT] == last_watch_q);
        if (last_watch_q) begin
          assert (watch_q && !last_desc_q);
          assert (u_dma.r_data_s1[BEAT_W-1:0] == last_label_q);
          assert (u_dma.r_buf_s1 == watch_buf_q && u_dma.r_snap_s1 == watch_snap_q);
          assert (u_dma.r_beat_s1 == last_label_q);
          assert ({1'b0, last_label_q} + 1'b1 == watch_arrived_q);
          if (watch_written_q != 0) assert (last_label_q > watch_last_beat_q);
        end
      end
      if (stage_snap) begin
        assert ((u_dma.snap_err_q || u_dma.r_err_s1) == request_err_last_q);
        if (u_dma.r_last_s1 && u_dma.r_final_s1) begin
          assert (!request_err_q && !mid_request_q);
        end else begin
          assert (request_err_q == request_err_last_q && mid_request_q);
        end
      end else begin
        assert (u_dma.snap_err_q == request_err_q);
      end
      if (!mid_request_q) assert (!request_err_q);
      if (mid_request_q) assert (snaps_open_q != 0);
      if (watch_q) begin
        if (watch_arrived_q != 0 && watch_arrived_q != watch_beats_q)
          assert (mid_request_q && request_err_q == watch_err_q);
        if (watch_arrived_q == watch_beats_q) begin
          assert (stage_done && last_watch_q && request_err_last_q == watch_err_q);
        end
        if (!watch_abort_q) begin
          assert (watch_written_q + {3'b000, u_dma.r_valid_s1 && last_watch_q} == watch_arrived_q);
        end
        if (watch_written_q != 0) assert (watch_last_beat_q < watch_arrived_q);
        if (watch_arrived_q == 0 && mid_request_q) assert (watch_done_ahead_q != 0);
      end
    end
  end

  // non-vacuity
  always_comb begin
    if (rst_n) begin
      cover (watch_done && watch_split_q && watch_beats_q == EJ_SNAP_BEATS_MAX && watch_written_q == watch_beats_q - 1'b1);
      cover (watch_done && watch_split_q && watch_err_q && snaps_open_q == 2);
      cover (watch_done && watch_abort_q && watch_written_q == 0);
      cover (ar_take && mem_count_q == MEM_DEPTH - 1);
      cover (watch_done && watch_snap_q == 3'd7 && watch_buf_q);
      cover (dma_desc_rsp_valid_o);
    end
  end

endmodule

module ej_job_path_cover (
    input logic clk,
    input logic rst_n,
    input logic reg_enable_i,
    input logic reg_abort_i,
    input logic [7:0] reg_starve_i,
    input logic [9:0] reg_urg_prod_i,
    input logic [9:0] reg_nrm_prod_i,
    input logic [1:0] reg_ring_clear_i,
    input logic axi_arready_i,
    input logic axi_rvalid_i,
    input logic [1:0] axi_rresp_i,
    input logic desc_addr_top_i,
    input logic desc_addr_high_i,
    input logic [13:0] desc_addr_low_i,
    input logic [7:0] desc_l_i,
    input logic desc_k_bad_i,
    input logic [7:0] desc_nx_i,
    input logic desc_stride_neg_i,
    input logic [13:0] desc_stride_low_i,
    input logic [1:0] desc_rsvd_i,
    input logic prep_ctx_ready_i,
    input logic prep_buf_release_i,
    input logic prep_buf_release_id_i,
    input logic res_rec_done_i,
    input logic res_wr_err_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  // rings in their own gigabyte, snapshots in the lowest and highest 16 KB
  localparam [EJ_RING_SIZE_W-1:0] RING_SIZE = 2;
  localparam [EJ_ADDR_W-1:0] NRM_BASE = 40'h00_4000_0000;
  localparam [EJ_ADDR_W-1:0] URG_BASE = 40'h00_4010_0000;
  localparam RING_REGION_LSB = 30;
  localparam [EJ_ADDR_W-RING_REGION_LSB-1:0] RING_REGION = 1;
  localparam [7:0] DESC_M = 4;
  localparam [7:0] DESC_K_BAD = 7;
  localparam [15:0] DESC_COUNT = 1;
  localparam CHAIN_MAX = 3;
  localparam MEM_DEPTH = 8;
  localparam MARK_BIT = EJ_AXI_DATA_W - 1;

  logic jobq_busy_o;
  logic jobq_abort_o;
  logic jobq_abort_done_o;
  logic jobq_stopped_o;
  logic [EJ_RING_IDX_W-1:0] jobq_urg_cons_o;
  logic [EJ_RING_IDX_W-1:0] jobq_nrm_cons_o;
  logic jobq_desc_req_valid;
  logic dma_desc_req_ready;
  logic [EJ_ADDR_W-1:0] jobq_desc_req_addr;
  logic dma_desc_rsp_valid;
  logic [EJ_DESC_W-1:0] dma_desc_rsp_data;
  logic dma_desc_rsp_err;
  logic jobq_snap_req_valid;
  logic dma_snap_req_ready;
  logic [EJ_ADDR_W-1:0] jobq_snap_req_addr;
  logic [EJ_SNAP_WORD_W:0] jobq_snap_req_beats;
  logic jobq_snap_req_buf;
  logic [EJ_SNAP_IDX_W-1:0] jobq_snap_req_snap;
  logic dma_snap_done_valid;
  logic dma_snap_done_buf;
  logic dma_snap_done_err;
  logic jobq_ctx_valid_o;
  logic [EJ_CTX_W-1:0] jobq_ctx_o;
  logic [EJ_ADDR_W-1:0] axi_araddr_o;
  logic [EJ_AXI_LEN_W-1:0] axi_arlen_o;
  logic axi_arvalid_o;
  logic axi_rready_o;
  logic axi_rlast_i;
  logic [EJ_AXI_DATA_W-1:0] axi_rdata_i;

  ej_jobq u_jobq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_enable_i         (reg_enable_i),
      .reg_abort_i          (reg_abort_i),
      .reg_starve_i         (reg_starve_i),
      .reg_urg_base_i       (URG_BASE),
      .reg_urg_size_i       (RING_SIZE),
      .reg_urg_prod_i       (reg_urg_prod_i),
      .reg_nrm_base_i       (NRM_BASE),
      .reg_nrm_size_i       (RING_SIZE),
      .reg_nrm_prod_i       (reg_nrm_prod_i),
      .reg_ring_clear_i     (reg_ring_clear_i),
      .reg_chmap_pmax_i     ('0),
      .reg_ly_i             ('0),
      .jobq_urg_cons_o      (jobq_urg_cons_o),
      .jobq_nrm_cons_o      (jobq_nrm_cons_o),
      .jobq_busy_o          (jobq_busy_o),
      .jobq_abort_o         (jobq_abort_o),
      .jobq_abort_done_o    (jobq_abort_done_o),
      .jobq_stopped_o       (jobq_stopped_o),
      .jobq_desc_req_valid_o(jobq_desc_req_valid),
      .dma_desc_req_ready_i (dma_desc_req_ready),
      .jobq_desc_req_addr_o (jobq_desc_req_addr),
      .dma_desc_rsp_valid_i (dma_desc_rsp_valid),
      .dma_desc_rsp_data_i  (dma_desc_rsp_data),
      .dma_desc_rsp_err_i   (dma_desc_rsp_err),
      .jobq_snap_req_valid_o(jobq_snap_req_valid),
      .dma_snap_req_ready_i (dma_snap_req_ready),
      .jobq_snap_req_addr_o (jobq_snap_req_addr),
      .jobq_snap_req_beats_o(jobq_snap_req_beats),
      .jobq_snap_req_buf_o  (jobq_snap_req_buf),
      .jobq_snap_req_snap_o (jobq_snap_req_snap),
      .dma_snap_done_valid_i(dma_snap_done_valid),
      .dma_snap_done_buf_i  (dma_snap_done_buf),
      .dma_snap_done_err_i  (dma_snap_done_err),
      .prep_buf_release_i   (prep_buf_release_i),
      .prep_buf_release_id_i(prep_buf_release_id_i),
      .jobq_ctx_valid_o     (jobq_ctx_valid_o),
      .prep_ctx_ready_i     (prep_ctx_ready_i),
      .jobq_ctx_o           (jobq_ctx_o),
      .res_rec_done_i       (res_rec_done_i),
      .res_wr_err_i         (res_wr_err_i)
  );

  // record writes are idle and prep never reads the buffers
  ej_dma u_dma (
      .clk                  (clk),
      .rst_n                (rst_n),
      .axi_awid_o           (),
      .axi_awaddr_o         (),
      .axi_awlen_o          (),
      .axi_awsize_o         (),
      .axi_awburst_o        (),
      .axi_awlock_o         (),
      .axi_awcache_o        (),
      .axi_awprot_o         (),
      .axi_awqos_o          (),
      .axi_awvalid_o        (),
      .axi_awready_i        (1'b0),
      .axi_wdata_o          (),
      .axi_wstrb_o          (),
      .axi_wlast_o          (),
      .axi_wvalid_o         (),
      .axi_wready_i         (1'b0),
      .axi_bid_i            ('0),
      .axi_bresp_i          ('0),
      .axi_bvalid_i         (1'b0),
      .axi_bready_o         (),
      .axi_arid_o           (),
      .axi_araddr_o         (axi_araddr_o),
      .axi_arlen_o          (axi_arlen_o),
      .axi_arsize_o         (),
      .axi_arburst_o        (),
      .axi_arlock_o         (),
      .axi_arcache_o        (),
      .axi_arprot_o         (),
      .axi_arqos_o          (),
      .axi_arvalid_o        (axi_arvalid_o),
      .axi_arready_i        (axi_arready_i),
      .axi_rid_i            ('0),
      .axi_rdata_i          (axi_rdata_i),
      .axi_rresp_i          (axi_rresp_i),
      .axi_rlast_i          (axi_rlast_i),
      .axi_rvalid_i         (axi_rvalid_i),
      .axi_rready_o         (axi_rready_o),
      .reg_axi_cache_i      ('0),
      .reg_axi_prot_i       ('0),
      .jobq_desc_req_valid_i(jobq_desc_req_valid),
      .dma_desc_req_ready_o (dma_desc_req_ready),
      .jobq_desc_req_addr_i (jobq_desc_req_addr),
      .dma_desc_rsp_valid_o (dma_desc_rsp_valid),
      .dma_desc_rsp_data_o  (dma_desc_rsp_data),
      .dma_desc_rsp_err_o   (dma_desc_rsp_err),
      .jobq_snap_req_valid_i(jobq_snap_req_valid),
      .dma_snap_req_ready_o (dma_snap_req_ready),
      .jobq_snap_req_addr_i (jobq_snap_req_addr),
      .jobq_snap_req_beats_i(jobq_snap_req_beats),
      .jobq_snap_req_buf_i  (jobq_snap_req_buf),
      .jobq_snap_req_snap_i (jobq_snap_req_snap),
      .dma_snap_done_valid_o(dma_snap_done_valid),
      .dma_snap_done_buf_o  (dma_snap_done_buf),
      .dma_snap_done_err_o  (dma_snap_done_err),
      .jobq_abort_i         (jobq_abort_o),
      .prep_snap_rd_en_i    (1'b0),
      .prep_snap_rd_addr_i  ('0),
      .dma_snap_rd_data_o   (),
      .res_rec_valid_i      (1'b0),
      .dma_rec_ready_o      (),
      .res_rec_addr_i       ('0),
      .res_rec_data_i       ('0),
      .dma_rec_done_valid_o (),
      .dma_rec_done_err_o   ()
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    assume (reg_urg_prod_i < RING_SIZE);
    assume (reg_nrm_prod_i < RING_SIZE);
    assume (desc_nx_i < 2 || desc_nx_i > EJ_SNAPS_MAX - 1);
  end

  // handshakes
  logic ar_take;
  logic ar_desc;
  logic r_take;
  logic ctx_take;
  logic buf_write;
  logic [EJ_CODE_W-1:0] ctx_code;
  logic ctx_buf;

  assign ar_take = axi_arvalid_o && axi_arready_i;
  assign ar_desc = axi_araddr_o[EJ_ADDR_W-1:RING_REGION_LSB] == RING_REGION;
  assign r_take = axi_rvalid_i && axi_rready_o;
  assign ctx_take = jobq_ctx_valid_o && prep_ctx_ready_i;
  assign buf_write = u_dma.u_snap_ram.wr_en_i;
  assign ctx_code = jobq_ctx_o[EJ_X_CODE_LSB+:EJ_CODE_W];
  assign ctx_buf = jobq_ctx_o[EJ_X_BUF_LSB];

  // memory, bursts answered in order
  logic [3:0] mem_count_q;
  logic [2:0] mem_head_q;
  logic [2:0] mem_tail_q;
  logic [MEM_DEPTH-1:0] mem_desc_q;
  logic [MEM_DEPTH-1:0][EJ_SNAP_WORD_W-1:0] mem_len_q;
  logic [EJ_SNAP_WORD_W-1:0] mem_beat_q;
  logic head_desc;
  logic r_end;
  logic r_held_q;
  logic [1:0] r_resp_q;

  assign head_desc = mem_desc_q[mem_head_q];
  assign axi_rlast_i = mem_beat_q == mem_len_q[mem_head_q];
  assign r_end = r_take && axi_rlast_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_count_q <= '0;
      mem_head_q <= '0;
      mem_tail_q <= '0;
      mem_beat_q <= '0;
      r_held_q <= 1'b0;
    end else begin
      mem_count_q <= mem_count_q + {3'b000, ar_take} - {3'b000, r_end};
      if (ar_take) mem_tail_q <= mem_tail_q + 1'b1;
      if (r_end) mem_head_q <= mem_head_q + 1'b1;
      if (r_end) mem_beat_q <= '0;
      else if (r_take) mem_beat_q <= mem_beat_q + 1'b1;
      r_held_q <= axi_rvalid_i && !axi_rready_o;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      mem_desc_q[mem_tail_q] <= ar_desc;
      mem_len_q[mem_tail_q]  <= axi_arlen_o[EJ_SNAP_WORD_W-1:0];
    end
    r_resp_q <= axi_rresp_i;
  end

  always_comb begin
    if (rst_n) begin
      if (axi_rvalid_i) assume (mem_count_q != 0);
      if (r_held_q) assume (axi_rvalid_i && axi_rresp_i == r_resp_q);
    end
  end

  // descriptor image, one beat of two at a time
  logic [EJ_ADDR_W-1:0] desc_addr;
  logic [31:0] desc_stride;
  logic [EJ_AXI_DATA_W-1:0] desc_beat;

  assign desc_addr   = {desc_addr_top_i ? 26'h3ff_ffff : 26'h0, desc_addr_low_i};
  assign desc_stride = {{18{desc_stride_neg_i}}, desc_stride_low_i};

  always_comb begin
    desc_beat = '0;
    if (mem_beat_q == 0) begin
      desc_beat[EJ_D_ADDR_LSB+:EJ_ADDR_W] = desc_addr;
      desc_beat[EJ_D_ADDR_LSB+EJ_ADDR_W] = desc_addr_high_i;
      desc_beat[EJ_D_L_LSB+:8] = desc_l_i;
      desc_beat[EJ_D_M_LSB+:8] = DESC_M;
      desc_beat[EJ_D_K_LSB+:8] = desc_k_bad_i ? DESC_K_BAD : 8'd0;
    end else begin
      desc_beat[EJ_D_COUNT_LSB-EJ_AXI_DATA_W+:16] = DESC_COUNT;
      desc_beat[EJ_D_NX_LSB-EJ_AXI_DATA_W+:8] = desc_nx_i;
      desc_beat[EJ_D_MY_LSB-EJ_AXI_DATA_W] = desc_rsvd_i[0];
      desc_beat[EJ_D_STRIDE_LSB-EJ_AXI_DATA_W+:32] = desc_stride;
      desc_beat[EJ_D_START_Y_LSB-EJ_AXI_DATA_W] = desc_rsvd_i[1];
    end
  end

  // descriptor fields of the job
  logic [7:0] l_q;
  logic [7:0] nx_q;

  always_ff @(posedge clk) begin
    if (r_take && head_desc && mem_beat_q == 0) l_q <= desc_l_i;
    if (r_take && head_desc && mem_beat_q != 0) nx_q <= desc_nx_i;
  end

  // bursts and buffer writes of the job
  logic [2:0] bursts_q;
  logic [4:0] written_q;
  logic [1:0] prep_holds_q;
  logic [1:0] chain_count_q;
  logic [EJ_AXI_DATA_W-1:0] snap_beat;

  always_comb begin
    snap_beat = '0;
    snap_beat[MARK_BIT] = 1'b1;
  end

  assign axi_rdata_i = head_desc ? desc_beat : snap_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_q  <= '0;
      written_q <= '0;
    end else if (ar_take && ar_desc) begin
      bursts_q  <= '0;
      written_q <= '0;
    end else begin
      if (ar_take) bursts_q <= bursts_q + 1'b1;
      if (buf_write) written_q <= written_q + 1'b1;
    end
  end

  // prep holds the buffer of a job taken with code OK until it releases it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_holds_q  <= '0;
      chain_count_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (ctx_take && ctx_code == EJ_CODE_OK && ctx_buf == b) prep_holds_q[b] <= 1'b1;
        else if (prep_buf_release_i && prep_buf_release_id_i == b) prep_holds_q[b] <= 1'b0;
      end
      chain_count_q <= chain_count_q + {1'b0, ctx_take} - {1'b0, res_rec_done_i};
    end
  end

  always_comb begin
    if (rst_n) begin
      if (prep_buf_release_i) assume (prep_holds_q[prep_buf_release_id_i]);
      if (res_rec_done_i) assume (chain_count_q != 0);
      if (chain_count_q == CHAIN_MAX) assume (!prep_ctx_ready_i);
    end
  end

  // two snapshots of eight beats, each split in two bursts at 4 KB
  always_comb begin
    if (rst_n) begin
      cover (ctx_take && ctx_code == EJ_CODE_OK && nx_q == 1 && l_q == 32 && bursts_q == 4 && written_q == 16);
      cover (ctx_take && ctx_code == EJ_CODE_SNAP_ERROR && nx_q == 1 && bursts_q == 4);
      cover (ctx_take && ctx_code == EJ_CODE_ABORTED && nx_q == 1 && bursts_q == 3 && mem_count_q == 0);
      cover (jobq_abort_done_o && nx_q == 1 && bursts_q == 4);
    end
  end

endmodule
