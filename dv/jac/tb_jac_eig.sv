module tb_jac_eig;

  `include "ej_defs.vh"
  `include "ej_layout.vh"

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

  localparam real EIG_TARGET = 1.0 / 8192.0;
  localparam real ORTH_TARGET = 1.0 / 16384.0;
  localparam real V_ONE = 1048576.0;
  localparam int JOB_CYCLES = 60000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // chain side
  logic cov_ctx_valid = 1'b0;
  logic jac_ctx_ready;
  logic [EJ_CTX_W-1:0] cov_ctx = '0;
  logic jac_ctx_valid;
  logic mdl_ctx_ready = 1'b0;
  logic [EJ_CTX_W-1:0] jac_ctx;
  logic jac_own;
  logic [EJ_THRESH_W-1:0] reg_thresh = '0;
  logic [EJ_M_MAX*EJ_A_W-1:0] jac_eig;
  logic [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx;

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

  // matrix store requests of the unit
  logic jac_ms_a_rd_en;
  logic jac_ms_a_rd_col;
  assign jac_ms_a_rd_col = 1'b0;
  logic [EJ_IDX_W-1:0] jac_ms_a_rd_line;
  logic jac_ms_a_rd_half;
  logic jac_ms_a_wr_en;
  logic jac_ms_a_wr_col;
  assign jac_ms_a_wr_col = 1'b0;
  logic [EJ_IDX_W-1:0] jac_ms_a_wr_line;
  logic jac_ms_a_wr_half;
  logic [EJ_BANKS-1:0] jac_ms_a_wr_mask;
  logic [EJ_BANKS*EJ_A_W-1:0] jac_ms_a_wr_data;
  logic jac_ms_v_rd_en;
  logic jac_ms_v_rd_col;
  assign jac_ms_v_rd_col = 1'b0;
  logic [EJ_IDX_W-1:0] jac_ms_v_rd_line;
  logic jac_ms_v_rd_half;
  logic jac_ms_v_wr_en;
  logic jac_ms_v_wr_col;
  assign jac_ms_v_wr_col = 1'b0;
  logic [EJ_IDX_W-1:0] jac_ms_v_wr_line;
  logic jac_ms_v_wr_half;
  logic [EJ_BANKS-1:0] jac_ms_v_wr_mask;
  logic [EJ_BANKS*EJ_V_W-1:0] jac_ms_v_wr_data;
  logic [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data;
  logic [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data;
  logic [EJ_BANKS-1:0] jac_ms_a_rd_keep;
  logic jac_ms_a_rd_off;
  logic [EJ_BANKS-1:0] jac_ms_v_rd_keep;
  logic ms_perr_valid;

  // matrix store requests of the testbench, whole rows of A and V together
  logic tb_rd_en = 1'b0;
  logic [EJ_IDX_W-1:0] tb_rd_line = '0;
  logic tb_rd_half = 1'b0;
  logic tb_wr_en = 1'b0;
  logic [EJ_IDX_W-1:0] tb_wr_line = '0;
  logic tb_wr_half = 1'b0;
  logic [EJ_BANKS*EJ_A_W-1:0] tb_a_wr_data = '0;
  logic [EJ_BANKS*EJ_V_W-1:0] tb_v_wr_data = '0;

  ej_jac u_jac (
      .clk               (clk),
      .rst_n             (rst_n),
      .cov_ctx_valid_i   (cov_ctx_valid),
      .jac_ctx_ready_o   (jac_ctx_ready),
      .cov_ctx_i         (cov_ctx),
      .jac_ctx_valid_o   (jac_ctx_valid),
      .mdl_ctx_ready_i   (mdl_ctx_ready),
      .esp_jac_valid_i(1'b0),
      .esp_jac_ctx_i('0),
      .jac_esp_valid_o(),
      .esp_jac_ready_i(1'b0),
      .jac_ctx_o         (jac_ctx),
      .jac_own_o         (jac_own),
      .jobq_abort_i      (1'b0),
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
      .jac_ms_v_wr_data_o(jac_ms_v_wr_data),
      .jac_ms_a_rd_keep_o(jac_ms_a_rd_keep),
      .jac_ms_a_rd_off_o (jac_ms_a_rd_off),
      .jac_ms_v_rd_keep_o(jac_ms_v_rd_keep),
      .ms_perr_valid_i   (ms_perr_valid)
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
      .rot_sat_clear_i(1'b0),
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

  // the unit drives the store while it owns the job, the testbench otherwise
  ej_mstore u_ms (
      .clk             (clk),
      .rst_n           (rst_n),
      .ms_a_rd_en_i    (jac_own ? jac_ms_a_rd_en : tb_rd_en),
      .ms_a_rd_col_i   (jac_own ? jac_ms_a_rd_col : 1'b0),
      .ms_a_rd_line_i  (jac_own ? jac_ms_a_rd_line : tb_rd_line),
      .ms_a_rd_half_i  (jac_own ? jac_ms_a_rd_half : tb_rd_half),
      .ms_a_rd_data_o  (ms_a_rd_data),
      .ms_a_wr_en_i    (jac_own ? jac_ms_a_wr_en : tb_wr_en),
      .ms_a_wr_col_i   (jac_own ? jac_ms_a_wr_col : 1'b0),
      .ms_a_wr_line_i  (jac_own ? jac_ms_a_wr_line : tb_wr_line),
      .ms_a_wr_half_i  (jac_own ? jac_ms_a_wr_half : tb_wr_half),
      .ms_a_wr_mask_i  (jac_own ? jac_ms_a_wr_mask : '1),
      .ms_a_wr_data_i  (jac_own ? jac_ms_a_wr_data : tb_a_wr_data),
      .ms_v_rd_en_i    (jac_own ? jac_ms_v_rd_en : tb_rd_en),
      .ms_v_rd_col_i   (jac_own ? jac_ms_v_rd_col : 1'b0),
      .ms_v_rd_line_i  (jac_own ? jac_ms_v_rd_line : tb_rd_line),
      .ms_v_rd_half_i  (jac_own ? jac_ms_v_rd_half : tb_rd_half),
      .ms_v_rd_data_o  (ms_v_rd_data),
      .ms_v_wr_en_i    (jac_own ? jac_ms_v_wr_en : tb_wr_en),
      .ms_v_wr_col_i   (jac_own ? jac_ms_v_wr_col : 1'b0),
      .ms_v_wr_line_i  (jac_own ? jac_ms_v_wr_line : tb_wr_line),
      .ms_v_wr_half_i  (jac_own ? jac_ms_v_wr_half : tb_wr_half),
      .ms_v_wr_mask_i  (jac_own ? jac_ms_v_wr_mask : '1),
      .ms_v_wr_data_i  (jac_own ? jac_ms_v_wr_data : tb_v_wr_data),
      .ms_a_rd_keep_i  (jac_own ? jac_ms_a_rd_keep : '1),
      .ms_a_rd_off_i   (jac_own & jac_ms_a_rd_off),
      .ms_v_rd_keep_i  (jac_own ? jac_ms_v_rd_keep : '1),
      .ms_v_rd_phase_i('0),
      .ms_a_wr_inject_i(1'b0),
      .ms_v_wr_inject_i(1'b0),
      .ms_perr_valid_o (ms_perr_valid),
      .ms_perr_field_o (),
      .ms_perr_bank_o  (),
      .ms_perr_word_o  (),
      .ms_perr_phase_o ()
  );

  // one half row of A and V at line, elements 8 half .. 8 half + 7
  task automatic store_write(input int line, input int half, input int a[8], input int v[8]);
    @(negedge clk);
    tb_wr_en   = 1'b1;
    tb_wr_line = line[EJ_IDX_W-1:0];
    tb_wr_half = half[0];
    for (int t = 0; t < 8; t++) begin
      tb_a_wr_data[t*EJ_A_W+:EJ_A_W] = a[t][EJ_A_W-1:0];
      tb_v_wr_data[t*EJ_V_W+:EJ_V_W] = v[t][EJ_V_W-1:0];
    end
    @(negedge clk);
    tb_wr_en = 1'b0;
  endtask

  // the macro holds read data for one cycle only, so it is taken at the next falling edge
  task automatic store_read(input int line, input int half, output int a[8], output int v[8]);
    @(negedge clk);
    tb_rd_en   = 1'b1;
    tb_rd_line = line[EJ_IDX_W-1:0];
    tb_rd_half = half[0];
    @(negedge clk);
    tb_rd_en = 1'b0;
    for (int t = 0; t < 8; t++) begin
      a[t] = int'(signed'(ms_a_rd_data[t*EJ_A_W+:EJ_A_W]));
      v[t] = int'(signed'(ms_v_rd_data[t*EJ_V_W+:EJ_V_W]));
    end
  endtask

  // results
  int fails = 0;
  int checks = 0;
  string fail_log[$];
  real eig_errors[$];
  real orth_errors[$];
  int capped = 0;
  longint total_cycles = 0;

  task automatic fail(string what);
    fails++;
    if (fail_log.size() < 40) fail_log.push_back(what);
    $display("FAIL: %s", what);
  endtask

  function automatic real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  function automatic real log2(real x);
    return $ln(x > 1.0e-30 ? x : 1.0e-30) / $ln(2.0);
  endfunction

  function automatic real largest(real values[$]);
    real top = 0.0;
    foreach (values[i]) if (values[i] > top) top = values[i];
    return top;
  endfunction

  function automatic real median(real values[$]);
    real sorted[$];
    int  n;
    sorted = values;
    sorted.sort();
    n = sorted.size();
    if (n == 0) return 0.0;
    return (n % 2 == 1) ? sorted[n/2] : (sorted[n/2-1] + sorted[n/2]) / 2.0;
  endfunction

  // one job: load, run, read back, compare
  task automatic run_job(input int number, input int m, input int thresh, input int trace,
                         input int a_in[256], input real w_float[16]);
    int a_row[8];
    int v_row[8];
    int a_out[16][16];
    int v_out[16][16];
    int model_a[256];
    int model_v[256];
    int model_eig[16];
    int model_idx[16];
    int model_sweeps;
    int model_flags;
    real diag[$];
    real lam_max;
    real eig_err;
    real orth_err;
    real dot;
    logic [EJ_CTX_W-1:0] ctx;
    logic [EJ_CTX_W-1:0] ctx_out;
    int cycles;
    int sweeps;
    bit cap;
    string name;

    name = $sformatf("job %0d (M=%0d)", number, m);

    // A as the covariance phase leaves it, V the identity, elements past M random
    for (int i = 0; i < EJ_M_MAX; i++) begin
      for (int h = 0; h < 2; h++) begin
        for (int t = 0; t < 8; t++) begin
          int j = 8 * h + t;
          if (i < m && j < m) begin
            a_row[t] = a_in[16*i+j];
            v_row[t] = (i == j) ? (1 << 20) - 1 : 0;
          end else begin
            a_row[t] = int'($urandom());
            v_row[t] = int'($urandom());
          end
        end
        store_write(i, h, a_row, v_row);
      end
    end

    // hand the job over
    ctx = '0;
    ctx[EJ_X_TAG_LSB+:32] = number;
    ctx[EJ_X_M_LSB+:EJ_M_W] = m[EJ_M_W-1:0];
    ctx[EJ_X_TRACE_LSB+:EJ_X_TRACE_W] = trace[EJ_X_TRACE_W-1:0];
    @(negedge clk);
    reg_thresh = thresh[EJ_THRESH_W-1:0];
    cov_ctx = ctx;
    cov_ctx_valid = 1'b1;
    do @(posedge clk); while (!jac_ctx_ready);
    @(negedge clk);
    cov_ctx_valid = 1'b0;
    cov_ctx = '0;

    // wait for the result and take it
    cycles = 0;
    while (!jac_ctx_valid) begin
      @(negedge clk);
      cycles++;
      if (cycles > JOB_CYCLES) begin
        fail($sformatf("%s: no result after %0d cycles", name, JOB_CYCLES));
        $fatal(1, "test-jac-accuracy hangs");
      end
    end
    total_cycles += longint'(cycles);
    ctx_out = jac_ctx;
    mdl_ctx_ready = 1'b1;
    @(negedge clk);
    mdl_ctx_ready = 1'b0;
    while (jac_own) @(negedge clk);
    sweeps = int'(ctx_out[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W]);
    cap = ctx_out[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP];
    if (cap) capped++;

    // store contents through the read ports
    for (int i = 0; i < m; i++) begin
      for (int h = 0; h < (m + 7) / 8; h++) begin
        store_read(i, h, a_row, v_row);
        for (int t = 0; t < 8; t++) begin
          if (8 * h + t < m) begin
            a_out[i][8*h+t] = a_row[t];
            v_out[i][8*h+t] = v_row[t];
          end
        end
      end
    end

    // bit for bit against the model
    ej_dpi_jac_run(m, thresh, trace, a_in, model_a, model_v, model_eig, model_idx, model_sweeps,
                   model_flags);
    checks++;
    if (sweeps != model_sweeps || cap != model_flags[0])
      fail($sformatf(
           "%s: sweeps %0d cap %0d, model %0d %0d", name, sweeps, cap, model_sweeps, model_flags[0]
           ));
    for (int i = 0; i < m; i++) begin
      checks++;
      if (a_out[i][i] != model_a[16*i+i])
        fail($sformatf("%s: A(%0d,%0d) %0d, model %0d", name, i, i, a_out[i][i], model_a[16*i+i]));
      for (int j = 0; j < m; j++) begin
        checks++;
        if (v_out[i][j] != model_v[16*i+j])
          fail($sformatf("%s: V(%0d,%0d) %0d, model %0d", name, i, j, v_out[i][j], model_v[16*i+j]
               ));
      end
    end
    for (int r = 0; r < EJ_M_MAX; r++) begin
      checks++;
      if (int'(signed'(jac_eig[r*EJ_A_W+:EJ_A_W])) != (r < m ? model_eig[r] : 0) ||
          int'(jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W]) != (r < m ? model_idx[r] : 0))
        fail($sformatf(
             "%s: sorted entry %0d is %0d at %0d, model %0d at %0d",
             name,
             r,
             int'(signed'(jac_eig[r*EJ_A_W+:EJ_A_W])),
             jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W],
             model_eig[r],
             model_idx[r]
             ));
    end

    // against numpy.linalg.eigh of the same matrix
    for (int i = 0; i < m; i++) diag.push_back(real'(a_out[i][i]));
    diag.rsort();
    lam_max = 0.0;
    for (int i = 0; i < m; i++)
      if (magnitude(w_float[i]) > lam_max) lam_max = magnitude(w_float[i]);
    eig_err = 0.0;
    for (int i = 0; i < m; i++)
      if (magnitude(diag[i] - w_float[i]) > eig_err) eig_err = magnitude(diag[i] - w_float[i]);
    checks++;
    if (lam_max == 0.0) begin
      fail($sformatf("%s: zero matrix in the accuracy set", name));
      return;
    end
    eig_err  = eig_err / lam_max;
    orth_err = 0.0;
    for (int i = 0; i < m; i++) begin
      for (int j = 0; j < m; j++) begin
        dot = 0.0;
        for (int k = 0; k < m; k++) dot += real'(v_out[k][i]) * real'(v_out[k][j]);
        dot = magnitude(dot / (V_ONE * V_ONE) - (i == j ? 1.0 : 0.0));
        if (dot > orth_err) orth_err = dot;
      end
    end
    eig_errors.push_back(eig_err);
    orth_errors.push_back(orth_err);
    checks += 2;
    if (eig_err > EIG_TARGET)
      fail($sformatf("%s: eigenvalue error 2^%.2f of lambda_max above 2^-13", name, log2(eig_err)));
    if (orth_err > ORTH_TARGET)
      fail($sformatf("%s: max|V'V - I| 2^%.2f above 2^-14", name, log2(orth_err)));
  endtask

  initial begin
    string cases;
    int fd;
    int jobs;
    int m;
    real worst_eig;
    real worst_orth;
    int thresh;
    int trace;
    int a_in[256];
    real w_float[16];

    if (!$value$plusargs("cases=%s", cases)) cases = "cases.txt";
    void'($urandom(1));
    fd = $fopen(cases, "r");
    if (fd == 0) $fatal(1, "cannot open %s", cases);
    if ($fscanf(fd, "%d", jobs) != 1 || jobs <= 0) $fatal(1, "no jobs in %s", cases);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int n = 0; n < jobs; n++) begin
      if ($fscanf(fd, "%d %d %d", m, thresh, trace) != 3) $fatal(1, "job %0d unreadable", n);
      foreach (a_in[i]) a_in[i] = 0;
      foreach (w_float[i]) w_float[i] = 0.0;
      for (int i = 0; i < m * m; i++) begin
        if ($fscanf(fd, "%d", a_in[16*(i/m)+i%m]) != 1) $fatal(1, "job %0d unreadable", n);
      end
      for (int i = 0; i < m; i++) begin
        if ($fscanf(fd, "%f", w_float[i]) != 1) $fatal(1, "job %0d unreadable", n);
      end
      run_job(n, m, thresh, trace, a_in, w_float);
      if (fails > 30) $fatal(1, "too many failures");
    end
    $fclose(fd);

    worst_eig  = largest(eig_errors);
    worst_orth = largest(orth_errors);
    $display("accuracy of the RTL over %0d jobs, %0d at the sweep cap, %0d cycles", jobs, capped,
             total_cycles);
    $display("  eigenvalue error  worst 2^%.2f, median 2^%.2f, target 2^-13 of lambda_max", log2(
             worst_eig), log2(median(eig_errors)));
    $display("  max|V^T V - I|    worst 2^%.2f, median 2^%.2f, target 2^-14", log2(worst_orth),
             log2(median(orth_errors)));
    $display("%s tb_jac_eig: %0d jobs, %0d checks, %0d failures", fails == 0 ? "PASS" : "FAIL",
             jobs, checks, fails);
    foreach (fail_log[i]) $display("  %s", fail_log[i]);
    if (fails != 0) $fatal(1, "test-jac-accuracy failed");
    $finish;
  end

endmodule
