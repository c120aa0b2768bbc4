module ej_mstore_sched_prop #(
    parameter M_LOW  = 4,
    parameter M_HIGH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic cov_ctx_valid_i,
    input logic [1023:0] cov_ctx_i,
    input logic mdl_ctx_ready_i,
    input logic jobq_abort_i,
    input logic [4:0] reg_thresh_i,
    input logic [4*24-1:0] rot_r0_i,
    input logic [4*24-1:0] rot_r1_i,
    input logic [4*40-1:0] rot_acc0_i,
    input logic [4*40-1:0] rot_acc1_i,
    input logic cor_valid_i,
    input logic [7:0] cor_tag_i,
    input logic [23:0] cor_x_i,
    input logic [23:0] cor_y_i,
    input logic [23:0] cor_z_i,
    input logic [5:0] cor_shift_i,
    input logic ms_perr_valid_i,
    input logic cov_start_i,
    input logic cov_a_wr_en_i,
    input logic cov_a_wr_col_i,
    input logic [3:0] cov_a_wr_line_i,
    input logic cov_a_wr_half_i,
    input logic [7:0] cov_a_wr_mask_i,
    input logic [8*24-1:0] cov_a_wr_data_i,
    input logic cov_v_wr_en_i,
    input logic [3:0] cov_v_wr_line_i,
    input logic cov_v_wr_half_i,
    input logic [7:0] cov_v_wr_mask_i,
    input logic [8*21-1:0] cov_v_wr_data_i,
    input logic cov_a_wr_inject_i,
    input logic cov_v_wr_inject_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  localparam ELEM_W = 3;

  logic [EJ_CTX_W-1:0] ctx;
  logic cov_own_q;
  logic cov_ctx_valid;
  logic jac_ctx_ready;
  logic jac_own;
  logic jac_rot_valid;
  logic [EJ_ROT_TAG_W-1:0] jac_rot_tag;
  logic jac_ms_a_rd_en;
  logic [EJ_IDX_W-1:0] jac_ms_a_rd_line;
  logic jac_ms_a_rd_half;
  logic jac_ms_a_wr_en;
  logic [EJ_IDX_W-1:0] jac_ms_a_wr_line;
  logic jac_ms_a_wr_half;
  logic [EJ_BANKS-1:0] jac_ms_a_wr_mask;
  logic [EJ_BANKS*EJ_A_W-1:0] jac_ms_a_wr_data;
  logic jac_ms_v_rd_en;
  logic [EJ_IDX_W-1:0] jac_ms_v_rd_line;
  logic jac_ms_v_rd_half;
  logic jac_ms_v_wr_en;
  logic [EJ_IDX_W-1:0] jac_ms_v_wr_line;
  logic jac_ms_v_wr_half;
  logic [EJ_BANKS-1:0] jac_ms_v_wr_mask;
  logic [EJ_BANKS*EJ_V_W-1:0] jac_ms_v_wr_data;
  logic [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data;
  logic [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data;
  logic [EJ_BANKS-1:0] jac_ms_a_rd_keep;
  logic jac_ms_a_rd_off;
  logic [EJ_BANKS-1:0] jac_ms_v_rd_keep;

  logic [EJ_ROT_LAT-1:0] lane_valid_q;
  logic [EJ_ROT_TAG_W-1:0] lane_tag_q[EJ_ROT_LAT];

  assign ctx = cov_ctx_i[EJ_CTX_W-1:0];

  // The Jacobi unit is the only reader of the store. The script cuts its
  // angle done flag and its convergence test, so angles arrive at any time
  // and any sweep may be the last, and a parity error may end any job.
  ej_jac u_jac (
      .clk               (clk),
      .rst_n             (rst_n),
      .cov_ctx_valid_i   (cov_ctx_valid),
      .jac_ctx_ready_o   (jac_ctx_ready),
      .cov_ctx_i         (ctx),
      .jac_ctx_valid_o   (),
      .mdl_ctx_ready_i   (mdl_ctx_ready_i),
      .esp_jac_valid_i(1'b0),
      .esp_jac_ctx_i('0),
      .jac_esp_valid_o(),
      .esp_jac_ready_i(1'b0),
      .jac_ctx_o         (),
      .jac_own_o         (jac_own),
      .jobq_abort_i      (jobq_abort_i),
      .reg_thresh_i      (reg_thresh_i),
      .jac_eig_o         (),
      .jac_eig_idx_o     (),
      .jac_rot_valid_o   (jac_rot_valid),
      .jac_rot_op_o      (),
      .jac_rot_tag_o     (jac_rot_tag),
      .jac_rot_shift_o   (),
      .jac_rot_vsat_o    (),
      .jac_rot_a0_o      (),
      .jac_rot_a1_o      (),
      .jac_rot_b0_o      (),
      .jac_rot_b1_o      (),
      .jac_rot_b2_o      (),
      .jac_rot_b3_o      (),
      .rot_valid_i       (lane_valid_q[EJ_ROT_LAT-1]),
      .rot_tag_i         (lane_tag_q[EJ_ROT_LAT-1]),
      .rot_r0_i          (rot_r0_i),
      .rot_r1_i          (rot_r1_i),
      .rot_acc0_i        (rot_acc0_i),
      .rot_acc1_i        (rot_acc1_i),
      .jac_cor_valid_o   (),
      .jac_cor_op_o      (),
      .jac_cor_tag_o     (),
      .jac_cor_gain_o    (),
      .jac_cor_x_o       (),
      .jac_cor_y_o       (),
      .jac_cor_z_o       (),
      .cor_valid_i       (cor_valid_i),
      .cor_tag_i         (cor_tag_i),
      .cor_x_i           (cor_x_i),
      .cor_y_i           (cor_y_i),
      .cor_z_i           (cor_z_i),
      .cor_shift_i       (cor_shift_i),
      .jac_ms_a_rd_en_o  (jac_ms_a_rd_en),
      .jac_ms_a_rd_line_o(jac_ms_a_rd_line),
      .jac_ms_a_rd_half_o(jac_ms_a_rd_half),
      .ms_a_rd_data_i    (ms_a_rd_data),
      .jac_ms_a_wr_en_o  (jac_ms_a_wr_en),
      .jac_ms_a_wr_line_o(jac_ms_a_wr_line),
      .jac_ms_a_wr_half_o(jac_ms_a_wr_half),
      .jac_ms_a_wr_mask_o(jac_ms_a_wr_mask),
      .jac_ms_a_wr_data_o(jac_ms_a_wr_data),
      .jac_ms_v_rd_en_o  (jac_ms_v_rd_en),
      .jac_ms_v_rd_line_o(jac_ms_v_rd_line),
      .jac_ms_v_rd_half_o(jac_ms_v_rd_half),
      .ms_v_rd_data_i    (ms_v_rd_data),
      .jac_ms_v_wr_en_o  (jac_ms_v_wr_en),
      .jac_ms_v_wr_line_o(jac_ms_v_wr_line),
      .jac_ms_v_wr_half_o(jac_ms_v_wr_half),
      .jac_ms_v_wr_mask_o(jac_ms_v_wr_mask),
      .jac_ms_v_wr_data_o(jac_ms_v_wr_data),
      .jac_ms_a_rd_keep_o(jac_ms_a_rd_keep),
      .jac_ms_a_rd_off_o (jac_ms_a_rd_off),
      .jac_ms_v_rd_keep_o(jac_ms_v_rd_keep),
      .ms_perr_valid_i   (ms_perr_valid_i)
  );

  // lanes: tags return after the lane latency, results are free

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= {lane_valid_q[EJ_ROT_LAT-2:0], jac_own & jac_rot_valid};
    end
  end

  always_ff @(posedge clk) begin
    lane_tag_q[0] <= jac_rot_tag;
    for (int s = 1; s < EJ_ROT_LAT; s++) lane_tag_q[s] <= lane_tag_q[s-1];
  end

  // The covariance pass takes the store while ej_jac is idle, writes any
  // elements and hands the job on. An OK job that is not ZERO_SIGNAL reaches
  // ej_jac only once every element below M of A and V has been written, as
  // the interface specification says of that pass.
  logic cov_take;
  logic cov_hand;

  assign cov_take = rst_n && !cov_own_q && !jac_own && cov_start_i;
  assign cov_ctx_valid = cov_own_q && cov_ctx_valid_i;
  assign cov_hand = cov_ctx_valid && jac_ctx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_own_q <= 1'b0;
    end else if (cov_take) begin
      cov_own_q <= 1'b1;
    end else if (cov_hand) begin
      cov_own_q <= 1'b0;
    end
  end

  // store ports, owner multiplexers as at the top level
  logic ms_a_rd_en;
  logic [EJ_IDX_W-1:0] ms_a_rd_line;
  logic ms_a_rd_half;
  logic [EJ_BANKS-1:0] ms_a_rd_keep;
  logic ms_a_wr_en;
  logic ms_a_wr_col;
  logic [EJ_IDX_W-1:0] ms_a_wr_line;
  logic ms_a_wr_half;
  logic [EJ_BANKS-1:0] ms_a_wr_mask;
  logic [EJ_BANKS*EJ_A_W-1:0] ms_a_wr_data;
  logic ms_v_rd_en;
  logic [EJ_IDX_W-1:0] ms_v_rd_line;
  logic ms_v_rd_half;
  logic [EJ_BANKS-1:0] ms_v_rd_keep;
  logic ms_v_wr_en;
  logic [EJ_IDX_W-1:0] ms_v_wr_line;
  logic ms_v_wr_half;
  logic [EJ_BANKS-1:0] ms_v_wr_mask;
  logic [EJ_BANKS*EJ_V_W-1:0] ms_v_wr_data;

  assign ms_a_rd_en = jac_own & jac_ms_a_rd_en;
  assign ms_a_rd_line = {EJ_IDX_W{jac_own}} & jac_ms_a_rd_line;
  assign ms_a_rd_half = jac_own & jac_ms_a_rd_half;
  assign ms_a_rd_keep = {EJ_BANKS{jac_own}} & jac_ms_a_rd_keep;
  assign ms_a_wr_en = (cov_own_q & cov_a_wr_en_i) | (jac_own & jac_ms_a_wr_en);
  assign ms_a_wr_col = cov_own_q & cov_a_wr_col_i;
  assign ms_a_wr_line = ({EJ_IDX_W{cov_own_q}} & cov_a_wr_line_i) |
      ({EJ_IDX_W{jac_own}} & jac_ms_a_wr_line);
  assign ms_a_wr_half = (cov_own_q & cov_a_wr_half_i) | (jac_own & jac_ms_a_wr_half);
  assign ms_a_wr_mask = ({EJ_BANKS{cov_own_q}} & cov_a_wr_mask_i) |
      ({EJ_BANKS{jac_own}} & jac_ms_a_wr_mask);
  assign ms_a_wr_data = cov_own_q ? cov_a_wr_data_i : jac_ms_a_wr_data;
  assign ms_v_rd_en = jac_own & jac_ms_v_rd_en;
  assign ms_v_rd_line = {EJ_IDX_W{jac_own}} & jac_ms_v_rd_line;
  assign ms_v_rd_half = jac_own & jac_ms_v_rd_half;
  assign ms_v_rd_keep = {EJ_BANKS{jac_own}} & jac_ms_v_rd_keep;
  assign ms_v_wr_en = (cov_own_q & cov_v_wr_en_i) | (jac_own & jac_ms_v_wr_en);
  assign ms_v_wr_line = ({EJ_IDX_W{cov_own_q}} & cov_v_wr_line_i) |
      ({EJ_IDX_W{jac_own}} & jac_ms_v_wr_line);
  assign ms_v_wr_half = (cov_own_q & cov_v_wr_half_i) | (jac_own & jac_ms_v_wr_half);
  assign ms_v_wr_mask = ({EJ_BANKS{cov_own_q}} & cov_v_wr_mask_i) |
      ({EJ_BANKS{jac_own}} & jac_ms_v_wr_mask);
  assign ms_v_wr_data = cov_own_q ? cov_v_wr_data_i : jac_ms_v_wr_data;

  ej_mstore u_mstore (
      .clk             (clk),
      .rst_n           (rst_n),
      .ms_a_rd_en_i    (ms_a_rd_en),
      .ms_a_rd_col_i   (1'b0),
      .ms_a_rd_line_i  (ms_a_rd_line),
      .ms_a_rd_half_i  (ms_a_rd_half),
      .ms_a_rd_data_o  (ms_a_rd_data),
      .ms_a_wr_en_i    (ms_a_wr_en),
      .ms_a_wr_col_i   (ms_a_wr_col),
      .ms_a_wr_line_i  (ms_a_wr_line),
      .ms_a_wr_half_i  (ms_a_wr_half),
      .ms_a_wr_mask_i  (ms_a_wr_mask),
      .ms_a_wr_data_i  (ms_a_wr_data),
      .ms_v_rd_en_i    (ms_v_rd_en),
      .ms_v_rd_col_i   (1'b0),
      .ms_v_rd_line_i  (ms_v_rd_line),
      .ms_v_rd_half_i  (ms_v_rd_half),
      .ms_v_rd_data_o  (ms_v_rd_data),
      .ms_v_wr_en_i    (ms_v_wr_en),
      .ms_v_wr_col_i   (1'b0),
      .ms_v_wr_line_i  (ms_v_wr_line),
      .ms_v_wr_half_i  (ms_v_wr_half),
      .ms_v_wr_mask_i  (ms_v_wr_mask),
      .ms_v_wr_data_i  (ms_v_wr_data),
      .ms_a_rd_keep_i  (ms_a_rd_keep),
      .ms_a_rd_off_i   (jac_own & jac_ms_a_rd_off),
      .ms_v_rd_keep_i  (ms_v_rd_keep),
      .ms_v_rd_phase_i('0),
      .ms_a_wr_inject_i(cov_own_q & cov_a_wr_inject_i),
      .ms_v_wr_inject_i(cov_own_q & cov_v_wr_inject_i),
      .ms_perr_valid_o (),
      .ms_perr_field_o (),
      .ms_perr_bank_o  (),
      .ms_perr_word_o  (),
      .ms_perr_phase_o ()
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    assume (ctx[EJ_X_M_LSB+:EJ_M_W] >= M_LOW && ctx[EJ_X_M_LSB+:EJ_M_W] <= M_HIGH);

    // an A write and a V write of the covariance pass in one cycle name one word
    assume (!(cov_a_wr_en_i && cov_v_wr_en_i) || (!cov_a_wr_col_i &&
        cov_a_wr_line_i == cov_v_wr_line_i && cov_a_wr_half_i == cov_v_wr_half_i));
  end

  // bank ports of the store
  logic [EJ_BANKS-1:0] rd_en;
  logic [EJ_BANKS-1:0] wr_en;
  logic [EJ_BANKS-1:0] a_wr_hit;
  logic [EJ_BANKS-1:0] v_wr_hit;
  logic [EJ_BANK_ADDR_W-1:0] rd_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] wr_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] a_rd_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] v_rd_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] a_wr_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] v_wr_addr[EJ_BANKS];

  for (genvar b = 0; b < EJ_BANKS; b++) begin : g_port
    assign rd_en[b] = u_mstore.g_bank[b].rd_en;
    assign wr_en[b] = u_mstore.g_bank[b].wr_en;
    assign a_wr_hit[b] = u_mstore.g_bank[b].a_wr_hit;
    assign v_wr_hit[b] = u_mstore.g_bank[b].v_wr_hit;
    assign rd_addr[b] = u_mstore.g_bank[b].rd_addr;
    assign wr_addr[b] = u_mstore.g_bank[b].wr_addr;
    assign a_rd_addr[b] = u_mstore.g_bank[b].a_rd_addr;
    assign v_rd_addr[b] = u_mstore.g_bank[b].v_rd_addr;
    assign a_wr_addr[b] = u_mstore.g_bank[b].a_wr_addr;
    assign v_wr_addr[b] = u_mstore.g_bank[b].v_wr_addr;
  end

  // no read and write of one macro word in a cycle, and A and V never need
  // two words of one bank port
  always_comb begin
    for (int b = 0; b < EJ_BANKS; b++) begin
      if (rst_n) begin
        assert (!(rd_en[b] && wr_en[b] && rd_addr[b] == wr_addr[b]));
        assert (!(u_mstore.ms_a_rd_en_i && u_mstore.ms_v_rd_en_i) || a_rd_addr[b] == v_rd_addr[b]);
        assert (!(a_wr_hit[b] && v_wr_hit[b]) || a_wr_addr[b] == v_wr_addr[b]);
      end
    end
  end

  // Up to M = 8 the passes of a step never overlap. The windows below tie
  // every request and lane result in flight to the count of its own pass,
  // which makes the rules above inductive. They are proved with them.
  localparam [3:0] S_APASS = 4'd4;
  localparam [3:0] S_VPASS = 4'd5;
  localparam [3:0] S_OFF = 4'd6;
  localparam [3:0] S_OFF_WAIT = 4'd7;
  localparam [3:0] S_STEP = 4'd8;
  localparam [3:0] S_OUT = 4'd11;
  localparam [1:0] TAG_P1 = 2'd0;
  localparam [1:0] TAG_P2 = 2'd1;
  localparam [1:0] TAG_V = 2'd2;
  localparam [1:0] TAG_MISC = 2'd3;

  // Pass count at which each stage can first hold a request. The second lane
  // request of a pair follows the first by the lanes and the delay line of
  // ej_jac_rows, 8 cycles in all.
  localparam A_ISSUE = 4;
  localparam A_FIRST = A_ISSUE + 1;
  localparam A_DELAY = A_FIRST + EJ_ROT_LAT;
  localparam A_SECOND = A_FIRST + 8;
  localparam A_ROW_WRITE = A_SECOND + EJ_ROT_LAT + 1;
  localparam V_ISSUE = 3;
  localparam V_ROT = V_ISSUE + 1;
  localparam V_ROW_WRITE = V_ROT + EJ_ROT_LAT + 1;
  localparam OFF_STAGES = EJ_ROT_LAT + 5;

  if (M_HIGH <= 8) begin : g_narrow
    logic [3:0] state;
    logic [7:0] rows;
    logic [7:0] pair_rows;
    logic ap_active;
    logic [7:0] ap_count;
    logic vp_active;
    logic [7:0] vp_count;
    logic op_active;
    logic [7:0] op_count;
    logic [1:0] rot_kind;
    logic [1:0] lane_kind[EJ_ROT_LAT];
    logic [OFF_STAGES-1:0] off_last;

    assign state = u_jac.jac_state_q;
    assign rows = {3'd0, u_jac.jac_m_q};
    assign pair_rows = {3'd0, u_jac.jac_half_q, 1'b0};
    assign ap_active = u_jac.u_pass.ap_active_q;
    assign ap_count = u_jac.u_pass.ap_cnt_q;
    assign vp_active = u_jac.u_pass.vp_active_q;
    assign vp_count = u_jac.u_pass.vp_cnt_q;
    assign op_active = u_jac.u_pass.op_active_q;
    assign op_count = u_jac.u_pass.op_cnt_q;
    assign rot_kind = jac_rot_tag[7:6];

    // last norm request in flight: read, lane request, lanes, sum
    assign off_last[0] = u_jac.u_pass.rd1_off_q && u_jac.u_pass.rd1_last_q;
    assign off_last[1] = u_jac.u_pass.rd2_off_q && u_jac.u_pass.rd2_last_q;
    assign off_last[2] = jac_rot_valid && rot_kind == TAG_MISC && jac_rot_tag[0];
    assign off_last[OFF_STAGES-2] = u_jac.off_half_valid_q;
    assign off_last[OFF_STAGES-1] = u_jac.off_valid_q;

    for (genvar s = 0; s < EJ_ROT_LAT; s++) begin : g_lane
      assign lane_kind[s]  = lane_tag_q[s][7:6];
      assign off_last[3+s] = lane_valid_q[s] && lane_kind[s] == TAG_MISC && lane_tag_q[s][0];
    end

    always_comb begin
      if (rst_n) begin
        // sequencer and pass counters
        assert (state <= S_OUT);
        assert (state == 4'd0 || (u_jac.jac_m_q >= M_LOW && u_jac.jac_m_q <= M_HIGH &&
            !u_jac.jac_wide_q && u_jac.jac_groups_q == 4'd1 &&
            {u_jac.jac_half_q, 1'b0} == u_jac.jac_m_q + u_jac.jac_m_q[0]));
        assert (!(ap_active && vp_active) && !(ap_active && op_active) && !(vp_active && op_active));
        assert (!ap_active || (state == S_APASS &&
            ap_count <= (u_jac.u_pass.ap_prime_q ? u_jac.u_pass.ap_end : u_jac.u_pass.ap_done)) ||
            (state == S_STEP && u_jac.u_pass.ap_prime_q && ap_count > u_jac.u_pass.ap_end &&
             ap_count <= u_jac.u_pass.ap_done));
        assert (!vp_active || (state == S_VPASS && vp_count <= u_jac.u_pass.vp_end) ||
            ((state == S_STEP || state == S_OFF) && vp_count > u_jac.u_pass.vp_end &&
             vp_count <= u_jac.u_pass.vp_done));
        assert (!op_active || (state == S_OFF_WAIT && op_count <= rows));
        assert (state != S_APASS || ap_active);
        assert (state != S_VPASS || vp_active);

        // store requests
        assert (!u_jac.u_pass.a_rd_en_q || (ap_active && ap_count >= 1 && ap_count <= pair_rows) ||
            (op_active && op_count >= 1 && op_count <= rows));
        assert (!u_jac.u_pass.v_rd_en_q || (vp_active && vp_count >= 1 && vp_count <= rows));
        assert (!u_jac.u_rows.a_wr_en_q || (ap_active && !u_jac.u_pass.ap_prime_q &&
            ap_count > A_ROW_WRITE && ap_count <= pair_rows + A_ROW_WRITE + 1));
        assert (!u_jac.u_rows.v_wr_en_q || (vp_active && vp_count >= V_ROW_WRITE + 1 &&
            vp_count <= rows + V_ROW_WRITE));

        // lane requests and results of the row passes
        assert (!u_jac.u_pass.iss_valid_q || (u_jac.u_pass.iss_vrow_q ?
            (vp_active && vp_count >= V_ISSUE && vp_count < rows + V_ISSUE) :
            (ap_active && ap_count >= A_ISSUE && ap_count < pair_rows + A_ISSUE)));
        assert (!(jac_rot_valid && rot_kind == TAG_P1) ||
            (ap_active && ap_count >= A_FIRST && ap_count < pair_rows + A_FIRST));
        assert (!(jac_rot_valid && rot_kind == TAG_P2) ||
            (ap_active && ap_count >= A_SECOND && ap_count < pair_rows + A_SECOND));
        assert (!(jac_rot_valid && rot_kind == TAG_V) ||
            (vp_active && vp_count >= V_ROT && vp_count < rows + V_ROT));
        for (int s = 0; s < EJ_ROT_LAT; s++) begin
          assert (!(lane_valid_q[s] && lane_kind[s] == TAG_P1) ||
              (ap_active && ap_count > A_FIRST + s && ap_count <= pair_rows + A_FIRST + s));
          assert (!(lane_valid_q[s] && lane_kind[s] == TAG_P2) ||
              (ap_active && ap_count > A_SECOND + s && ap_count <= pair_rows + A_SECOND + s));
          assert (!(lane_valid_q[s] && lane_kind[s] == TAG_V) ||
              (vp_active && vp_count > V_ROT + s && vp_count <= rows + V_ROT + s));
        end
        for (int d = 1; d <= 3; d++) begin
          assert (!u_jac.u_rows.dl_valid[d] ||
              (ap_active && ap_count >= A_DELAY + d && ap_count < pair_rows + A_DELAY + d));
        end
        assert (!u_jac.u_rows.aw_active_q || (ap_active && ap_count >= A_ROW_WRITE &&
            ap_count <= pair_rows + A_ROW_WRITE &&
            (ap_count != pair_rows + A_ROW_WRITE || u_jac.u_rows.aw_cycle_q[0])));
        assert (!u_jac.u_rows.vw_active_q || (vp_active && vp_count >= V_ROW_WRITE &&
            vp_count < rows + V_ROW_WRITE));

        // norm pass, whose last result ends the wait
        assert (!u_jac.u_pass.rd1_off_q || (op_active && op_count >= 1 && op_count <= rows));
        assert (!u_jac.u_pass.rd2_off_q || (state == S_OFF_WAIT &&
            ((op_active && op_count >= 2) || (!op_active && op_count == rows + 1))));
        assert (!off_last[0] || (op_active && op_count == rows));
        for (int s = 1; s < OFF_STAGES; s++) begin
          assert (!off_last[s] || (state == S_OFF_WAIT && !op_active));
        end
        assert ((off_last & (off_last - 1'b1)) == '0);
      end
    end

    // Step and norm wait lengths. Below M = 9 an A pass covers one group of
    // 16 row-pair slots, 5 cycles of reads before its first lane request, the
    // lanes and 6 cycles of write-back, and a V pass covers M rows, 4 cycles of
    // reads, the lanes and 5 cycles of write-back. The V pass follows the A pass
    // without a gap.
    localparam A_PASS_CYCLES = 16 + 5 + EJ_ROT_LAT + 6;
    localparam V_PASS_EXTRA = 4 + EJ_ROT_LAT + 5;

    logic [7:0] step_age_q;
    logic [7:0] off_age_q;
    logic step_go_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_age_q <= '0;
        off_age_q  <= '0;
        step_go_q  <= 1'b0;
      end else begin
        step_age_q <= (ap_active || vp_active) ? step_age_q + 1'b1 : '0;
        off_age_q <= (state == S_OFF_WAIT) ? off_age_q + 1'b1 : '0;
        step_go_q <= state == S_STEP && !ap_active && !vp_active && u_jac.ang_done &&
            !jobq_abort_i && !u_jac.jac_perr_q;
      end
    end

    always_comb begin
      if (rst_n) begin
        // a step starts once its angles are ready, unless a parity error
        // ends the job
        if (step_go_q) assert (state == S_APASS && ap_active && ap_count == 0);

        // passes end within their length
        assert (!ap_active || ap_count < A_PASS_CYCLES);
        assert (!vp_active || vp_count < rows + V_PASS_EXTRA);
        assert (!ap_active || step_age_q == ap_count);
        assert (!vp_active || step_age_q == A_PASS_CYCLES + vp_count);
        assert (!(ap_active || vp_active) || step_age_q < A_PASS_CYCLES + rows + V_PASS_EXTRA);

        // the norm wait ends with the last norm result
        assert (!op_active || off_age_q == op_count);
        assert (state != S_OFF_WAIT || op_active || off_last != '0);
        for (int s = 0; s < OFF_STAGES; s++) begin
          assert (!off_last[s] || off_age_q == rows + s);
        end
        assert (state != S_OFF_WAIT || off_age_q < rows + OFF_STAGES);
      end
    end
  end

  // Elements written in the job. Up to M = 8 a job uses rows and columns 0
  // to 7 only, so only they are tracked and any other element counts as never
  // written.
  localparam SIDE_W = (M_HIGH <= 8) ? 3 : 4;
  localparam SIDE = 1 << SIDE_W;
  localparam FLAGS = SIDE * SIDE;

  // element (i, j) of an access as {i, j}
  function automatic logic [7:0] element(logic col, logic [EJ_IDX_W-1:0] line, logic half, int t);
    logic [EJ_IDX_W-1:0] along;
    along = {half, t[ELEM_W-1:0]};
    return col ? {along, line} : {line, along};
  endfunction

  function automatic logic tracked(logic [7:0] elem);
    return elem[7:4] < SIDE && elem[3:0] < SIDE;
  endfunction

  function automatic logic [2*SIDE_W-1:0] flag(logic [7:0] elem);
    return {elem[4+:SIDE_W], elem[0+:SIDE_W]};
  endfunction

  logic [FLAGS-1:0] a_written_q;
  logic [FLAGS-1:0] v_written_q;
  logic [FLAGS-1:0] a_written;
  logic [FLAGS-1:0] v_written;

  always_comb begin
    logic [7:0] a_elem;
    logic [7:0] v_elem;
    a_written = cov_take ? '0 : a_written_q;
    v_written = cov_take ? '0 : v_written_q;
    for (int t = 0; t < EJ_BANKS; t++) begin
      a_elem = element(ms_a_wr_col, ms_a_wr_line, ms_a_wr_half, t);
      v_elem = element(1'b0, ms_v_wr_line, ms_v_wr_half, t);
      if (ms_a_wr_en && ms_a_wr_mask[t] && tracked(a_elem)) a_written[flag(a_elem)] = 1'b1;
      if (ms_v_wr_en && ms_v_wr_mask[t] && tracked(v_elem)) v_written[flag(v_elem)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_written_q <= '0;
      v_written_q <= '0;
    end else begin
      a_written_q <= a_written;
      v_written_q <= v_written;
    end
  end

  function automatic logic was_written(logic [FLAGS-1:0] written, logic [7:0] elem);
    return tracked(elem) && written[flag(elem)];
  endfunction

  // every element used by the job
  function automatic logic job_written(logic [FLAGS-1:0] written, logic [EJ_M_W-1:0] size);
    job_written = 1'b1;
    for (int i = 0; i < SIDE; i++) begin
      for (int j = 0; j < SIDE; j++) begin
        if (i < size && j < size && !written[SIDE*i+j]) job_written = 1'b0;
      end
    end
  endfunction

  always_comb begin
    if (rst_n && cov_hand && ctx[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK &&
        !ctx[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL]) begin
      assume (job_written(a_written_q, ctx[EJ_X_M_LSB+:EJ_M_W]));
      assume (job_written(v_written_q, ctx[EJ_X_M_LSB+:EJ_M_W]));
    end
  end

  // A kept element of a read was written in the job before the read. The
  // store belongs to the covariance pass or to ej_jac, never both, and the
  // written flags hold while ej_jac runs a job, which makes the rule
  // inductive.
  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < EJ_BANKS; t++) begin
        if (ms_a_rd_en && ms_a_rd_keep[t]) begin
          assert (was_written(a_written_q, element(1'b0, ms_a_rd_line, ms_a_rd_half, t)));
        end
        if (ms_v_rd_en && ms_v_rd_keep[t]) begin
          assert (was_written(v_written_q, element(1'b0, ms_v_rd_line, ms_v_rd_half, t)));
          assert (was_written(a_written_q, element(1'b0, ms_v_rd_line, ms_v_rd_half, t)));
        end
      end
      assert (!(cov_own_q && jac_own));
      if (jac_own && u_jac.jac_state_q != S_OUT) begin
        assert (job_written(a_written_q, u_jac.jac_m_q));
        assert (job_written(v_written_q, u_jac.jac_m_q));
      end
    end
  end

  // non-vacuity: A rows written, V rows read and element M - 1 checked at
  // the largest size
  logic [EJ_M_W-1:0] size_q;

  always_ff @(posedge clk) begin
    if (u_jac.jac_state_q == 4'd0) size_q <= ctx[EJ_X_M_LSB+:EJ_M_W];
  end

  always_comb begin
    if (rst_n) begin
      cover (jac_own && jac_ms_a_wr_en && size_q == M_HIGH);
      cover (jac_own && jac_ms_v_rd_en && size_q == M_HIGH);
      cover (ms_a_rd_en && ms_a_rd_line == M_HIGH - 1 && ms_a_rd_keep[M_HIGH-1] &&
          size_q == M_HIGH);
      cover (ms_v_rd_en && ms_v_rd_keep[M_HIGH-1] && size_q == M_HIGH);
    end
  end

endmodule
