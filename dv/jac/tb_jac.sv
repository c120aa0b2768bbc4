
module tb_jac;

  import ej_jac_ref_pkg::*;

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  // jobs above the unit's largest M are counted and not run
  parameter int M_MAX = EJ_M_MAX;

  import "DPI-C" function void ej_dpi_jac_run(
    input int m,
    input int thresh,
    input int trace,
    input int a_in[256],
    output int a_out[256],
    output int v_out[256],
    output int eig[16],
    output int idx[16],
    output int sweeps,
    output int flags
  );

  localparam int S_STEP = 8;
  localparam int S_DRAIN = 9;
  localparam int S_SORT = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // chain side
  logic cov_ctx_valid;
  logic jac_ctx_ready;
  logic [EJ_CTX_W-1:0] cov_ctx;
  logic jac_ctx_valid;
  logic mdl_ctx_ready;
  logic [EJ_CTX_W-1:0] jac_ctx;
  logic jac_own;
  logic jobq_abort;
  logic [EJ_THRESH_W-1:0] reg_thresh;
  logic [M_MAX*EJ_A_W-1:0] jac_eig;
  logic [M_MAX*EJ_IDX_W-1:0] jac_eig_idx;

  // lanes
  logic jac_rot_valid;
  logic [EJ_ROT_OP_W-1:0] jac_rot_op;
  logic [EJ_ROT_TAG_W-1:0] jac_rot_tag;
  logic [EJ_ROT_SHIFT_W-1:0] jac_rot_shift;
  logic jac_rot_vsat;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a0;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] jac_rot_a1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b0;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b2;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] jac_rot_b3;
  logic rot_valid;
  logic [EJ_ROT_TAG_W-1:0] rot_tag;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r0;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r1;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc0;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc1;
  logic [EJ_SAT_W-1:0] rot_sat_count;
  logic rot_sat_clear;

  // cordic
  logic jac_cor_valid;
  logic [EJ_COR_OP_W-1:0] jac_cor_op;
  logic [EJ_COR_TAG_W-1:0] jac_cor_tag;
  logic jac_cor_gain;
  logic [EJ_COR_W-1:0] jac_cor_x;
  logic [EJ_COR_W-1:0] jac_cor_y;
  logic [EJ_ANG_W-1:0] jac_cor_z;
  logic cor_valid;
  logic [EJ_COR_TAG_W-1:0] cor_tag;
  logic [EJ_COR_W-1:0] cor_x;
  logic [EJ_COR_W-1:0] cor_y;
  logic [EJ_ANG_W-1:0] cor_z;
  logic [EJ_COR_SHIFT_W-1:0] cor_shift;

  // matrix store, from the unit and from the loader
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

  logic ld_col = 1'b0;
  logic [EJ_BANKS-1:0] ld_mask = '1;
  logic ld_rd_en = 1'b0;
  logic [EJ_IDX_W-1:0] ld_rd_line = '0;
  logic ld_rd_half = 1'b0;
  logic ld_a_wr_en = 1'b0;
  logic [EJ_IDX_W-1:0] ld_a_wr_line = '0;
  logic ld_a_wr_half = 1'b0;
  logic [EJ_BANKS*EJ_A_W-1:0] ld_a_wr_data = '0;
  logic ld_v_wr_en = 1'b0;
  logic [EJ_IDX_W-1:0] ld_v_wr_line = '0;
  logic ld_v_wr_half = 1'b0;
  logic [EJ_BANKS*EJ_V_W-1:0] ld_v_wr_data = '0;

  ej_jac #(
      .M_MAX(M_MAX)
  ) u_jac (
      .clk               (clk),
      .rst_n             (rst_n),
      .cov_ctx_valid_i   (cov_ctx_valid),
      .jac_ctx_ready_o   (jac_ctx_ready),
      .cov_ctx_i         (cov_ctx),
      .jac_ctx_valid_o   (jac_ctx_valid),
      .mdl_ctx_ready_i   (mdl_ctx_ready),
      .jac_ctx_o         (jac_ctx),
      .jac_own_o         (jac_own),
      .jobq_abort_i      (jobq_abort),
      .reg_thresh_i      (reg_thresh),
      .jac_eig_o         (jac_eig),
      .jac_eig_idx_o     (jac_eig_idx),
      .jac_rot_valid_o   (jac_rot_valid),
      .jac_rot_op_o      (jac_rot_op),
      .jac_rot_tag_o     (jac_rot_tag),
      .jac_rot_shift_o   (jac_rot_shift),
      .jac_rot_vsat_o    (jac_rot_vsat),
      .jac_rot_a0_o      (jac_rot_a0),
      .jac_rot_a1_o      (jac_rot_a1),
      .jac_rot_b0_o      (jac_rot_b0),
      .jac_rot_b1_o      (jac_rot_b1),
      .jac_rot_b2_o      (jac_rot_b2),
      .jac_rot_b3_o      (jac_rot_b3),
      .rot_valid_i       (rot_valid),
      .rot_tag_i         (rot_tag),
      .rot_r0_i          (rot_r0),
      .rot_r1_i          (rot_r1),
      .rot_acc0_i        (rot_acc0),
      .rot_acc1_i        (rot_acc1),
      .jac_cor_valid_o   (jac_cor_valid),
      .jac_cor_op_o      (jac_cor_op),
      .jac_cor_tag_o     (jac_cor_tag),
      .jac_cor_gain_o    (jac_cor_gain),
      .jac_cor_x_o       (jac_cor_x),
      .jac_cor_y_o       (jac_cor_y),
      .jac_cor_z_o       (jac_cor_z),
      .cor_valid_i       (cor_valid),
      .cor_tag_i         (cor_tag),
      .cor_x_i           (cor_x),
      .cor_y_i           (cor_y),
      .cor_z_i           (cor_z),
      .cor_shift_i       (cor_shift),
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
      .jac_ms_v_wr_data_o(jac_ms_v_wr_data)
  );

  // owner gating as at the top level
  ej_rot u_rot (
      .clk            (clk),
      .rst_n          (rst_n),
      .rot_valid_i    (jac_own & jac_rot_valid),
      .rot_op_i       (jac_own ? jac_rot_op : '0),
      .rot_tag_i      (jac_own ? jac_rot_tag : '0),
      .rot_shift_i    (jac_own ? jac_rot_shift : '0),
      .rot_vsat_i     (jac_own & jac_rot_vsat),
      .rot_a0_i       (jac_own ? jac_rot_a0 : '0),
      .rot_a1_i       (jac_own ? jac_rot_a1 : '0),
      .rot_b0_i       (jac_own ? jac_rot_b0 : '0),
      .rot_b1_i       (jac_own ? jac_rot_b1 : '0),
      .rot_b2_i       (jac_own ? jac_rot_b2 : '0),
      .rot_b3_i       (jac_own ? jac_rot_b3 : '0),
      .rot_sat_clear_i(rot_sat_clear),
      .rot_valid_o    (rot_valid),
      .rot_tag_o      (rot_tag),
      .rot_r0_o       (rot_r0),
      .rot_r1_o       (rot_r1),
      .rot_acc0_o     (rot_acc0),
      .rot_acc1_o     (rot_acc1),
      .rot_sat_count_o(rot_sat_count)
  );

  ej_cordic u_cor (
      .clk        (clk),
      .rst_n      (rst_n),
      .cor_valid_i(jac_own & jac_cor_valid),
      .cor_op_i   (jac_own ? jac_cor_op : '0),
      .cor_tag_i  (jac_own ? jac_cor_tag : '0),
      .cor_gain_i (jac_own & jac_cor_gain),
      .cor_x_i    (jac_own ? jac_cor_x : '0),
      .cor_y_i    (jac_own ? jac_cor_y : '0),
      .cor_z_i    (jac_own ? jac_cor_z : '0),
      .cor_valid_o(cor_valid),
      .cor_tag_o  (cor_tag),
      .cor_x_o    (cor_x),
      .cor_y_o    (cor_y),
      .cor_z_o    (cor_z),
      .cor_shift_o(cor_shift)
  );

  ej_mstore u_ms (
      .clk           (clk),
      .rst_n         (rst_n),
      .ms_a_rd_en_i  (jac_own ? jac_ms_a_rd_en : ld_rd_en),
      .ms_a_rd_col_i (jac_own ? 1'b0 : ld_col),
      .ms_a_rd_line_i(jac_own ? jac_ms_a_rd_line : ld_rd_line),
      .ms_a_rd_half_i(jac_own ? jac_ms_a_rd_half : ld_rd_half),
      .ms_a_rd_data_o(ms_a_rd_data),
      .ms_a_wr_en_i  (jac_own ? jac_ms_a_wr_en : ld_a_wr_en),
      .ms_a_wr_col_i (jac_own ? 1'b0 : ld_col),
      .ms_a_wr_line_i(jac_own ? jac_ms_a_wr_line : ld_a_wr_line),
      .ms_a_wr_half_i(jac_own ? jac_ms_a_wr_half : ld_a_wr_half),
      .ms_a_wr_mask_i(jac_own ? jac_ms_a_wr_mask : ld_mask),
      .ms_a_wr_data_i(jac_own ? jac_ms_a_wr_data : ld_a_wr_data),
      .ms_v_rd_en_i  (jac_own ? jac_ms_v_rd_en : ld_rd_en),
      .ms_v_rd_col_i (jac_own ? 1'b0 : ld_col),
      .ms_v_rd_line_i(jac_own ? jac_ms_v_rd_line : ld_rd_line),
      .ms_v_rd_half_i(jac_own ? jac_ms_v_rd_half : ld_rd_half),
      .ms_v_rd_data_o(ms_v_rd_data),
      .ms_v_wr_en_i  (jac_own ? jac_ms_v_wr_en : ld_v_wr_en),
      .ms_v_wr_col_i (1'b0),
      .ms_v_wr_line_i(jac_own ? jac_ms_v_wr_line : ld_v_wr_line),
      .ms_v_wr_half_i(jac_own ? jac_ms_v_wr_half : ld_v_wr_half),
      .ms_v_wr_mask_i(jac_own ? jac_ms_v_wr_mask : ld_mask),
      .ms_v_wr_data_i(jac_own ? jac_ms_v_wr_data : ld_v_wr_data)
  );

  // bank images, element (i, j) in bank (i + j) mod 8 at 2 i + j / 8
  logic [EJ_A_W-1:0] a_bank[EJ_BANKS][EJ_BANK_DEPTH];
  logic [EJ_V_W-1:0] v_bank[EJ_BANKS][EJ_BANK_DEPTH];

  // A in the low bits of the bank word, V above it
  for (genvar b = 0; b < EJ_BANKS; b++) begin : g_image
    always_comb begin
      for (int w = 0; w < EJ_BANK_DEPTH; w++) begin
`ifdef EJ_RAM_MACRO
        a_bank[b][w] = u_ms.g_bank[b].u_ram.g_small.u_rf.mem[w][EJ_A_W-1:0];
        v_bank[b][w] = u_ms.g_bank[b].u_ram.g_small.u_rf.mem[w][EJ_A_W+:EJ_V_W];
`else
        a_bank[b][w] = u_ms.g_bank[b].u_ram.g_flop.mem[w][EJ_A_W-1:0];
        v_bank[b][w] = u_ms.g_bank[b].u_ram.g_flop.mem[w][EJ_A_W+:EJ_V_W];
`endif
      end
    end
  end

  function automatic longint store_a(int i, int j);
    return longint'(signed'(a_bank[(i+j)%8][2*i+j/8]));
  endfunction

  function automatic longint store_v(int i, int j);
    return longint'(signed'(v_bank[(i+j)%8][2*i+j/8]));
  endfunction

  // results
  int fails = 0;
  int checks = 0;
  int jobs = 0;
  int jobs_above = 0;
  string fail_log[$];

  task automatic fail(string what);
    fails++;
    if (fail_log.size() < 40) fail_log.push_back(what);
    $display("FAIL: %s", what);
  endtask

  // loader, as the covariance phase leaves the store
  task automatic load(input mat_t a, input int m);
    for (int i = 0; i < EJ_M_MAX; i++) begin
      for (int h = 0; h < 2; h++) begin
        @(negedge clk);
        ld_a_wr_en   = 1'b1;
        ld_a_wr_line = i[EJ_IDX_W-1:0];
        ld_a_wr_half = h[0];
        ld_v_wr_en   = 1'b1;
        ld_v_wr_line = i[EJ_IDX_W-1:0];
        ld_v_wr_half = h[0];
        for (int t = 0; t < 8; t++) begin
          ld_a_wr_data[t*EJ_A_W+:EJ_A_W] = (i < m && 8 * h + t < m) ? a[i][8*h+t][EJ_A_W-1:0] :
              $urandom();
          ld_v_wr_data[t*EJ_V_W+:EJ_V_W] = (i == 8 * h + t && i < m) ? (1 << 20) - 1 :
              ((i < m && 8 * h + t < m) ? 0 : $urandom());
        end
      end
    end
    @(negedge clk);
    ld_a_wr_en = 1'b0;
    ld_v_wr_en = 1'b0;
  endtask

  // matrices
  function automatic mat_t random_psd(int m, int rank);
    real x[16][16];
    real s[16][16];
    real trace;
    mat_t a;
    for (int i = 0; i < m; i++)
    for (int k = 0; k < rank; k++) x[i][k] = (real'($urandom_range(0, 2000000)) - 1.0e6) / 1.0e6;
    trace = 0.0;
    for (int i = 0; i < m; i++) begin
      for (int j = 0; j < m; j++) begin
        s[i][j] = 0.0;
        for (int k = 0; k < rank; k++) s[i][j] += x[i][k] * x[j][k];
      end
      trace += s[i][i];
    end
    for (int i = 0; i < 16; i++) for (int j = 0; j < 16; j++) a[i][j] = 0;
    for (int i = 0; i < m; i++)
    for (int j = i; j < m; j++) begin
      a[i][j] = longint'($rtoi(s[i][j] / trace * 0.45 * 8388608.0));
      a[j][i] = a[i][j];
    end
    return a;
  endfunction

  // one job through the cluster
  int step_cycles [$];
  int sweep_cycles[$];

  task automatic run_job(input string name, input mat_t a_in, input int m, input int e,
                         input bit zero_signal = 1'b0, input int code = 0,
                         input int abort_at_step = -1, input bit never_converge = 1'b0);
    jac_ref ref_model;
    mat_t snaps_a[$];
    mat_t snaps_v[$];
    int ref_sweeps;
    bit ref_cap;
    longint trace;
    longint thr;
    longint ref_eig[N];
    int ref_idx[N];
    int advances;
    int snap_count;
    longint last_advance;
    longint sweep_start;
    bit run;
    logic [EJ_CTX_W-1:0] ctx;
    int worst_v;
    real orth;
    real worst_orth;
    int dpi_a_in[256];
    int dpi_a[256];
    int dpi_v[256];
    int dpi_eig[16];
    int dpi_idx[16];
    int dpi_sweeps;
    int dpi_flags;

    if (only != "" && only != name) return;
    if (m > M_MAX) begin
      jobs_above++;
      return;
    end
    jobs++;
    run   = (code == 0) && !zero_signal && abort_at_step == -1;
    trace = 0;
    for (int i = 0; i < m; i++) trace += a_in[i][i];

    // reference
    ref_model   = new(m);
    ref_model.a = a_in;
    for (int i = 0; i < N; i++)
      for (int j = 0; j < N; j++) ref_model.v[i][j] = (i == j) ? (1 << 20) - 1 : 0;
    ref_sweeps = 0;
    ref_cap = 1'b0;
    thr = ref_model.threshold(trace, e);
    if (run) begin
      for (int sweep = 1; sweep <= EJ_SWEEP_MAX; sweep++) begin
        for (int s = 0; s < ref_model.steps; s++) begin
          ref_model.step(s);
          snaps_a.push_back(ref_model.a);
          snaps_v.push_back(ref_model.v);
          if (ref_model.drift_bound > 0.0 &&
              real'(ref_model.drift < 0 ? -ref_model.drift : ref_model.drift) > ref_model.drift_bound)
            fail($sformatf(
                 "%s: trace drift %0d above the bound %f",
                 name,
                 ref_model.drift,
                 ref_model.drift_bound
                 ));
        end
        ref_sweeps = sweep;
        if (ref_model.off_norm() <= thr && !never_converge) break;
        if (sweep == EJ_SWEEP_MAX) ref_cap = 1'b1;
      end
    end
    ref_model.sort(ref_eig, ref_idx);

    load(a_in, m);
    if (never_converge) force u_jac.jac_converged = 1'b0;

    ctx = '0;
    ctx[EJ_X_TAG_LSB+:32] = $urandom();
    ctx[EJ_X_M_LSB+:EJ_M_W] = m[EJ_M_W-1:0];
    ctx[EJ_X_TRACE_LSB+:EJ_X_TRACE_W] = trace[EJ_X_TRACE_W-1:0];
    ctx[EJ_X_CODE_LSB+:EJ_CODE_W] = code[EJ_CODE_W-1:0];
    ctx[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL] = zero_signal;
    ctx[EJ_X_EXP_LSB+:EJ_EXP_W] = 8'h5A;
    @(negedge clk);
    reg_thresh = e[EJ_THRESH_W-1:0];
    cov_ctx = ctx;
    cov_ctx_valid = 1'b1;
    // -2 asks for the abort to be already raised when the job arrives
    if (abort_at_step == -2) jobq_abort = 1'b1;
    do @(posedge clk); while (!jac_ctx_ready);
    @(negedge clk);
    cov_ctx_valid = 1'b0;
    cov_ctx = '0;

    // follow the steps; at each step boundary the store holds the last step's result
    advances = 0;
    snap_count = 0;
    last_advance = 0;
    sweep_start = 0;
    forever begin
      @(negedge clk);
      if (jac_ctx_valid) break;
      if (!((u_jac.jac_state_q == S_STEP || u_jac.jac_state_q == S_DRAIN) && u_jac.step_ready))
        continue;
      if (u_jac.jac_state_q == S_STEP && abort_at_step >= 0 && advances == abort_at_step)
        jobq_abort = 1'b1;
      if (advances > 0 && snap_count < snaps_a.size()) begin
        for (int i = 0; i < m; i++) begin
          for (int j = 0; j < m; j++) begin
            checks++;
            if (store_a(i, j) != store_a(j, i))
              fail($sformatf("%s: step %0d A not symmetric at (%0d,%0d)", name, snap_count, i, j));
            if (store_a(i, j) != snaps_a[snap_count][i][j])
              fail($sformatf(
                   "%s: step %0d A(%0d,%0d) %0d expected %0d",
                   name,
                   snap_count,
                   i,
                   j,
                   store_a(
                       i, j
                   ),
                   snaps_a[snap_count][i][j]
                   ));
            if (store_v(i, j) != snaps_v[snap_count][i][j])
              fail($sformatf(
                   "%s: step %0d V(%0d,%0d) %0d expected %0d",
                   name,
                   snap_count,
                   i,
                   j,
                   store_v(
                       i, j
                   ),
                   snaps_v[snap_count][i][j]
                   ));
            if (fails > 30) $fatal(1, "too many failures");
          end
        end
        snap_count++;
        if (m == M_MAX && advances > 1) step_cycles.push_back(int'(($time - last_advance) / 2));
        if (m == M_MAX && snap_count % ref_model.steps == 0) begin
          if (sweep_start != 0) sweep_cycles.push_back(int'(($time - sweep_start) / 2));
          sweep_start = $time;
        end
      end
      last_advance = $time;
      advances++;
    end
    jobq_abort = 1'b0;
    if (never_converge) release u_jac.jac_converged;

    // context and results, once the unit has handed the job on
    while (jac_own) @(negedge clk);
    checks++;
    if (jac_ctx[EJ_X_TAG_LSB+:32] != ctx[EJ_X_TAG_LSB+:32] ||
        jac_ctx[EJ_X_EXP_LSB+:EJ_EXP_W] != ctx[EJ_X_EXP_LSB+:EJ_EXP_W])
      fail($sformatf("%s: context fields not copied", name));
    if (abort_at_step != -1) begin
      if (jac_ctx[EJ_X_CODE_LSB+:EJ_CODE_W] != EJ_CODE_ABORTED)
        fail($sformatf("%s: abort not reported", name));
    end else if (jac_ctx[EJ_X_CODE_LSB+:EJ_CODE_W] != code[EJ_CODE_W-1:0]) begin
      fail($sformatf("%s: code changed", name));
    end
    if (run) begin
      checks++;
      if (int'(jac_ctx[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W]) != ref_sweeps ||
          jac_ctx[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] != ref_cap)
        fail($sformatf(
             "%s: sweeps %0d cap %0d expected %0d %0d",
             name,
             jac_ctx[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W],
             jac_ctx[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP],
             ref_sweeps,
             ref_cap
             ));
      if (snap_count != snaps_a.size())
        fail($sformatf("%s: %0d steps seen, %0d expected", name, snap_count, snaps_a.size()));
      for (int i = 0; i < m; i++) begin
        for (int j = 0; j < m; j++) begin
          checks++;
          if (store_a(i, j) != ref_model.a[i][j])
            fail($sformatf(
                 "%s: final A(%0d,%0d) %0d expected %0d",
                 name,
                 i,
                 j,
                 store_a(
                     i, j
                 ),
                 ref_model.a[i][j]
                 ));
          if (store_v(i, j) != ref_model.v[i][j])
            fail($sformatf(
                 "%s: final V(%0d,%0d) %0d expected %0d",
                 name,
                 i,
                 j,
                 store_v(
                     i, j
                 ),
                 ref_model.v[i][j]
                 ));
        end
      end
      // orthogonality of V
      worst_orth = 0.0;
      for (int i = 0; i < m; i++) begin
        for (int j = 0; j < m; j++) begin
          orth = 0.0;
          for (int k = 0; k < m; k++)
          orth += real'(store_v(k, i)) * real'(store_v(k, j)) / (1048576.0 * 1048576.0);
          if (i == j) orth -= 1.0;
          if (orth < 0) orth = -orth;
          if (orth > worst_orth) worst_orth = orth;
        end
      end
      checks++;
      if (worst_orth > 1.0 / 16384.0)
        fail($sformatf("%s: max|V'V - I| = %g above 2^-14", name, worst_orth));
      $display("%s: M=%0d e=%0d sweeps=%0d cap=%0d max|V'V-I|=2^%.2f worst drift/bound %.3f", name,
               m, e, ref_sweeps, ref_cap, $ln(worst_orth + 1e-30) / $ln(2.0),
               ref_model.worst_drift_ratio);
    end
    for (int r = 0; r < M_MAX; r++) begin
      checks++;
      if (run && (longint'(signed'(jac_eig[r*EJ_A_W+:EJ_A_W])) != ref_eig[r] ||
                  int'(jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W]) != ref_idx[r]))
        fail($sformatf(
             "%s: eig %0d = %0d idx %0d expected %0d idx %0d",
             name,
             r,
             signed'(jac_eig[r*EJ_A_W+:EJ_A_W]),
             jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W],
             ref_eig[r],
             ref_idx[r]
             ));
      if (!run && (jac_eig[r*EJ_A_W+:EJ_A_W] != 0 || jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W] != 0))
        fail($sformatf("%s: eigenvalue output not cleared", name));
    end

    // the reference model of the whole phase
    if (run && model_ready && !never_converge) begin
      for (int i = 0; i < 256; i++) dpi_a_in[i] = int'(a_in[i/16][i%16]);
      ej_dpi_jac_run(m, e, int'(trace), dpi_a_in, dpi_a, dpi_v, dpi_eig, dpi_idx, dpi_sweeps,
                     dpi_flags);
      checks++;
      if (dpi_sweeps != int'(jac_ctx[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W]) ||
          dpi_flags[0] != jac_ctx[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP])
        fail($sformatf("%s: model sweeps %0d flags %0d", name, dpi_sweeps, dpi_flags));
      for (int i = 0; i < m; i++) begin
        for (int j = 0; j < m; j++) begin
          checks++;
          if (store_a(i, j) != dpi_a[16*i+j] || store_v(i, j) != dpi_v[16*i+j])
            fail($sformatf("%s: model A or V differs at (%0d,%0d)", name, i, j));
        end
      end
      for (int r = 0; r < m; r++) begin
        checks++;
        if (longint'(signed'(jac_eig[r*EJ_A_W+:EJ_A_W])) != dpi_eig[r] ||
            int'(jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W]) != dpi_idx[r])
          fail($sformatf("%s: model eigenvalue %0d differs", name, r));
      end
    end
  endtask

  bit trace_on;

  always @(negedge clk) begin
    if (trace_on && jac_own) begin
      if (jac_rot_valid)
        $display(
            "%0t rot req tag %h a0 %h a1 %h b0 %h b1 %h",
            $time,
            jac_rot_tag,
            jac_rot_a0,
            jac_rot_a1,
            jac_rot_b0,
            jac_rot_b1
        );
      if (rot_valid) $display("%0t rot res tag %h r0 %h r1 %h", $time, rot_tag, rot_r0, rot_r1);
      if (jac_ms_a_rd_en) $display("%0t a rd %0d.%0d", $time, jac_ms_a_rd_line, jac_ms_a_rd_half);
      if (jac_ms_a_wr_en)
        $display(
            "%0t a wr %0d.%0d %h %h",
            $time,
            jac_ms_a_wr_line,
            jac_ms_a_wr_half,
            jac_ms_a_wr_mask,
            jac_ms_a_wr_data
        );
      if (jac_ms_v_wr_en)
        $display(
            "%0t v wr %0d.%0d %h %h",
            $time,
            jac_ms_v_wr_line,
            jac_ms_v_wr_half,
            jac_ms_v_wr_mask,
            jac_ms_v_wr_data
        );
      if (jac_cor_valid)
        $display(
            "%0t cor req op %0d tag %h x %h y %h z %h",
            $time,
            jac_cor_op,
            jac_cor_tag,
            jac_cor_x,
            jac_cor_y,
            jac_cor_z
        );
      if (cor_valid)
        $display("%0t cor res tag %h x %h y %h z %h", $time, cor_tag, cor_x, cor_y, cor_z);
    end
  end

  // store on its own: rows and columns, written and read both ways, with masks
  task automatic store_test();
    logic [EJ_A_W-1:0] ref_a[16][16];
    logic [EJ_V_W-1:0] ref_v[16][16];
    logic [EJ_A_W-1:0] got_a;
    logic [EJ_V_W-1:0] got_v;
    int i;
    int j;
    if (only != "" && only != "store") return;
    jobs++;
    for (int pass = 0; pass < 4; pass++) begin
      // writes: rows on even passes, A columns on odd ones, random masks after the first two
      for (int line = 0; line < 16; line++) begin
        for (int h = 0; h < 2; h++) begin
          @(negedge clk);
          ld_col = pass[0];
          ld_mask = (pass < 2) ? '1 : EJ_BANKS'($urandom());
          ld_a_wr_en = 1'b1;
          ld_v_wr_en = !pass[0];
          ld_a_wr_line = line[EJ_IDX_W-1:0];
          ld_v_wr_line = line[EJ_IDX_W-1:0];
          ld_a_wr_half = h[0];
          ld_v_wr_half = h[0];
          for (int t = 0; t < 8; t++) begin
            ld_a_wr_data[t*EJ_A_W+:EJ_A_W] = EJ_A_W'($urandom());
            ld_v_wr_data[t*EJ_V_W+:EJ_V_W] = EJ_V_W'($urandom());
            i = pass[0] ? 8 * h + t : line;
            j = pass[0] ? line : 8 * h + t;
            if (ld_mask[t]) begin
              ref_a[i][j] = ld_a_wr_data[t*EJ_A_W+:EJ_A_W];
              if (!pass[0]) ref_v[i][j] = ld_v_wr_data[t*EJ_V_W+:EJ_V_W];
            end
          end
        end
      end
      @(negedge clk);
      ld_a_wr_en = 1'b0;
      ld_v_wr_en = 1'b0;
      ld_mask = '1;
      // reads the other way round, one cycle of latency
      for (int line = 0; line < 16; line++) begin
        for (int h = 0; h < 2; h++) begin
          ld_col = !pass[0];
          ld_rd_en = 1'b1;
          ld_rd_line = line[EJ_IDX_W-1:0];
          ld_rd_half = h[0];
          @(negedge clk);
          ld_rd_en = 1'b0;
          for (int t = 0; t < 8; t++) begin
            i = !pass[0] ? 8 * h + t : line;
            j = !pass[0] ? line : 8 * h + t;
            got_a = ms_a_rd_data[t*EJ_A_W+:EJ_A_W];
            got_v = ms_v_rd_data[t*EJ_V_W+:EJ_V_W];
            checks++;
            if (got_a !== ref_a[i][j] || got_v !== ref_v[i][j])
              fail($sformatf(
                   "store: pass %0d element (%0d,%0d) read %h %h expected %h %h",
                   pass,
                   i,
                   j,
                   got_a,
                   got_v,
                   ref_a[i][j],
                   ref_v[i][j]
                   ));
          end
        end
      end
      ld_col = 1'b0;
    end
  endtask

  // reset while the unit owns a job; it must let go of everything at once
  task automatic reset_mid_job(input mat_t a_in, input int m);
    logic [EJ_CTX_W-1:0] ctx;
    if (only != "" && only != "reset_mid_job") return;
    jobs++;
    load(a_in, m);
    ctx = '0;
    ctx[EJ_X_M_LSB+:EJ_M_W] = m[EJ_M_W-1:0];
    ctx[EJ_X_TRACE_LSB+:EJ_X_TRACE_W] = 28'd3000000;
    @(negedge clk);
    cov_ctx = ctx;
    cov_ctx_valid = 1'b1;
    do @(posedge clk); while (!jac_ctx_ready);
    @(negedge clk);
    cov_ctx_valid = 1'b0;
    repeat (150 + $urandom_range(0, 200)) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    checks++;
    if (jac_own || jac_rot_valid || jac_cor_valid || jac_ms_a_wr_en || jac_ms_v_wr_en ||
        jac_ctx_valid)
      fail("reset_mid_job: outputs not idle in reset");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    checks++;
    if (!jac_ctx_ready || jac_own) fail("reset_mid_job: not ready after reset");
    // the lanes and the cordic drain what was in flight before the next job
    repeat (30) @(negedge clk);
  endtask

  // mdl side takes the context after a random wait
  always @(posedge clk) begin
    mdl_ctx_ready <= jac_ctx_valid && !mdl_ctx_ready && ($urandom_range(0, 2) == 0);
  end

  bit model_ready;
  string only;

  initial begin
    mat_t a;
    int   seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_ready = $test$plusargs("model");
    if (!$value$plusargs("only=%s", only)) only = "";
    trace_on = $test$plusargs("trace");
    cov_ctx_valid = 1'b0;
    cov_ctx = '0;
    jobq_abort = 1'b0;
    reg_thresh = '0;
    rot_sat_clear = 1'b0;
    mdl_ctx_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    store_test();

    // every size, random
    for (int m = 4; m <= 16; m++) begin
      a = random_psd(m, m);
      run_job($sformatf("random_m%0d", m), a, m, 12);
    end

    // full size, several matrices
    for (int k = 0; k < 3; k++) begin
      a = random_psd(M_MAX, M_MAX);
      run_job($sformatf("random%0d_%0d", M_MAX, k), a, M_MAX, 14);
    end

    // a skipped pair among rotating ones: pair {1, 6} of step 0 at M = 8
    a = random_psd(8, 8);
    a[1][6] = 0;
    a[6][1] = 0;
    run_job("skip_pair", a, 8, 12);

    // equal pivots: pair {0, 7} of step 0 at M = 8
    a = random_psd(8, 8);
    a[7][7] = a[0][0];
    run_job("equal_pivots", a, 8, 12);

    // two equal eigenvalues on a diagonal matrix, ties to the lower index
    for (int i = 0; i < 16; i++) for (int j = 0; j < 16; j++) a[i][j] = 0;
    for (int i = 0; i < 10; i++) a[i][i] = 100000 + 10000 * (i % 4);
    a[2][2] = 300000;
    a[7][7] = 300000;
    run_job("equal_eigenvalues", a, 10, 12);

    // an all-zero matrix, with and without the flag
    for (int i = 0; i < 16; i++) for (int j = 0; j < 16; j++) a[i][j] = 0;
    run_job("zero_signal", a, 12, 12, 1'b1);
    run_job("zero_matrix", a, 12, 12);

    // the strictest threshold, met only by an exactly diagonal A
    a = random_psd(M_MAX, M_MAX);
    run_job("strict", a, M_MAX, 31);
    a = random_psd(7, 3);
    run_job("strict_rank3", a, 7, 31);
    for (int i = 0; i < 16; i++)
    for (int j = 0; j < 16; j++) a[i][j] = (i == j) ? 262144 : longint'((i + j) % 3) - 1;
    run_job("strict_flat", a, M_MAX, 31);
    for (int i = 0; i < 16; i++)
    for (int j = 0; j < 16; j++)
    a[i][j] = (i == j) ? 262144 + 3 * (i % 2) : longint'((i * j) % 5) - 2;
    run_job("strict_flat2", a, 13, 31);
    // the cap itself, with the convergence decision held off
    a = random_psd(11, 11);
    run_job("sweep_cap_forced", a, 11, 12, 1'b0, 0, -1, 1'b1);
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < 16; i++)
      for (int j = i; j < 16; j++) begin
        a[i][j] = longint'($urandom_range(0, 16777214)) - 8388607;
        a[j][i] = a[i][j];
      end
      run_job($sformatf("saturating_%0d", k), a, M_MAX - k, 31);
    end
    for (int r = 1; r <= 3; r++) begin
      a = random_psd(M_MAX, r);
      run_job($sformatf("rank%0d_e14", r), a, M_MAX, 14);
      run_job($sformatf("rank%0d_e31", r), a, M_MAX, 31);
    end

    // pass-through and abort
    a = random_psd(6, 6);
    run_job("malformed", a, 6, 12, 1'b0, EJ_CODE_MALFORMED);
    a = random_psd(9, 9);
    run_job("abort", a, 9, 12, 1'b0, 0, 3);
    run_job("abort_on_arrival", a, 9, 12, 1'b0, 0, -2);

    // reset in the middle of a job, then a job from the state reset leaves
    reset_mid_job(a, M_MAX < 9 ? M_MAX : 9);
    a = random_psd(13, 13);
    run_job("after_reset", a, 13, 12);

    if (step_cycles.size() > 0) begin
      int total;
      int worst;
      total = 0;
      worst = 0;
      foreach (step_cycles[i]) begin
        total += step_cycles[i];
        if (step_cycles[i] > worst) worst = step_cycles[i];
      end
      $display("M=%0d: %0d steps, mean %0.1f cycles per step, worst %0d", M_MAX,
               step_cycles.size(), real'(total) / step_cycles.size(), worst);
    end
    if (sweep_cycles.size() > 0) begin
      int total;
      total = 0;
      foreach (sweep_cycles[i]) total += sweep_cycles[i];
      $display("M=%0d: %0d sweeps, mean %0.1f cycles per sweep", M_MAX, sweep_cycles.size(),
               real'(total) / sweep_cycles.size());
    end
    if (jobs_above != 0) $display("%0d jobs above M = %0d not run", jobs_above, M_MAX);
    $display("%s: %0d jobs, %0d checks, %0d failures%s", fails == 0 ? "PASS" : "FAIL", jobs,
             checks, fails, model_ready ? "" : " (reference model comparison not run)");
    foreach (fail_log[i]) $display("  %s", fail_log[i]);
    if (fails != 0) $fatal(1, "test-jac failed");
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "timeout");
  end

endmodule
