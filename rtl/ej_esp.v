module ej_esp (
    clk,
    rst_n,
    mdl_ctx_valid_i,
    esp_ctx_ready_o,
    mdl_ctx_i,
    esp_ctx_valid_o,
    spec_ctx_ready_i,
    esp_ctx_o,
    esp_jac_valid_o,
    jac_ctx_ready_i,
    esp_jac_ctx_o,
    jac_esp_valid_i,
    esp_jac_ready_o,
    jac_ctx_i,
    jac_eig_idx_i,
    esp_own_o,
    jobq_abort_i,
    ms_perr_valid_i,
    esp_rot_valid_o,
    esp_rot_op_o,
    esp_rot_tag_o,
    esp_rot_shift_o,
    esp_rot_vsat_o,
    esp_rot_a0_o,
    esp_rot_a1_o,
    esp_rot_b0_o,
    esp_rot_b1_o,
    esp_rot_b2_o,
    esp_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    esp_cor_valid_o,
    esp_cor_op_o,
    esp_cor_tag_o,
    esp_cor_gain_o,
    esp_cor_x_o,
    esp_cor_y_o,
    esp_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i,
    esp_ms_v_rd_en_o,
    esp_ms_v_rd_line_o,
    esp_ms_v_rd_half_o,
    esp_ms_v_rd_keep_o,
    esp_ms_rd_phase_o,
    ms_v_rd_data_i,
    esp_ms_a_wr_en_o,
    esp_ms_a_wr_col_o,
    esp_ms_a_wr_line_o,
    esp_ms_a_wr_half_o,
    esp_ms_a_wr_mask_o,
    esp_ms_a_wr_data_o,
    esp_ms_v_wr_en_o,
    esp_ms_v_wr_line_o,
    esp_ms_v_wr_half_o,
    esp_ms_v_wr_mask_o,
    esp_ms_v_wr_data_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire mdl_ctx_valid_i;
  output wire esp_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] mdl_ctx_i;
  output wire esp_ctx_valid_o;
  input wire spec_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] esp_ctx_o;
  output wire esp_jac_valid_o;
  input wire jac_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] esp_jac_ctx_o;
  input wire jac_esp_valid_i;
  output wire esp_jac_ready_o;
  input wire [EJ_CTX_W-1:0] jac_ctx_i;
  input wire [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx_i;
  output wire esp_own_o;
  input wire jobq_abort_i;
  input wire ms_perr_valid_i;
  output wire esp_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] esp_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] esp_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] esp_rot_shift_o;
  output wire esp_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire esp_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] esp_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] esp_cor_tag_o;
  output wire esp_cor_gain_o;
  output wire [EJ_COR_W-1:0] esp_cor_x_o;
  output wire [EJ_COR_W-1:0] esp_cor_y_o;
  output wire [EJ_ANG_W-1:0] esp_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;
  output wire esp_ms_v_rd_en_o;
  output wire [EJ_IDX_W-1:0] esp_ms_v_rd_line_o;
  output wire esp_ms_v_rd_half_o;
  output wire [EJ_BANKS-1:0] esp_ms_v_rd_keep_o;
  output wire [EJ_MS_PHASE_W-1:0] esp_ms_rd_phase_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;
  output wire esp_ms_a_wr_en_o;
  output wire esp_ms_a_wr_col_o;
  output wire [EJ_IDX_W-1:0] esp_ms_a_wr_line_o;
  output wire esp_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] esp_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] esp_ms_a_wr_data_o;
  output wire esp_ms_v_wr_en_o;
  output wire [EJ_IDX_W-1:0] esp_ms_v_wr_line_o;
  output wire esp_ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] esp_ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] esp_ms_v_wr_data_o;


  // states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ESP_IDLE = 3'd0;
  localparam [STATE_W-1:0] ESP_TLS = 3'd1;
  localparam [STATE_W-1:0] ESP_JAC = 3'd2;
  localparam [STATE_W-1:0] ESP_SOLVE = 3'd3;
  localparam [STATE_W-1:0] ESP_PEN = 3'd4;
  localparam [STATE_W-1:0] ESP_QR = 3'd5;
  localparam [STATE_W-1:0] ESP_ANG = 3'd6;
  localparam [STATE_W-1:0] ESP_OUT = 3'd7;

  localparam M_SEL_W = 3;
  localparam Q_W = 6;

  integer slot;
  integer rank;

  reg [STATE_W-1:0] esp_state_q;
  reg esp_own_q;
  reg [EJ_CTX_W-1:0] esp_ctx_q;
  reg [EJ_CODE_W-1:0] esp_code_q;
  reg esp_mark_q;
  reg esp_abort_q;
  reg esp_start_q;

  // job fields
  wire [EJ_CODE_W-1:0] esp_in_code = mdl_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W];
  wire [EJ_FLAG_W-1:0] esp_in_flag = mdl_ctx_i[EJ_X_FLAG_LSB+:EJ_FLAG_W];
  wire [EJ_K_W-1:0] esp_in_k = mdl_ctx_i[EJ_X_K_LSB+:EJ_K_W];
  wire esp_in_esprit = mdl_ctx_i[EJ_X_METHOD_LSB];
  wire esp_in_work = (esp_in_code == EJ_CODE_OK) && esp_in_esprit &&
      (esp_in_k != {EJ_K_W{1'b0}}) && !esp_in_flag[EJ_FLAG_ZERO_SIGNAL] && !jobq_abort_i;

  wire [EJ_M_W-1:0] esp_m = esp_ctx_q[EJ_X_M_LSB+:EJ_M_W];
  wire [EJ_K_W-1:0] esp_k = esp_ctx_q[EJ_X_K_LSB+:EJ_K_W];
  wire [EJ_K_MAX*EJ_IDX_W-1:0] esp_eigidx = esp_ctx_q[EJ_X_EIGIDX_LSB+:EJ_K_MAX*EJ_IDX_W];
  wire [EJ_CODE_W-1:0] esp_back_code = jac_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W];
  wire [EJ_SWEEP_W-1:0] esp_back_sweeps = jac_ctx_i[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W];
  wire esp_back_cap = jac_ctx_i[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP];

  wire esp_accept = mdl_ctx_valid_i && (esp_state_q == ESP_IDLE);
  wire esp_to_jac = (esp_state_q == ESP_JAC) && jac_ctx_ready_i;
  wire esp_back = (esp_state_q == ESP_SOLVE) && jac_esp_valid_i;
  wire esp_hand_off = (esp_state_q == ESP_OUT) && spec_ctx_ready_i;

  // a parity report or an abort while the unit holds the job stops the running module
  wire esp_stop = esp_mark_q || esp_abort_q;
  wire esp_stopped = esp_stop || (esp_own_q && (ms_perr_valid_i || jobq_abort_i));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esp_mark_q  <= 1'b0;
      esp_abort_q <= 1'b0;
    end else if (esp_accept) begin
      esp_mark_q  <= 1'b0;
      esp_abort_q <= 1'b0;
    end else if (esp_own_q) begin
      esp_mark_q  <= esp_mark_q || ms_perr_valid_i;
      esp_abort_q <= esp_abort_q || jobq_abort_i;
    end
  end

  // modules
  wire tls_run = esp_state_q == ESP_TLS;
  wire pen_run = esp_state_q == ESP_PEN;
  wire qr_run = esp_state_q == ESP_QR;
  wire ang_run = esp_state_q == ESP_ANG;

  wire tls_done;
  wire [EJ_X_TRACE_W-1:0] tls_trace;
  wire [EJ_Q15_W-1:0] tls_angle;
  wire tls_ms_v_rd_en;
  wire [EJ_IDX_W-1:0] tls_ms_v_rd_line;
  wire tls_ms_v_rd_half;
  wire [EJ_BANKS-1:0] tls_ms_v_rd_keep;
  wire tls_rot_valid;
  wire [EJ_ROT_OP_W-1:0] tls_rot_op;
  wire [EJ_ROT_TAG_W-1:0] tls_rot_tag;
  wire [EJ_ROT_SHIFT_W-1:0] tls_rot_shift;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] tls_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] tls_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b3;
  wire tls_cor_valid;
  wire [EJ_COR_OP_W-1:0] tls_cor_op;
  wire [EJ_COR_TAG_W-1:0] tls_cor_tag;
  wire tls_cor_gain;
  wire [EJ_COR_W-1:0] tls_cor_x;
  wire [EJ_COR_W-1:0] tls_cor_y;
  wire [EJ_ANG_W-1:0] tls_cor_z;

  ej_esp_tls u_tls (
      .clk               (clk),
      .rst_n             (rst_n),
      .tls_start_i       (esp_start_q && tls_run),
      .tls_stop_i        (esp_stop),
      .tls_m_i           (esp_m),
      .tls_k_i           (esp_k),
      .tls_idx_i         (esp_eigidx),
      .tls_done_o        (tls_done),
      .tls_trace_o       (tls_trace),
      .tls_angle_o       (tls_angle),
      .tls_ms_v_rd_en_o  (tls_ms_v_rd_en),
      .tls_ms_v_rd_line_o(tls_ms_v_rd_line),
      .tls_ms_v_rd_half_o(tls_ms_v_rd_half),
      .tls_ms_v_rd_keep_o(tls_ms_v_rd_keep),
      .ms_v_rd_data_i    (ms_v_rd_data_i),
      .tls_ms_a_wr_en_o  (esp_ms_a_wr_en_o),
      .tls_ms_a_wr_col_o (esp_ms_a_wr_col_o),
      .tls_ms_a_wr_line_o(esp_ms_a_wr_line_o),
      .tls_ms_a_wr_half_o(esp_ms_a_wr_half_o),
      .tls_ms_a_wr_mask_o(esp_ms_a_wr_mask_o),
      .tls_ms_a_wr_data_o(esp_ms_a_wr_data_o),
      .tls_ms_v_wr_en_o  (esp_ms_v_wr_en_o),
      .tls_ms_v_wr_line_o(esp_ms_v_wr_line_o),
      .tls_ms_v_wr_half_o(esp_ms_v_wr_half_o),
      .tls_ms_v_wr_mask_o(esp_ms_v_wr_mask_o),
      .tls_ms_v_wr_data_o(esp_ms_v_wr_data_o),
      .tls_rot_valid_o   (tls_rot_valid),
      .tls_rot_op_o      (tls_rot_op),
      .tls_rot_tag_o     (tls_rot_tag),
      .tls_rot_shift_o   (tls_rot_shift),
      .tls_rot_a0_o      (tls_rot_a0),
      .tls_rot_a1_o      (tls_rot_a1),
      .tls_rot_b0_o      (tls_rot_b0),
      .tls_rot_b1_o      (tls_rot_b1),
      .tls_rot_b2_o      (tls_rot_b2),
      .tls_rot_b3_o      (tls_rot_b3),
      .rot_valid_i       (rot_valid_i && tls_run),
      .rot_acc0_i        (rot_acc0_i),
      .rot_acc1_i        (rot_acc1_i),
      .tls_cor_valid_o   (tls_cor_valid),
      .tls_cor_op_o      (tls_cor_op),
      .tls_cor_tag_o     (tls_cor_tag),
      .tls_cor_gain_o    (tls_cor_gain),
      .tls_cor_x_o       (tls_cor_x),
      .tls_cor_y_o       (tls_cor_y),
      .tls_cor_z_o       (tls_cor_z),
      .cor_valid_i       (cor_valid_i && tls_run),
      .cor_z_i           (cor_z_i)
  );

  // columns of the k smallest eigenvalues of the second solve
  reg [EJ_K_MAX*EJ_IDX_W-1:0] esp_pen_idx;

  always @(*) begin
    esp_pen_idx = {(EJ_K_MAX * EJ_IDX_W) {1'b0}};
    for (slot = 0; slot < EJ_K_MAX; slot = slot + 1) begin
      for (rank = 0; rank < EJ_M_MAX; rank = rank + 1) begin
        if (slot[EJ_K_W-1:0] < esp_k &&
            {1'b0, esp_k} + slot[EJ_IDX_W-1:0] == rank[EJ_IDX_W-1:0]) begin
          esp_pen_idx[slot*EJ_IDX_W+:EJ_IDX_W] = jac_eig_idx_i[rank*EJ_IDX_W+:EJ_IDX_W];
        end
      end
    end
  end

  // H stays in the pencil registers, and the QR iteration reduces it there
  wire pen_done;
  wire [16*EJ_A_W-1:0] pen_h;
  wire [16*EJ_A_W-1:0] qr_h;
  wire [Q_W-1:0] pen_q;
  wire [EJ_A_W-1:0] pen_d;
  wire [M_SEL_W-1:0] pen_m;
  wire pen_ms_v_rd_en;
  wire [EJ_IDX_W-1:0] pen_ms_v_rd_line;
  wire pen_ms_v_rd_half;
  wire [EJ_BANKS-1:0] pen_ms_v_rd_keep;
  wire pen_rot_valid;
  wire [EJ_ROT_OP_W-1:0] pen_rot_op;
  wire [EJ_ROT_TAG_W-1:0] pen_rot_tag;
  wire [EJ_ROT_SHIFT_W-1:0] pen_rot_shift;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] pen_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] pen_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b3;

  ej_esp_pen u_pen (
      .clk               (clk),
      .rst_n             (rst_n),
      .pen_start_i       (esp_start_q && pen_run),
      .pen_stop_i        (esp_stop),
      .pen_k_i           (esp_k),
      .pen_idx_i         (esp_pen_idx),
      .pen_done_o        (pen_done),
      .pen_h_o           (pen_h),
      .pen_h_load_i      (qr_run),
      .pen_h_i           (qr_h),
      .pen_q_o           (pen_q),
      .pen_d_o           (pen_d),
      .pen_m_o           (pen_m),
      .pen_ms_v_rd_en_o  (pen_ms_v_rd_en),
      .pen_ms_v_rd_line_o(pen_ms_v_rd_line),
      .pen_ms_v_rd_half_o(pen_ms_v_rd_half),
      .pen_ms_v_rd_keep_o(pen_ms_v_rd_keep),
      .ms_v_rd_data_i    (ms_v_rd_data_i),
      .pen_rot_valid_o   (pen_rot_valid),
      .pen_rot_op_o      (pen_rot_op),
      .pen_rot_tag_o     (pen_rot_tag),
      .pen_rot_shift_o   (pen_rot_shift),
      .pen_rot_a0_o      (pen_rot_a0),
      .pen_rot_a1_o      (pen_rot_a1),
      .pen_rot_b0_o      (pen_rot_b0),
      .pen_rot_b1_o      (pen_rot_b1),
      .pen_rot_b2_o      (pen_rot_b2),
      .pen_rot_b3_o      (pen_rot_b3),
      .rot_valid_i       (rot_valid_i && pen_run),
      .rot_tag_i         (rot_tag_i),
      .rot_r0_i          (rot_r0_i),
      .rot_r1_i          (rot_r1_i),
      .rot_acc0_i        (rot_acc0_i),
      .rot_acc1_i        (rot_acc1_i)
  );

  wire qr_done;
  wire [EJ_K_MAX*EJ_A_W-1:0] qr_nu;
  wire [EJ_K_W-1:0] qr_count;
  wire [EJ_ESP_QR_W-1:0] qr_steps;
  wire qr_cap;
  wire qr_fewer;
  wire qr_rot_valid;
  wire [EJ_ROT_OP_W-1:0] qr_rot_op;
  wire [EJ_ROT_TAG_W-1:0] qr_rot_tag;
  wire [EJ_ROT_SHIFT_W-1:0] qr_rot_shift;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] qr_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] qr_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b3;
  wire qr_cor_valid;
  wire [EJ_COR_OP_W-1:0] qr_cor_op;
  wire [EJ_COR_TAG_W-1:0] qr_cor_tag;
  wire qr_cor_gain;
  wire [EJ_COR_W-1:0] qr_cor_x;
  wire [EJ_COR_W-1:0] qr_cor_y;
  wire [EJ_ANG_W-1:0] qr_cor_z;

  ej_esp_qr u_qr (
      .clk           (clk),
      .rst_n         (rst_n),
      .qr_start_i    (esp_start_q && qr_run),
      .qr_stop_i     (esp_stop),
      .qr_k_i        (esp_k),
      .qr_h_i        (pen_h),
      .qr_h_o        (qr_h),
      .qr_done_o     (qr_done),
      .qr_nu_o       (qr_nu),
      .qr_count_o    (qr_count),
      .qr_steps_o    (qr_steps),
      .qr_cap_o      (qr_cap),
      .qr_fewer_o    (qr_fewer),
      .qr_rot_valid_o(qr_rot_valid),
      .qr_rot_op_o   (qr_rot_op),
      .qr_rot_tag_o  (qr_rot_tag),
      .qr_rot_shift_o(qr_rot_shift),
      .qr_rot_a0_o   (qr_rot_a0),
      .qr_rot_a1_o   (qr_rot_a1),
      .qr_rot_b0_o   (qr_rot_b0),
      .qr_rot_b1_o   (qr_rot_b1),
      .qr_rot_b2_o   (qr_rot_b2),
      .qr_rot_b3_o   (qr_rot_b3),
      .rot_valid_i   (rot_valid_i && qr_run),
      .rot_tag_i     (rot_tag_i),
      .rot_r0_i      (rot_r0_i),
      .rot_r1_i      (rot_r1_i),
      .rot_acc0_i    (rot_acc0_i),
      .rot_acc1_i    (rot_acc1_i),
      .qr_cor_valid_o(qr_cor_valid),
      .qr_cor_op_o   (qr_cor_op),
      .qr_cor_tag_o  (qr_cor_tag),
      .qr_cor_gain_o (qr_cor_gain),
      .qr_cor_x_o    (qr_cor_x),
      .qr_cor_y_o    (qr_cor_y),
      .qr_cor_z_o    (qr_cor_z),
      .cor_valid_i   (cor_valid_i && qr_run),
      .cor_tag_i     (cor_tag_i),
      .cor_x_i       (cor_x_i),
      .cor_y_i       (cor_y_i),
      .cor_z_i       (cor_z_i)
  );

  wire ang_done;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] ang_angle;
  wire [EJ_K_W-1:0] ang_nang;
  wire ang_cor_valid;
  wire [EJ_COR_OP_W-1:0] ang_cor_op;
  wire [EJ_COR_TAG_W-1:0] ang_cor_tag;
  wire ang_cor_gain;
  wire [EJ_COR_W-1:0] ang_cor_x;
  wire [EJ_COR_W-1:0] ang_cor_y;
  wire [EJ_ANG_W-1:0] ang_cor_z;

  ej_esp_ang u_ang (
      .clk            (clk),
      .rst_n          (rst_n),
      .ang_start_i    (esp_start_q && ang_run),
      .ang_stop_i     (esp_stop),
      .ang_k_i        (esp_k),
      .ang_m_i        (pen_m),
      .ang_q_i        (pen_q),
      .ang_d_i        (pen_d),
      .ang_nu_i       (qr_nu),
      .ang_count_i    (qr_count),
      .ang_done_o     (ang_done),
      .ang_angle_o    (ang_angle),
      .ang_nang_o     (ang_nang),
      .ang_cor_valid_o(ang_cor_valid),
      .ang_cor_op_o   (ang_cor_op),
      .ang_cor_tag_o  (ang_cor_tag),
      .ang_cor_gain_o (ang_cor_gain),
      .ang_cor_x_o    (ang_cor_x),
      .ang_cor_y_o    (ang_cor_y),
      .ang_cor_z_o    (ang_cor_z),
      .cor_valid_i    (cor_valid_i && ang_run),
      .cor_tag_i      (cor_tag_i),
      .cor_x_i        (cor_x_i),
      .cor_y_i        (cor_y_i),
      .cor_z_i        (cor_z_i)
  );

  // control
  wire esp_module_done = (tls_run && tls_done) || (pen_run && pen_done) || (qr_run && qr_done) ||
      (ang_run && ang_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esp_state_q <= ESP_IDLE;
      esp_own_q   <= 1'b0;
      esp_start_q <= 1'b0;
    end else begin
      esp_start_q <= 1'b0;
      case (esp_state_q)
        ESP_IDLE: begin
          if (esp_accept) begin
            esp_own_q   <= 1'b1;
            esp_start_q <= esp_in_work;
            esp_state_q <= esp_in_work ? ESP_TLS : ESP_OUT;
          end
        end
        ESP_TLS: begin
          if (tls_done) begin
            if (esp_stopped || (esp_k == 3'd1)) begin
              esp_state_q <= ESP_OUT;
            end else begin
              esp_state_q <= ESP_JAC;
            end
          end
        end
        ESP_JAC: begin
          if (esp_to_jac) begin
            esp_own_q   <= 1'b0;
            esp_state_q <= ESP_SOLVE;
          end
        end
        ESP_SOLVE: begin
          if (esp_back) begin
            esp_own_q <= 1'b1;
            if (esp_back_code == EJ_CODE_OK) begin
              esp_start_q <= 1'b1;
              esp_state_q <= ESP_PEN;
            end else begin
              esp_state_q <= ESP_OUT;
            end
          end
        end
        ESP_PEN, ESP_QR, ESP_ANG: begin
          if (esp_module_done) begin
            esp_start_q <= !esp_stopped && !ang_run;
            if (esp_stopped || ang_run) begin
              esp_state_q <= ESP_OUT;
            end else begin
              esp_state_q <= pen_run ? ESP_QR : ESP_ANG;
            end
          end
        end
        ESP_OUT: begin
          if (esp_hand_off) begin
            esp_own_q   <= 1'b0;
            esp_state_q <= ESP_IDLE;
          end
        end
        default: begin
          esp_state_q <= ESP_IDLE;
        end
      endcase
    end
  end

  // job context and results; a stopped job keeps none of them
  wire esp_end_stopped = esp_module_done && esp_stopped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esp_ctx_q  <= {EJ_CTX_W{1'b0}};
      esp_code_q <= {EJ_CODE_W{1'b0}};
    end else begin
      if (esp_accept) begin
        esp_ctx_q  <= mdl_ctx_i;
        esp_code_q <= esp_in_code;
        if ((esp_in_code == EJ_CODE_OK) && jobq_abort_i) begin
          esp_code_q <= EJ_CODE_ABORTED;
        end
      end
      if (tls_run && tls_done && !esp_stopped && (esp_k == 3'd1)) begin
        esp_ctx_q[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W] <= {
          {((EJ_K_MAX - 1) * EJ_Q15_W) {1'b0}}, tls_angle
        };
        esp_ctx_q[EJ_X_NANG_LSB+:EJ_K_W] <= 3'd1;
      end
      if (esp_back) begin
        esp_code_q <= esp_back_code;
        if (esp_back_code == EJ_CODE_OK) begin
          esp_ctx_q[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W] <= esp_back_sweeps;
        end
        esp_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] <=
            esp_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] || esp_back_cap;
      end
      if (qr_run && qr_done && !esp_stopped) begin
        esp_ctx_q[EJ_X_QR2_LSB+:EJ_ESP_QR_W] <= qr_steps;
        esp_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] <=
            esp_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] || qr_cap;
        esp_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS] <=
            esp_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS] || qr_fewer;
      end
      if (ang_run && ang_done && !esp_stopped) begin
        esp_ctx_q[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W] <= ang_angle;
        esp_ctx_q[EJ_X_NANG_LSB+:EJ_K_W] <= ang_nang;
      end
      if (esp_end_stopped) begin
        esp_code_q <= esp_mark_q || (esp_own_q && ms_perr_valid_i) ? EJ_CODE_STORE_ERROR :
            EJ_CODE_ABORTED;
        esp_ctx_q[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W] <= {(EJ_K_MAX * EJ_Q15_W) {1'b0}};
        esp_ctx_q[EJ_X_NANG_LSB+:EJ_K_W] <= {EJ_K_W{1'b0}};
        esp_ctx_q[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W] <= {EJ_SWEEP_W{1'b0}};
        esp_ctx_q[EJ_X_QR2_LSB+:EJ_ESP_QR_W] <= {EJ_ESP_QR_W{1'b0}};
      end
    end
  end

  // context of the second solve
  reg [EJ_CTX_W-1:0] esp_jac_ctx;

  always @(*) begin
    esp_jac_ctx = esp_ctx_q;
    esp_jac_ctx[EJ_X_CODE_LSB+:EJ_CODE_W] = esp_code_q;
    esp_jac_ctx[EJ_X_PASS_LSB] = 1'b1;
    esp_jac_ctx[EJ_X_M_LSB+:EJ_M_W] = {1'b0, esp_k, 1'b0};
    esp_jac_ctx[EJ_X_TRACE_LSB+:EJ_X_TRACE_W] = tls_trace;
  end

  reg [EJ_CTX_W-1:0] esp_ctx_out;

  always @(*) begin
    esp_ctx_out = esp_ctx_q;
    esp_ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W] = esp_code_q;
  end

  assign esp_ctx_ready_o = esp_state_q == ESP_IDLE;
  assign esp_ctx_valid_o = esp_state_q == ESP_OUT;
  assign esp_ctx_o = esp_ctx_out;
  assign esp_jac_valid_o = esp_state_q == ESP_JAC;
  assign esp_jac_ctx_o = esp_jac_ctx;
  assign esp_jac_ready_o = esp_state_q == ESP_SOLVE;
  assign esp_own_o = esp_own_q;

  // shared resources, each module drives zero while it is not running
  assign esp_rot_valid_o = tls_rot_valid | pen_rot_valid | qr_rot_valid;
  assign esp_rot_op_o = tls_rot_op | pen_rot_op | qr_rot_op;
  assign esp_rot_tag_o = tls_rot_tag | pen_rot_tag | qr_rot_tag;
  assign esp_rot_shift_o = tls_rot_shift | pen_rot_shift | qr_rot_shift;
  assign esp_rot_vsat_o = 1'b0;
  assign esp_rot_a0_o = tls_rot_a0 | pen_rot_a0 | qr_rot_a0;
  assign esp_rot_a1_o = tls_rot_a1 | pen_rot_a1 | qr_rot_a1;
  assign esp_rot_b0_o = tls_rot_b0 | pen_rot_b0 | qr_rot_b0;
  assign esp_rot_b1_o = tls_rot_b1 | pen_rot_b1 | qr_rot_b1;
  assign esp_rot_b2_o = tls_rot_b2 | pen_rot_b2 | qr_rot_b2;
  assign esp_rot_b3_o = tls_rot_b3 | pen_rot_b3 | qr_rot_b3;

  assign esp_cor_valid_o = tls_cor_valid | qr_cor_valid | ang_cor_valid;
  assign esp_cor_op_o = tls_cor_op | qr_cor_op | ang_cor_op;
  assign esp_cor_tag_o = tls_cor_tag | qr_cor_tag | ang_cor_tag;
  assign esp_cor_gain_o = tls_cor_gain | qr_cor_gain | ang_cor_gain;
  assign esp_cor_x_o = tls_cor_x | qr_cor_x | ang_cor_x;
  assign esp_cor_y_o = tls_cor_y | qr_cor_y | ang_cor_y;
  assign esp_cor_z_o = tls_cor_z | qr_cor_z | ang_cor_z;

  assign esp_ms_v_rd_en_o = tls_ms_v_rd_en | pen_ms_v_rd_en;
  assign esp_ms_v_rd_line_o = tls_ms_v_rd_line | pen_ms_v_rd_line;
  assign esp_ms_v_rd_half_o = tls_ms_v_rd_half | pen_ms_v_rd_half;
  assign esp_ms_v_rd_keep_o = tls_ms_v_rd_keep | pen_ms_v_rd_keep;
  assign esp_ms_rd_phase_o = tls_ms_v_rd_en ? EJ_MS_PHASE_ESP_SUB :
      (pen_ms_v_rd_en ? EJ_MS_PHASE_ESP_PEN : {EJ_MS_PHASE_W{1'b0}});

endmodule
