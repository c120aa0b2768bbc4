module ej_jac (
    clk,
    rst_n,
    cov_ctx_valid_i,
    jac_ctx_ready_o,
    cov_ctx_i,
    esp_jac_valid_i,
    esp_jac_ctx_i,
    jac_ctx_valid_o,
    mdl_ctx_ready_i,
    jac_esp_valid_o,
    esp_jac_ready_i,
    jac_ctx_o,
    jac_own_o,
    jobq_abort_i,
    reg_thresh_i,
    jac_eig_o,
    jac_eig_idx_o,
    jac_rot_valid_o,
    jac_rot_op_o,
    jac_rot_tag_o,
    jac_rot_shift_o,
    jac_rot_vsat_o,
    jac_rot_a0_o,
    jac_rot_a1_o,
    jac_rot_b0_o,
    jac_rot_b1_o,
    jac_rot_b2_o,
    jac_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    jac_cor_valid_o,
    jac_cor_op_o,
    jac_cor_tag_o,
    jac_cor_gain_o,
    jac_cor_x_o,
    jac_cor_y_o,
    jac_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i,
    cor_shift_i,
    jac_ms_a_rd_en_o,
    jac_ms_a_rd_line_o,
    jac_ms_a_rd_half_o,
    ms_a_rd_data_i,
    jac_ms_a_wr_en_o,
    jac_ms_a_wr_line_o,
    jac_ms_a_wr_half_o,
    jac_ms_a_wr_mask_o,
    jac_ms_a_wr_data_o,
    jac_ms_v_rd_en_o,
    jac_ms_v_rd_line_o,
    jac_ms_v_rd_half_o,
    ms_v_rd_data_i,
    jac_ms_v_wr_en_o,
    jac_ms_v_wr_line_o,
    jac_ms_v_wr_half_o,
    jac_ms_v_wr_mask_o,
    jac_ms_v_wr_data_o,
    jac_ms_a_rd_keep_o,
    jac_ms_a_rd_off_o,
    jac_ms_v_rd_keep_o,
    ms_perr_valid_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  // largest M, 8 for a layout of the unit alone and 16 otherwise
  parameter M_MAX = EJ_M_MAX;

  input wire clk;
  input wire rst_n;
  output wire [EJ_BANKS-1:0] jac_ms_a_rd_keep_o;
  output wire jac_ms_a_rd_off_o;
  output wire [EJ_BANKS-1:0] jac_ms_v_rd_keep_o;
  input wire ms_perr_valid_i;
  input wire cov_ctx_valid_i;
  output wire jac_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] cov_ctx_i;
  input wire esp_jac_valid_i;
  input wire [EJ_CTX_W-1:0] esp_jac_ctx_i;
  output wire jac_ctx_valid_o;
  input wire mdl_ctx_ready_i;
  output wire jac_esp_valid_o;
  input wire esp_jac_ready_i;
  output wire [EJ_CTX_W-1:0] jac_ctx_o;
  output wire jac_own_o;
  input wire jobq_abort_i;
  input wire [EJ_THRESH_W-1:0] reg_thresh_i;
  output wire [M_MAX*EJ_A_W-1:0] jac_eig_o;
  output wire [M_MAX*EJ_IDX_W-1:0] jac_eig_idx_o;
  output wire jac_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] jac_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] jac_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] jac_rot_shift_o;
  output wire jac_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire jac_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] jac_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] jac_cor_tag_o;
  output wire jac_cor_gain_o;
  output wire [EJ_COR_W-1:0] jac_cor_x_o;
  output wire [EJ_COR_W-1:0] jac_cor_y_o;
  output wire [EJ_ANG_W-1:0] jac_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;
  input wire [EJ_COR_SHIFT_W-1:0] cor_shift_i;
  output wire jac_ms_a_rd_en_o;
  output wire [EJ_IDX_W-1:0] jac_ms_a_rd_line_o;
  output wire jac_ms_a_rd_half_o;
  input wire [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data_i;
  output wire jac_ms_a_wr_en_o;
  output wire [EJ_IDX_W-1:0] jac_ms_a_wr_line_o;
  output wire jac_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] jac_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] jac_ms_a_wr_data_o;
  output wire jac_ms_v_rd_en_o;
  output wire [EJ_IDX_W-1:0] jac_ms_v_rd_line_o;
  output wire jac_ms_v_rd_half_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;
  output wire jac_ms_v_wr_en_o;
  output wire [EJ_IDX_W-1:0] jac_ms_v_wr_line_o;
  output wire jac_ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] jac_ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] jac_ms_v_wr_data_o;

  localparam PAIRS = M_MAX / 2;
  localparam PAIR_W = 3;
  localparam GROUP_W = 4;
  localparam LANE_B_W = EJ_LANES * EJ_LANE_B_W;
  localparam THR_SHIFT_W = EJ_THRESH_W + 1;
  localparam OFF_W = EJ_ACC_W + 2;

  // tag kinds
  localparam [1:0] TAG_MISC = 2'd3;

  // sequencer states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_THRESH = 4'd1;
  localparam [STATE_W-1:0] S_THRESH_WAIT = 4'd2;
  localparam [STATE_W-1:0] S_PRIME = 4'd3;
  localparam [STATE_W-1:0] S_APASS = 4'd4;
  localparam [STATE_W-1:0] S_VPASS = 4'd5;
  localparam [STATE_W-1:0] S_OFF = 4'd6;
  localparam [STATE_W-1:0] S_OFF_WAIT = 4'd7;
  localparam [STATE_W-1:0] S_STEP = 4'd8;
  localparam [STATE_W-1:0] S_DRAIN = 4'd9;
  localparam [STATE_W-1:0] S_SORT = 4'd10;
  localparam [STATE_W-1:0] S_OUT = 4'd11;

  localparam [EJ_X_TRACE_W-1:0] TRACE_MAX = (1 << (EJ_A_W - 2)) - 1;

  reg [STATE_W-1:0] jac_state_q;
  reg [EJ_CTX_W-1:0] jac_ctx_q;
  reg [EJ_M_W-1:0] jac_m_q;
  reg jac_wide_q;
  reg [EJ_IDX_W-1:0] jac_half_q;
  reg [GROUP_W-1:0] jac_groups_q;
  reg [EJ_IDX_W-1:0] jac_last_step_q;
  reg [EJ_IDX_W-1:0] jac_step_q;
  reg [EJ_IDX_W-1:0] jac_next_step_q;
  reg [EJ_SWEEP_W-1:0] jac_sweeps_q;
  reg [EJ_ACC_W-1:0] jac_thr_q;

  wire jac_own;
  wire jac_in_valid;
  wire jac_in_pass;
  wire [EJ_CODE_W-1:0] jac_in_code;
  wire jac_in_zero;
  wire [EJ_M_W-1:0] jac_ctx_m;
  wire [EJ_M_W-1:0] jac_ctx_size;
  wire jac_ctx_wide;

  assign jac_own = jac_state_q != S_IDLE;
  assign jac_own_o = jac_own;
  assign jac_ctx_ready_o = jac_state_q == S_IDLE;
  assign jac_ctx_valid_o = (jac_state_q == S_OUT) && !jac_ctx_q[EJ_X_PASS_LSB];
  assign jac_esp_valid_o = (jac_state_q == S_OUT) && jac_ctx_q[EJ_X_PASS_LSB];
  assign jac_ctx_o = jac_ctx_q;

  // Only one of ej_cov and ej_esp can offer, because the chain holds one job.
  // The second solve takes only the fields it uses from ej_esp, which keeps the
  // select off the wide context; the other fields still hold the same job.
  assign jac_in_valid = cov_ctx_valid_i || esp_jac_valid_i;
  assign jac_in_pass = esp_jac_valid_i;
  assign jac_in_code = esp_jac_valid_i ? esp_jac_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] :
      cov_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W];
  assign jac_in_zero = esp_jac_valid_i ? esp_jac_ctx_i[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL] :
      cov_ctx_i[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL];
  assign jac_ctx_m = esp_jac_valid_i ? esp_jac_ctx_i[EJ_X_M_LSB+:EJ_M_W] :
      cov_ctx_i[EJ_X_M_LSB+:EJ_M_W];
  assign jac_ctx_size = jac_ctx_m + {{(EJ_M_W - 1) {1'b0}}, jac_ctx_m[0]};

  // a row spans both halves of a store line only above M = 8
  assign jac_ctx_wide = (M_MAX > EJ_BANKS) && (jac_ctx_m > 5'd8);

  // pair tables, the next step straight from the generator
  wire [PAIRS*EJ_IDX_W-1:0] nxt_p;
  wire [PAIRS*EJ_IDX_W-1:0] nxt_q;
  wire [PAIRS-1:0] nxt_valid;
  wire nxt_phantom;
  wire [M_MAX*PAIR_W-1:0] nxt_col_pair;
  wire [M_MAX-1:0] nxt_col_side;
  reg [PAIRS*EJ_IDX_W-1:0] cur_p_q;
  reg [PAIRS*EJ_IDX_W-1:0] cur_q_q;
  reg [M_MAX*PAIR_W-1:0] cur_col_pair_q;
  reg [M_MAX-1:0] cur_col_side_q;

  ej_jac_order #(
      .M_MAX(M_MAX)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .ord_m_i       (jac_m_q),
      .ord_step_i    (jac_next_step_q),
      .ord_p_o       (nxt_p),
      .ord_q_o       (nxt_q),
      .ord_valid_o   (nxt_valid),
      .ord_phantom_o (nxt_phantom),
      .ord_col_pair_o(nxt_col_pair),
      .ord_col_side_o(nxt_col_side)
  );

  // rotation coefficients of the current step
  wire [PAIRS*EJ_OMC_W-1:0] nxt_omc;
  wire [PAIRS*EJ_SIN_W-1:0] nxt_sin;
  reg [PAIRS*EJ_OMC_W-1:0] cur_omc_q;
  reg [PAIRS*EJ_SIN_W-1:0] cur_sin_q;
  wire ang_done;
  wire ang_clear;
  wire [M_MAX-1:0] piv_row_done_q;
  wire [M_MAX*EJ_A_W-1:0] piv_diag_q;
  wire [PAIRS*EJ_A_W-1:0] piv_apq_q;

  ej_jac_angle #(
      .M_MAX(M_MAX)
  ) u_angle (
      .clk            (clk),
      .rst_n          (rst_n),
      .ang_own_i      (jac_own),
      .ang_clear_i    (ang_clear),
      .ang_p_i        (nxt_p),
      .ang_q_i        (nxt_q),
      .ang_valid_i    (nxt_valid),
      .ang_phantom_i  (nxt_phantom),
      .ang_row_done_i (piv_row_done_q),
      .ang_diag_i     (piv_diag_q),
      .ang_apq_i      (piv_apq_q),
      .ang_omc_o      (nxt_omc),
      .ang_sin_o      (nxt_sin),
      .ang_done_o     (ang_done),
      .jac_cor_valid_o(jac_cor_valid_o),
      .jac_cor_op_o   (jac_cor_op_o),
      .jac_cor_tag_o  (jac_cor_tag_o),
      .jac_cor_gain_o (jac_cor_gain_o),
      .jac_cor_x_o    (jac_cor_x_o),
      .jac_cor_y_o    (jac_cor_y_o),
      .jac_cor_z_o    (jac_cor_z_o),
      .cor_valid_i    (cor_valid_i),
      .cor_tag_i      (cor_tag_i),
      .cor_x_i        (cor_x_i),
      .cor_y_i        (cor_y_i),
      .cor_z_i        (cor_z_i)
  );


  // store reads, capture tags and lane issue slots of the passes
  wire ap_active_q;
  wire ap_prime_q;
  wire ap_at_end;
  wire ap_at_handoff;
  wire vp_active_q;
  wire vp_at_end;
  wire ap_start;
  wire vp_start;
  wire op_start;
  wire rd2_buf_valid_q;
  wire rd2_off_q;
  wire rd2_vrow_q;
  wire rd2_buf_q;
  wire rd2_slot_q;
  wire rd2_first_q;
  wire rd2_last_q;
  wire [EJ_IDX_W-1:0] rd2_line_q;
  wire rd2_half_q;
  wire iss_valid_q;
  wire iss_vrow_q;
  wire [EJ_IDX_W-1:0] iss_index_q;
  wire [1:0] iss_cycle_q;

  ej_jac_pass #(
      .M_MAX(M_MAX)
  ) u_pass (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_m_i           (jac_m_q),
      .pass_wide_i        (jac_wide_q),
      .pass_half_i        (jac_half_q),
      .pass_groups_i      (jac_groups_q),
      .pass_cur_p_i       (cur_p_q),
      .pass_cur_q_i       (cur_q_q),
      .pass_a_start_i     (ap_start),
      .pass_a_prime_i     (jac_state_q == S_PRIME),
      .pass_v_start_i     (vp_start),
      .pass_off_start_i   (op_start),
      .pass_a_active_o    (ap_active_q),
      .pass_a_prime_o     (ap_prime_q),
      .pass_a_end_o       (ap_at_end),
      .pass_a_handoff_o   (ap_at_handoff),
      .pass_v_active_o    (vp_active_q),
      .pass_v_end_o       (vp_at_end),
      .pass_ms_a_rd_en_o  (jac_ms_a_rd_en_o),
      .pass_ms_a_rd_line_o(jac_ms_a_rd_line_o),
      .pass_ms_a_rd_half_o(jac_ms_a_rd_half_o),
      .pass_ms_a_rd_keep_o(jac_ms_a_rd_keep_o),
      .pass_ms_a_rd_off_o (jac_ms_a_rd_off_o),
      .pass_ms_v_rd_en_o  (jac_ms_v_rd_en_o),
      .pass_ms_v_rd_line_o(jac_ms_v_rd_line_o),
      .pass_ms_v_rd_half_o(jac_ms_v_rd_half_o),
      .pass_ms_v_rd_keep_o(jac_ms_v_rd_keep_o),
      .pass_rd_valid_o    (rd2_buf_valid_q),
      .pass_rd_off_o      (rd2_off_q),
      .pass_rd_vrow_o     (rd2_vrow_q),
      .pass_rd_buf_o      (rd2_buf_q),
      .pass_rd_slot_o     (rd2_slot_q),
      .pass_rd_first_o    (rd2_first_q),
      .pass_rd_last_o     (rd2_last_q),
      .pass_rd_line_o     (rd2_line_q),
      .pass_rd_half_o     (rd2_half_q),
      .pass_iss_valid_o   (iss_valid_q),
      .pass_iss_vrow_o    (iss_vrow_q),
      .pass_iss_index_o   (iss_index_q),
      .pass_iss_cycle_o   (iss_cycle_q)
  );

  // row datapath: buffers, crossbars, lane requests and row writes
  wire thr_issue;

  assign thr_issue = jac_state_q == S_THRESH;

  // threshold operands: the clamped trace against its top bits
  wire [EJ_X_TRACE_W-1:0] thr_trace;
  wire [ EJ_LANE_A_W-1:0] thr_clamped;

  assign thr_trace = jac_ctx_q[EJ_X_TRACE_LSB+:EJ_X_TRACE_W];
  assign thr_clamped = (thr_trace > TRACE_MAX) ? TRACE_MAX[EJ_LANE_A_W-1:0] :
      thr_trace[EJ_LANE_A_W-1:0];

  ej_jac_rows #(
      .M_MAX(M_MAX)
  ) u_rows (
      .clk               (clk),
      .rst_n             (rst_n),
      .row_own_i         (jac_own),
      .row_prime_i       (ap_prime_q),
      .row_m_i           (jac_m_q),
      .row_wide_i        (jac_wide_q),
      .row_cur_p_i       (cur_p_q),
      .row_cur_q_i       (cur_q_q),
      .row_cur_col_pair_i(cur_col_pair_q),
      .row_cur_col_side_i(cur_col_side_q),
      .row_cur_omc_i     (cur_omc_q),
      .row_cur_sin_i     (cur_sin_q),
      .row_nxt_p_i       (nxt_p),
      .row_nxt_q_i       (nxt_q),
      .row_nxt_col_pair_i(nxt_col_pair),
      .row_nxt_col_side_i(nxt_col_side),
      .row_rd_valid_i    (rd2_buf_valid_q),
      .row_rd_off_i      (rd2_off_q),
      .row_rd_vrow_i     (rd2_vrow_q),
      .row_rd_buf_i      (rd2_buf_q),
      .row_rd_slot_i     (rd2_slot_q),
      .row_rd_first_i    (rd2_first_q),
      .row_rd_last_i     (rd2_last_q),
      .row_rd_line_i     (rd2_line_q),
      .row_rd_half_i     (rd2_half_q),
      .ms_a_rd_data_i    (ms_a_rd_data_i),
      .ms_v_rd_data_i    (ms_v_rd_data_i),
      .row_iss_valid_i   (iss_valid_q),
      .row_iss_vrow_i    (iss_vrow_q),
      .row_iss_index_i   (iss_index_q),
      .row_iss_cycle_i   (iss_cycle_q),
      .row_thr_issue_i   (thr_issue),
      .row_thr_value_i   (thr_clamped),
      .row_piv_clear_i   (ang_clear),
      .rot_valid_i       (rot_valid_i),
      .rot_tag_i         (rot_tag_i),
      .rot_r0_i          (rot_r0_i),
      .rot_r1_i          (rot_r1_i),
      .row_rot_valid_o   (jac_rot_valid_o),
      .row_rot_op_o      (jac_rot_op_o),
      .row_rot_tag_o     (jac_rot_tag_o),
      .row_rot_vsat_o    (jac_rot_vsat_o),
      .row_rot_a0_o      (jac_rot_a0_o),
      .row_rot_a1_o      (jac_rot_a1_o),
      .row_rot_b0_o      (jac_rot_b0_o),
      .row_rot_b1_o      (jac_rot_b1_o),
      .row_ms_a_wr_en_o  (jac_ms_a_wr_en_o),
      .row_ms_a_wr_line_o(jac_ms_a_wr_line_o),
      .row_ms_a_wr_half_o(jac_ms_a_wr_half_o),
      .row_ms_a_wr_mask_o(jac_ms_a_wr_mask_o),
      .row_ms_a_wr_data_o(jac_ms_a_wr_data_o),
      .row_ms_v_wr_en_o  (jac_ms_v_wr_en_o),
      .row_ms_v_wr_line_o(jac_ms_v_wr_line_o),
      .row_ms_v_wr_half_o(jac_ms_v_wr_half_o),
      .row_ms_v_wr_mask_o(jac_ms_v_wr_mask_o),
      .row_ms_v_wr_data_o(jac_ms_v_wr_data_o),
      .row_piv_row_done_o(piv_row_done_q),
      .row_piv_diag_o    (piv_diag_q),
      .row_piv_apq_o     (piv_apq_q)
  );

  // the second accumulators and the shift count are not used by this unit
  wire unused_results;

  assign unused_results = ^{rot_acc1_i, cor_shift_i};

  assign jac_rot_shift_o = {EJ_ROT_SHIFT_W{1'b0}};
  assign jac_rot_b2_o = {LANE_B_W{1'b0}};
  assign jac_rot_b3_o = {LANE_B_W{1'b0}};

  // off-diagonal norm and threshold
  reg [2*(EJ_ACC_W+1)-1:0] off_half_q;
  reg off_half_valid_q;
  reg [OFF_W-1:0] off_sum_q;
  reg off_valid_q;
  wire rot_misc;
  wire off_result;
  wire thr_result;
  wire [EJ_ACC_W-1:0] thr_product;
  wire [THR_SHIFT_W-1:0] thr_shift;
  wire jac_converged;

  assign rot_misc = jac_own && rot_valid_i && rot_tag_i[EJ_ROT_TAG_W-1-:2] == TAG_MISC;
  assign off_result = rot_misc && rot_tag_i[0];
  assign thr_result = rot_misc && jac_state_q == S_THRESH_WAIT;
  assign thr_product = rot_acc0_i[EJ_ACC_W-1:0];
  assign thr_shift = {reg_thresh_i, 1'b0};
  assign jac_converged = off_sum_q <= {2'd0, jac_thr_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_half_valid_q <= 1'b0;
      off_valid_q <= 1'b0;
    end else begin
      off_half_valid_q <= off_result;
      off_valid_q <= off_half_valid_q;
    end
  end

  always @(posedge clk) begin
    if (off_result) begin
      off_half_q <= {
        {rot_acc0_i[4*EJ_ACC_W-1], rot_acc0_i[3*EJ_ACC_W+:EJ_ACC_W]} +
              {rot_acc0_i[3*EJ_ACC_W-1], rot_acc0_i[2*EJ_ACC_W+:EJ_ACC_W]},
        {rot_acc0_i[2*EJ_ACC_W-1], rot_acc0_i[EJ_ACC_W+:EJ_ACC_W]} +
              {rot_acc0_i[EJ_ACC_W-1], rot_acc0_i[0+:EJ_ACC_W]}
      };
    end
    if (off_half_valid_q) begin
      off_sum_q <= {off_half_q[2*EJ_ACC_W+1], off_half_q[EJ_ACC_W+1+:EJ_ACC_W+1]} +
            {off_half_q[EJ_ACC_W], off_half_q[0+:EJ_ACC_W+1]};
    end
    if (thr_result) begin
      jac_thr_q <= (thr_shift >= EJ_ACC_W) ? {EJ_ACC_W{1'b0}} : thr_product >> thr_shift;
    end
  end

  // eigenvalue sort
  function automatic [EJ_A_W-1:0] pick_diag;
    input [M_MAX*EJ_A_W-1:0] table_bus;
    input [EJ_IDX_W-1:0] sel;
    integer e;
    begin
      pick_diag = {EJ_A_W{1'b0}};
      for (e = 0; e < M_MAX; e = e + 1) begin
        if (sel == e[EJ_IDX_W-1:0]) pick_diag = table_bus[e*EJ_A_W+:EJ_A_W];
      end
    end
  endfunction

  reg [EJ_IDX_W-1:0] srt_index_q;
  wire srt_clear;

  assign srt_clear = jac_in_valid && jac_state_q == S_IDLE;

  ej_jac_sort #(
      .M_MAX(M_MAX)
  ) u_sort (
      .clk        (clk),
      .rst_n      (rst_n),
      .srt_clear_i(srt_clear),
      .srt_valid_i(jac_state_q == S_SORT),
      .srt_value_i(pick_diag(piv_diag_q, srt_index_q)),
      .srt_index_i(srt_index_q),
      .srt_value_o(jac_eig_o),
      .srt_index_o(jac_eig_idx_o)
  );

  // A parity error found by a read of the job marks it, and the job ends at
  // the next step boundary. Every boundary waits for the lane results of the
  // last read of its pass, so the report of that read is always in the mark.
  reg jac_perr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jac_perr_q <= 1'b0;
    end else if (jac_state_q == S_IDLE) begin
      jac_perr_q <= 1'b0;
    end else if (ms_perr_valid_i) begin
      jac_perr_q <= 1'b1;
    end
  end

  // sequencer
  wire step_ready;
  wire step_go;
  wire sweep_end;
  wire table_prime;
  wire table_step;

  assign step_ready = !ap_active_q && !vp_active_q && ang_done;
  assign step_go = jac_state_q == S_STEP && step_ready && !jobq_abort_i && !jac_perr_q;
  assign sweep_end = jac_step_q == jac_last_step_q;

  // the angle unit and the pivot flags are held clear while idle, because a
  // new M or step turns pivots left by the last job into ready ones
  assign ang_clear = (jac_state_q == S_IDLE) || (jac_state_q == S_PRIME) || step_go;
  assign ap_start = ang_clear && jac_own;
  assign vp_start = jac_state_q == S_APASS && !ap_prime_q && ap_at_handoff;
  assign table_prime = jac_state_q == S_THRESH_WAIT && thr_result;
  assign table_step = step_go;
  assign op_start = jac_state_q == S_OFF && !ap_active_q && !vp_active_q && !jac_perr_q;

  // step tables, loaded before the first pass of the job reads them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_p_q <= {(PAIRS * EJ_IDX_W) {1'b0}};
      cur_q_q <= {(PAIRS * EJ_IDX_W) {1'b0}};
      cur_col_pair_q <= {(M_MAX * PAIR_W) {1'b0}};
      cur_col_side_q <= {M_MAX{1'b0}};
    end else if (table_prime || table_step) begin
      cur_p_q <= nxt_p;
      cur_q_q <= nxt_q;
      cur_col_pair_q <= nxt_col_pair;
      cur_col_side_q <= nxt_col_side;
    end
  end

  always @(posedge clk) begin
    if (table_prime || table_step) begin
      cur_omc_q <= table_step ? nxt_omc : {(PAIRS * EJ_OMC_W) {1'b0}};
      cur_sin_q <= table_step ? nxt_sin : {(PAIRS * EJ_SIN_W) {1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jac_state_q <= S_IDLE;
      jac_ctx_q <= {EJ_CTX_W{1'b0}};
      jac_m_q <= {EJ_M_W{1'b0}};
      jac_wide_q <= 1'b0;
      jac_half_q <= {EJ_IDX_W{1'b0}};
      jac_groups_q <= {GROUP_W{1'b0}};
      jac_last_step_q <= {EJ_IDX_W{1'b0}};
      jac_step_q <= {EJ_IDX_W{1'b0}};
      jac_next_step_q <= {EJ_IDX_W{1'b0}};
      jac_sweeps_q <= {EJ_SWEEP_W{1'b0}};
      srt_index_q <= {EJ_IDX_W{1'b0}};
    end else begin
      case (jac_state_q)
        S_IDLE: begin
          if (jac_in_valid) begin
            if (jac_in_pass) begin
              jac_ctx_q[EJ_X_M_LSB+:EJ_M_W] <= jac_ctx_m;
              jac_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= jac_in_code;
              jac_ctx_q[EJ_X_FLAG_LSB+:EJ_FLAG_W] <= esp_jac_ctx_i[EJ_X_FLAG_LSB+:EJ_FLAG_W];
              jac_ctx_q[EJ_X_TRACE_LSB+:EJ_X_TRACE_W] <=
                  esp_jac_ctx_i[EJ_X_TRACE_LSB+:EJ_X_TRACE_W];
            end else begin
              jac_ctx_q <= cov_ctx_i;
            end
            jac_ctx_q[EJ_X_PASS_LSB] <= jac_in_pass;
            jac_ctx_q[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] <= {EJ_SWEEP_W{1'b0}};
            jac_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] <= 1'b0;
            jac_m_q <= jac_ctx_m;
            jac_wide_q <= jac_ctx_wide;
            jac_half_q <= jac_ctx_size[EJ_M_W-1:1];
            jac_groups_q <= jac_ctx_wide ? {1'b0, jac_ctx_size[EJ_M_W-1:2]} +
                {3'd0, jac_ctx_size[1]} : 4'd1;
            jac_last_step_q <= jac_ctx_size[EJ_IDX_W-1:0] - 4'd2;
            jac_next_step_q <= {EJ_IDX_W{1'b0}};
            jac_sweeps_q <= {EJ_SWEEP_W{1'b0}};
            if (jac_in_code != EJ_CODE_OK || jac_in_zero) begin
              jac_state_q <= S_OUT;
            end else if (jobq_abort_i) begin
              jac_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_ABORTED;
              jac_state_q <= S_OUT;
            end else begin
              jac_state_q <= S_THRESH;
            end
          end
        end
        S_THRESH: begin
          jac_state_q <= S_THRESH_WAIT;
        end
        S_THRESH_WAIT: begin
          if (thr_result) begin
            jac_state_q <= S_PRIME;
          end
        end
        S_PRIME: begin
          jac_state_q <= S_APASS;
        end
        S_APASS: begin
          if (ap_prime_q ? ap_at_end : vp_start) begin
            jac_state_q <= ap_prime_q ? S_STEP : S_VPASS;
          end
        end
        S_VPASS: begin
          if (vp_at_end) begin
            jac_state_q <= sweep_end ? S_OFF : S_STEP;
          end
        end
        S_OFF: begin
          if (op_start) begin
            jac_state_q <= S_OFF_WAIT;
          end else if (!ap_active_q && !vp_active_q) begin
            jac_state_q <= S_STEP;
          end
        end
        S_OFF_WAIT: begin
          if (off_valid_q) begin
            jac_sweeps_q <= jac_sweeps_q + 1'b1;
            jac_ctx_q[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] <= jac_sweeps_q + 1'b1;
            if (jac_converged) begin
              jac_state_q <= S_DRAIN;
            end else if (jac_sweeps_q == EJ_SWEEP_MAX - 1) begin
              jac_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] <= 1'b1;
              jac_state_q <= S_DRAIN;
            end else begin
              jac_state_q <= S_STEP;
            end
          end
        end
        S_STEP: begin
          if (step_ready) begin
            if (jac_perr_q) begin
              jac_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_STORE_ERROR;
              jac_ctx_q[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] <= {EJ_SWEEP_W{1'b0}};
              jac_state_q <= S_OUT;
            end else if (jobq_abort_i) begin
              jac_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_ABORTED;
              jac_ctx_q[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] <= {EJ_SWEEP_W{1'b0}};
              jac_state_q <= S_OUT;
            end else begin
              jac_step_q <= jac_next_step_q;
              jac_next_step_q <= (jac_next_step_q == jac_last_step_q) ? {EJ_IDX_W{1'b0}} :
                  jac_next_step_q + 1'b1;
              jac_state_q <= S_APASS;
            end
          end
        end
        S_DRAIN: begin
          srt_index_q <= {EJ_IDX_W{1'b0}};
          if (step_ready) begin
            if (jac_perr_q) begin
              jac_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_STORE_ERROR;
              jac_ctx_q[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] <= {EJ_SWEEP_W{1'b0}};
              jac_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] <= 1'b0;
              jac_state_q <= S_OUT;
            end else begin
              jac_state_q <= S_SORT;
            end
          end
        end
        S_SORT: begin
          srt_index_q <= srt_index_q + 1'b1;
          if ({1'b0, srt_index_q} == jac_m_q - 1'b1) begin
            jac_state_q <= S_OUT;
          end
        end
        S_OUT: begin
          if (jac_ctx_q[EJ_X_PASS_LSB] ? esp_jac_ready_i : mdl_ctx_ready_i) begin
            jac_state_q <= S_IDLE;
          end
        end
        default: begin
          jac_state_q <= S_IDLE;
        end
      endcase
    end
  end

endmodule
