module tb_esp;

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  import "DPI-C" function void ej_dpi_esp_tls(
    input int m,
    input int k,
    input int eigidx[4],
    input int v[256],
    output int ag[64],
    output int trace,
    output int angle1,
    output int sat
  );

  import "DPI-C" function void ej_dpi_esp_pen(
    input int k,
    input int idx2[16],
    input int v2[256],
    output int h[16],
    output int q,
    output int d,
    output int m_sel,
    output int sat
  );

  import "DPI-C" function void ej_dpi_esp_qr(
    input int k,
    input int h[16],
    output int nu[4],
    output int count,
    output int steps,
    output int cap,
    output int fewer,
    output int sat
  );

  import "DPI-C" function void ej_dpi_esp_ang(
    input int k,
    input int m_sel,
    input int q,
    input int d,
    input int nu[4],
    input int count,
    output int angle[4],
    output int nang
  );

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

  localparam int THRESH = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // chain side
  logic mdl_ctx_valid;
  logic esp_ctx_ready;
  logic [EJ_CTX_W-1:0] mdl_ctx;
  logic esp_ctx_valid;
  logic spec_ctx_ready;
  logic [EJ_CTX_W-1:0] esp_ctx;
  logic esp_jac_valid;
  logic jac_ctx_ready;
  logic [EJ_CTX_W-1:0] esp_jac_ctx;
  logic jac_esp_valid;
  logic esp_jac_ready;
  logic [EJ_CTX_W-1:0] jac_ctx;
  logic [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx;
  logic esp_own;
  logic jobq_abort;

  // unit requests
  logic esp_rot_valid;
  logic [EJ_ROT_OP_W-1:0] esp_rot_op;
  logic [EJ_ROT_TAG_W-1:0] esp_rot_tag;
  logic [EJ_ROT_SHIFT_W-1:0] esp_rot_shift;
  logic esp_rot_vsat;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a0;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] esp_rot_a1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b0;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b2;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b3;
  logic esp_cor_valid;
  logic [EJ_COR_OP_W-1:0] esp_cor_op;
  logic [EJ_COR_TAG_W-1:0] esp_cor_tag;
  logic esp_cor_gain;
  logic [EJ_COR_W-1:0] esp_cor_x;
  logic [EJ_COR_W-1:0] esp_cor_y;
  logic [EJ_ANG_W-1:0] esp_cor_z;
  logic esp_v_rd_en;
  logic [EJ_IDX_W-1:0] esp_v_rd_line;
  logic esp_v_rd_half;
  logic [EJ_BANKS-1:0] esp_v_rd_keep;
  logic [EJ_MS_PHASE_W-1:0] esp_rd_phase;
  logic esp_a_wr_en;
  logic esp_a_wr_col;
  logic [EJ_IDX_W-1:0] esp_a_wr_line;
  logic esp_a_wr_half;
  logic [EJ_BANKS-1:0] esp_a_wr_mask;
  logic [EJ_BANKS*EJ_A_W-1:0] esp_a_wr_data;
  logic esp_v_wr_en;
  logic [EJ_IDX_W-1:0] esp_v_wr_line;
  logic esp_v_wr_half;
  logic [EJ_BANKS-1:0] esp_v_wr_mask;
  logic [EJ_BANKS*EJ_V_W-1:0] esp_v_wr_data;

  // shared resources
  logic rot_valid;
  logic [EJ_ROT_TAG_W-1:0] rot_tag;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r0;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r1;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc0;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc1;
  logic [EJ_SAT_W-1:0] rot_sat_count;
  logic rot_sat_clear;
  logic cor_valid;
  logic [EJ_COR_TAG_W-1:0] cor_tag;
  logic [EJ_COR_W-1:0] cor_x;
  logic [EJ_COR_W-1:0] cor_y;
  logic [EJ_ANG_W-1:0] cor_z;
  logic [EJ_COR_SHIFT_W-1:0] cor_shift;
  logic [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data;
  logic [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data;
  logic ms_perr_valid;
  logic ms_perr_field;
  logic [2:0] ms_perr_bank;
  logic [EJ_BANK_ADDR_W-1:0] ms_perr_word;
  logic [EJ_MS_PHASE_W-1:0] ms_perr_phase;

  // testbench writes of the store
  logic ld_a_wr_en;
  logic ld_v_wr_en;
  logic [EJ_IDX_W-1:0] ld_line;
  logic ld_half;
  logic [EJ_BANKS*EJ_A_W-1:0] ld_a_data;
  logic [EJ_BANKS*EJ_V_W-1:0] ld_v_data;

  ej_esp u_esp (
      .clk               (clk),
      .rst_n             (rst_n),
      .mdl_ctx_valid_i   (mdl_ctx_valid),
      .esp_ctx_ready_o   (esp_ctx_ready),
      .mdl_ctx_i         (mdl_ctx),
      .esp_ctx_valid_o   (esp_ctx_valid),
      .spec_ctx_ready_i  (spec_ctx_ready),
      .esp_ctx_o         (esp_ctx),
      .esp_jac_valid_o   (esp_jac_valid),
      .jac_ctx_ready_i   (jac_ctx_ready),
      .esp_jac_ctx_o     (esp_jac_ctx),
      .jac_esp_valid_i   (jac_esp_valid),
      .esp_jac_ready_o   (esp_jac_ready),
      .jac_ctx_i         (jac_ctx),
      .jac_eig_idx_i     (jac_eig_idx),
      .esp_own_o         (esp_own),
      .jobq_abort_i      (jobq_abort),
      .ms_perr_valid_i   (ms_perr_valid),
      .esp_rot_valid_o   (esp_rot_valid),
      .esp_rot_op_o      (esp_rot_op),
      .esp_rot_tag_o     (esp_rot_tag),
      .esp_rot_shift_o   (esp_rot_shift),
      .esp_rot_vsat_o    (esp_rot_vsat),
      .esp_rot_a0_o      (esp_rot_a0),
      .esp_rot_a1_o      (esp_rot_a1),
      .esp_rot_b0_o      (esp_rot_b0),
      .esp_rot_b1_o      (esp_rot_b1),
      .esp_rot_b2_o      (esp_rot_b2),
      .esp_rot_b3_o      (esp_rot_b3),
      .rot_valid_i       (rot_valid),
      .rot_tag_i         (rot_tag),
      .rot_r0_i          (rot_r0),
      .rot_r1_i          (rot_r1),
      .rot_acc0_i        (rot_acc0),
      .rot_acc1_i        (rot_acc1),
      .esp_cor_valid_o   (esp_cor_valid),
      .esp_cor_op_o      (esp_cor_op),
      .esp_cor_tag_o     (esp_cor_tag),
      .esp_cor_gain_o    (esp_cor_gain),
      .esp_cor_x_o       (esp_cor_x),
      .esp_cor_y_o       (esp_cor_y),
      .esp_cor_z_o       (esp_cor_z),
      .cor_valid_i       (cor_valid),
      .cor_tag_i         (cor_tag),
      .cor_x_i           (cor_x),
      .cor_y_i           (cor_y),
      .cor_z_i           (cor_z),
      .esp_ms_v_rd_en_o  (esp_v_rd_en),
      .esp_ms_v_rd_line_o(esp_v_rd_line),
      .esp_ms_v_rd_half_o(esp_v_rd_half),
      .esp_ms_v_rd_keep_o(esp_v_rd_keep),
      .esp_ms_rd_phase_o (esp_rd_phase),
      .ms_v_rd_data_i    (ms_v_rd_data),
      .esp_ms_a_wr_en_o  (esp_a_wr_en),
      .esp_ms_a_wr_col_o (esp_a_wr_col),
      .esp_ms_a_wr_line_o(esp_a_wr_line),
      .esp_ms_a_wr_half_o(esp_a_wr_half),
      .esp_ms_a_wr_mask_o(esp_a_wr_mask),
      .esp_ms_a_wr_data_o(esp_a_wr_data),
      .esp_ms_v_wr_en_o  (esp_v_wr_en),
      .esp_ms_v_wr_line_o(esp_v_wr_line),
      .esp_ms_v_wr_half_o(esp_v_wr_half),
      .esp_ms_v_wr_mask_o(esp_v_wr_mask),
      .esp_ms_v_wr_data_o(esp_v_wr_data)
  );

  // owner gating as at the top level
  ej_rot u_rot (
      .clk            (clk),
      .rst_n          (rst_n),
      .rot_valid_i    (esp_own & esp_rot_valid),
      .rot_op_i       (esp_own ? esp_rot_op : '0),
      .rot_tag_i      (esp_own ? esp_rot_tag : '0),
      .rot_shift_i    (esp_own ? esp_rot_shift : '0),
      .rot_vsat_i     (esp_own & esp_rot_vsat),
      .rot_a0_i       (esp_own ? esp_rot_a0 : '0),
      .rot_a1_i       (esp_own ? esp_rot_a1 : '0),
      .rot_b0_i       (esp_own ? esp_rot_b0 : '0),
      .rot_b1_i       (esp_own ? esp_rot_b1 : '0),
      .rot_b2_i       (esp_own ? esp_rot_b2 : '0),
      .rot_b3_i       (esp_own ? esp_rot_b3 : '0),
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
      .cor_valid_i(esp_own & esp_cor_valid),
      .cor_op_i   (esp_own ? esp_cor_op : '0),
      .cor_tag_i  (esp_own ? esp_cor_tag : '0),
      .cor_gain_i (esp_own & esp_cor_gain),
      .cor_x_i    (esp_own ? esp_cor_x : '0),
      .cor_y_i    (esp_own ? esp_cor_y : '0),
      .cor_z_i    (esp_own ? esp_cor_z : '0),
      .cor_valid_o(cor_valid),
      .cor_tag_o  (cor_tag),
      .cor_x_o    (cor_x),
      .cor_y_o    (cor_y),
      .cor_z_o    (cor_z),
      .cor_shift_o(cor_shift)
  );

  ej_mstore u_ms (
      .clk             (clk),
      .rst_n           (rst_n),
      .ms_a_rd_en_i    (1'b0),
      .ms_a_rd_col_i   (1'b0),
      .ms_a_rd_line_i  ('0),
      .ms_a_rd_half_i  (1'b0),
      .ms_a_rd_data_o  (ms_a_rd_data),
      .ms_a_wr_en_i    (esp_own ? esp_a_wr_en : ld_a_wr_en),
      .ms_a_wr_col_i   (esp_own & esp_a_wr_col),
      .ms_a_wr_line_i  (esp_own ? esp_a_wr_line : ld_line),
      .ms_a_wr_half_i  (esp_own ? esp_a_wr_half : ld_half),
      .ms_a_wr_mask_i  (esp_own ? esp_a_wr_mask : {EJ_BANKS{1'b1}}),
      .ms_a_wr_data_i  (esp_own ? esp_a_wr_data : ld_a_data),
      .ms_v_rd_en_i    (esp_own & esp_v_rd_en),
      .ms_v_rd_col_i   (1'b0),
      .ms_v_rd_line_i  (esp_own ? esp_v_rd_line : '0),
      .ms_v_rd_half_i  (esp_own & esp_v_rd_half),
      .ms_v_rd_data_o  (ms_v_rd_data),
      .ms_v_wr_en_i    (esp_own ? esp_v_wr_en : ld_v_wr_en),
      .ms_v_wr_col_i   (1'b0),
      .ms_v_wr_line_i  (esp_own ? esp_v_wr_line : ld_line),
      .ms_v_wr_half_i  (esp_own ? esp_v_wr_half : ld_half),
      .ms_v_wr_mask_i  (esp_own ? esp_v_wr_mask : {EJ_BANKS{1'b1}}),
      .ms_v_wr_data_i  (esp_own ? esp_v_wr_data : ld_v_data),
      .ms_a_rd_keep_i  ('0),
      .ms_a_rd_off_i   (1'b0),
      .ms_v_rd_keep_i  (esp_own ? esp_v_rd_keep : '0),
      .ms_v_rd_phase_i (esp_own ? esp_rd_phase : '0),
      .ms_a_wr_inject_i(1'b0),
      .ms_v_wr_inject_i(1'b0),
      .ms_perr_valid_o (ms_perr_valid),
      .ms_perr_field_o (ms_perr_field),
      .ms_perr_bank_o  (ms_perr_bank),
      .ms_perr_word_o  (ms_perr_word),
      .ms_perr_phase_o (ms_perr_phase)
  );

  // bank images, element (i, j) in bank (i + j) mod 8 at 2 i + j / 8
  logic [EJ_A_W-1:0] a_bank[EJ_BANKS][EJ_BANK_DEPTH];
  logic [EJ_V_W-1:0] v_bank[EJ_BANKS][EJ_BANK_DEPTH];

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

  function automatic int store_a(int i, int j);
    return int'(signed'(a_bank[(i+j)%8][2*i+j/8]));
  endfunction

  function automatic int store_v(int i, int j);
    return int'(signed'(v_bank[(i+j)%8][2*i+j/8]));
  endfunction

  // results
  int fails = 0;
  int checks = 0;
  int jobs = 0;
  int cycles_total = 0;
  string fail_log[$];

  task automatic fail(string what);
    fails++;
    if (fail_log.size() < 40) fail_log.push_back(what);
    $display("FAIL: %s", what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // random orthonormal V in Q1.20 from Givens products
  typedef int vmat_t[256];

  function automatic vmat_t random_v(int m);
    real q[16][16];
    vmat_t v;
    for (int i = 0; i < 16; i++) for (int j = 0; j < 16; j++) q[i][j] = (i == j) ? 1.0 : 0.0;
    for (int n = 0; n < 6 * m; n++) begin
      int p = $urandom_range(0, m - 1);
      int r = $urandom_range(0, m - 1);
      real t = (real'($urandom_range(0, 1 << 20)) / real'(1 << 20)) * 6.283185307179586;
      real c = $cos(t);
      real s = $sin(t);
      if (p == r) continue;
      for (int i = 0; i < m; i++) begin
        real x = q[i][p];
        real y = q[i][r];
        q[i][p] = c * x - s * y;
        q[i][r] = s * x + c * y;
      end
    end
    for (int i = 0; i < 16; i++)
    for (int j = 0; j < 16; j++) begin
      longint code = (i < m && j < m) ? longint'($floor(q[i][j] * 1048576.0 + 0.5)) : 0;
      if (code > 1048575) code = 1048575;
      if (code < -1048576) code = -1048576;
      v[16*i+j] = int'(code);
    end
    return v;
  endfunction

  task automatic load_store(vmat_t v);
    @(negedge clk);
    for (int r = 0; r < 16; r++) begin
      for (int h = 0; h < 2; h++) begin
        ld_line = r[EJ_IDX_W-1:0];
        ld_half = h[0];
        ld_a_wr_en = 1'b1;
        ld_v_wr_en = 1'b1;
        for (int t = 0; t < 8; t++) begin
          ld_a_data[t*EJ_A_W+:EJ_A_W] = EJ_A_W'(32'h00abcd * (r + 1) + t + 8 * h);
          ld_v_data[t*EJ_V_W+:EJ_V_W] = EJ_V_W'(v[16*r+8*h+t]);
        end
        @(negedge clk);
      end
    end
    ld_a_wr_en = 1'b0;
    ld_v_wr_en = 1'b0;
  endtask

  function automatic void pick_idx(int m, int k, output int idx[4]);
    int used[16];
    for (int i = 0; i < 16; i++) used[i] = 0;
    for (int c = 0; c < 4; c++) begin
      idx[c] = 0;
      if (c < k) begin
        int x;
        do x = $urandom_range(0, m - 1); while (used[x] != 0);
        used[x] = 1;
        idx[c] = x;
      end
    end
  endfunction

  // unit requests only while it holds the job
  bit expect_parity = 1'b0;
  int reports = 0;
  logic [EJ_MS_PHASE_W-1:0] report_phase;
  logic report_field;

  always @(posedge clk) begin
    if (rst_n && !esp_own) begin
      if (esp_rot_valid || esp_cor_valid || esp_v_rd_en || esp_a_wr_en || esp_v_wr_en ||
          (|esp_rot_a0) || (|esp_rot_b0) || (|esp_cor_x) || (|esp_rd_phase))
        fail($sformatf("request without ownership at %0t", $time));
    end
    if (rst_n && !esp_v_rd_en && esp_rd_phase != '0)
      fail($sformatf("read phase %0d without a read at %0t", esp_rd_phase, $time));
    if (rst_n && esp_v_rd_en && (esp_a_wr_en || esp_v_wr_en))
      fail($sformatf("read and write in one cycle at %0t", $time));
    if (rst_n && ms_perr_valid && !expect_parity) fail($sformatf("parity report at %0t", $time));
    if (rst_n && ms_perr_valid) begin
      reports++;
      report_phase = ms_perr_phase;
      report_field = ms_perr_field;
    end
  end

  // phase of every read: the subspace before the second solve, the pencil after it
  bit solved = 1'b0;

  always @(posedge clk) begin
    if (rst_n && esp_v_rd_en) begin
      if (esp_rd_phase != (solved ? EJ_MS_PHASE_ESP_PEN : EJ_MS_PHASE_ESP_SUB))
        fail($sformatf("read phase %0d at %0t", esp_rd_phase, $time));
    end
  end

  task automatic write_rows(int a[256], int v[256]);
    @(negedge clk);
    for (int r = 0; r < 16; r++) begin
      for (int h = 0; h < 2; h++) begin
        ld_line = r[EJ_IDX_W-1:0];
        ld_half = h[0];
        ld_a_wr_en = 1'b1;
        ld_v_wr_en = 1'b1;
        for (int t = 0; t < 8; t++) begin
          ld_a_data[t*EJ_A_W+:EJ_A_W] = EJ_A_W'(a[16*r+8*h+t]);
          ld_v_data[t*EJ_V_W+:EJ_V_W] = EJ_V_W'(v[16*r+8*h+t]);
        end
        @(negedge clk);
      end
    end
    ld_a_wr_en = 1'b0;
    ld_v_wr_en = 1'b0;
  endtask

  function automatic logic [EJ_CTX_W-1:0] make_ctx(int m, int k, int idx[4], int code, int method,
                                                    bit zero);
    logic [EJ_CTX_W-1:0] ctx;
    for (int w = 0; w < EJ_CTX_W; w += 32) ctx[w+:32] = $urandom();
    ctx[EJ_X_M_LSB+:EJ_M_W] = EJ_M_W'(m);
    ctx[EJ_X_K_LSB+:EJ_K_W] = EJ_K_W'(k);
    ctx[EJ_X_CODE_LSB+:EJ_CODE_W] = EJ_CODE_W'(code);
    ctx[EJ_X_FLAG_LSB+:EJ_FLAG_W] = {zero, 2'b00};
    ctx[EJ_X_METHOD_LSB] = method[0];
    ctx[EJ_X_PASS_LSB] = 1'b0;
    ctx[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W] = '0;
    ctx[EJ_X_QR2_LSB+:EJ_ESP_QR_W] = '0;
    ctx[EJ_X_NANG_LSB+:EJ_K_W] = '0;
    ctx[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W] = '0;
    for (int c = 0; c < EJ_K_MAX; c++) ctx[EJ_X_EIGIDX_LSB+c*EJ_IDX_W+:EJ_IDX_W] = idx[c][3:0];
    return ctx;
  endfunction

  // one stored V bit inverted through the macro model's hook
  task automatic flip_v(int bank, int word, int bit_index);
    case (bank)
      0: u_ms.g_bank[0].u_ram.g_small.u_rf.flip_bit(5'(word), EJ_A_W + bit_index);
      1: u_ms.g_bank[1].u_ram.g_small.u_rf.flip_bit(5'(word), EJ_A_W + bit_index);
      2: u_ms.g_bank[2].u_ram.g_small.u_rf.flip_bit(5'(word), EJ_A_W + bit_index);
      3: u_ms.g_bank[3].u_ram.g_small.u_rf.flip_bit(5'(word), EJ_A_W + bit_index);
      4: u_ms.g_bank[4].u_ram.g_small.u_rf.flip_bit(5'(word), EJ_A_W + bit_index);
      5: u_ms.g_bank[5].u_ram.g_small.u_rf.flip_bit(5'(word), EJ_A_W + bit_index);
      6: u_ms.g_bank[6].u_ram.g_small.u_rf.flip_bit(5'(word), EJ_A_W + bit_index);
      default: u_ms.g_bank[7].u_ram.g_small.u_rf.flip_bit(5'(word), EJ_A_W + bit_index);
    endcase
  endtask

  // kinds of disturbance of a job
  typedef enum {
    RUN_CLEAN,
    RUN_ABORT,
    RUN_FLIP,
    RUN_BACK_ABORTED
  } run_kind_e;

  // one job through the unit, the second solve done by the model in place of ej_jac
  task automatic run(string name, int m, int k, int idx[4], vmat_t v, int code = 0,
                     int method = 1, bit zero = 1'b0, run_kind_e kind = RUN_CLEAN,
                     int when = 0);
    logic [EJ_CTX_W-1:0] ctx_in;
    logic [EJ_CTX_W-1:0] ctx_out;
    logic [EJ_CTX_W-1:0] want;
    int a_fill[256];
    int ag[64];
    int trace;
    int angle1;
    int sat_tls;
    int a_in[256];
    int a_out[256];
    int v_out[256];
    int eig[16];
    int idx2[16];
    int sweeps;
    int flags;
    int h[16];
    int q;
    int d;
    int m_sel;
    int sat_pen;
    int nu[4];
    int count;
    int steps;
    int cap;
    int fewer;
    int sat_qr;
    int angle[4];
    int nang;
    int cycles;
    int sat_start;
    bit work;
    bit stopped;

    for (int i = 0; i < 256; i++) a_fill[i] = (i * 40503) % 65536 - 32768;
    write_rows(a_fill, v);
    solved = 1'b0;
    ctx_in = make_ctx(m, k, idx, code, method, zero);
    work = code == 0 && method == 1 && k != 0 && !zero;

    // expected values, stage by stage
    ej_dpi_esp_tls(m, k, idx, v, ag, trace, angle1, sat_tls);
    for (int i = 0; i < 256; i++) a_in[i] = 0;
    for (int i = 0; i < 2 * k; i++) for (int j = 0; j < 2 * k; j++) a_in[16*i+j] = ag[8*i+j];
    sweeps = 0;
    flags = 0;
    if (k >= 2) begin
      ej_dpi_jac_run(2 * k, THRESH, trace, a_in, a_out, v_out, eig, idx2, sweeps, flags);
      ej_dpi_esp_pen(k, idx2, v_out, h, q, d, m_sel, sat_pen);
      ej_dpi_esp_qr(k, h, nu, count, steps, cap, fewer, sat_qr);
      ej_dpi_esp_ang(k, m_sel, q, d, nu, count, angle, nang);
    end

    @(negedge clk);
    rot_sat_clear = 1'b1;
    @(negedge clk);
    rot_sat_clear = 1'b0;
    sat_start = rot_sat_count;
    if (kind == RUN_ABORT && when < 0) jobq_abort = 1'b1;
    mdl_ctx = ctx_in;
    mdl_ctx_valid = 1'b1;
    while (!esp_ctx_ready) @(negedge clk);
    @(negedge clk);
    mdl_ctx_valid = 1'b0;
    mdl_ctx = '0;
    if (kind == RUN_FLIP) begin
      // The store checker expects a row read of V to report the V pass, not the
      // phases of ej_esp, so its report check is held off here and the report
      // is checked below instead.
      $assertoff(0, u_ms.u_mstore_chk.report_after_kept_v);
      reports = 0;
      // a V element of a signal column in row 1, read by the first accumulation pass
      expect_parity = 1'b1;
      flip_v((1 + idx[0]) % 8, 2 + idx[0] / 8, 3);
    end
    cycles = 0;
    while (!esp_ctx_valid && !esp_jac_valid && cycles < 20000) begin
      if (kind == RUN_ABORT && when >= 0 && cycles == when) jobq_abort = 1'b1;
      @(negedge clk);
      cycles++;
    end
    stopped = kind == RUN_ABORT || kind == RUN_FLIP;
    if (esp_jac_valid) begin
      logic [EJ_CTX_W-1:0] back;
      check(!stopped, $sformatf("%s: second solve of a stopped job", name));
      check(esp_jac_ctx[EJ_X_PASS_LSB] == 1'b1, $sformatf("%s: PASS clear", name));
      check(int'(esp_jac_ctx[EJ_X_M_LSB+:EJ_M_W]) == 2 * k, $sformatf("%s: M of the solve", name));
      check(int'(esp_jac_ctx[EJ_X_TRACE_LSB+:EJ_X_TRACE_W]) == trace, $sformatf(
            "%s: TRACE %0d, model %0d", name, esp_jac_ctx[EJ_X_TRACE_LSB+:EJ_X_TRACE_W], trace));
      for (int i = 0; i < 2 * k; i++)
      for (int j = 0; j < 2 * k; j++) begin
        check(store_a(i, j) == ag[8*i+j], $sformatf("%s: AG[%0d][%0d] %0d, model %0d", name, i, j,
                                                    store_a(i, j), ag[8*i+j]));
        check(store_v(i, j) == ((i == j) ? 1048575 : 0), $sformatf("%s: V[%0d][%0d] %0d", name, i,
                                                                   j, store_v(i, j)));
      end
      back = esp_jac_ctx;
      jac_ctx_ready = 1'b1;
      @(negedge clk);
      jac_ctx_ready = 1'b0;
      check(!esp_own, $sformatf("%s: own held during the second solve", name));
      for (int i = 0; i < 256; i++) if (a_out[i] == 0) a_out[i] = a_fill[i];
      write_rows(a_out, v_out);
      solved = 1'b1;
      back[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] = EJ_SWEEP_W'(sweeps);
      back[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] = back[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] | flags[0];
      if (kind == RUN_BACK_ABORTED) back[EJ_X_CODE_LSB+:EJ_CODE_W] = EJ_CODE_ABORTED;
      for (int r = 0; r < 16; r++) jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W] = idx2[r][3:0];
      jac_ctx = back;
      jac_esp_valid = 1'b1;
      while (!esp_jac_ready) @(negedge clk);
      @(negedge clk);
      jac_esp_valid = 1'b0;
      jac_ctx = '0;
      while (!esp_ctx_valid && cycles < 40000) begin
        @(negedge clk);
        cycles++;
      end
    end
    check(esp_ctx_valid, $sformatf("%s: no context after %0d cycles", name, cycles));
    ctx_out = esp_ctx;
    spec_ctx_ready = 1'b1;
    @(negedge clk);
    spec_ctx_ready = 1'b0;
    jobq_abort = 1'b0;
    repeat (3) @(negedge clk);
    if (kind == RUN_FLIP) begin
      check(reports == 1 && report_field == 1'b1 && report_phase == EJ_MS_PHASE_ESP_SUB,
            $sformatf("%s: %0d reports, field %0d, phase %0d", name, reports, report_field,
                      report_phase));
      $asserton(0, u_ms.u_mstore_chk.report_after_kept_v);
    end
    expect_parity = 1'b0;
    check(!esp_own, $sformatf("%s: own after the hand-off", name));
    jobs++;

    // expected context
    want = ctx_in;
    if (code == 0 && kind == RUN_ABORT && when < 0) begin
      want[EJ_X_CODE_LSB+:EJ_CODE_W] = EJ_CODE_ABORTED;
    end else if (work && kind == RUN_ABORT) begin
      want[EJ_X_CODE_LSB+:EJ_CODE_W] = EJ_CODE_ABORTED;
    end else if (work && kind == RUN_FLIP) begin
      want[EJ_X_CODE_LSB+:EJ_CODE_W] = EJ_CODE_STORE_ERROR;
    end else if (work && kind == RUN_BACK_ABORTED) begin
      want[EJ_X_CODE_LSB+:EJ_CODE_W] = EJ_CODE_ABORTED;
      want[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] = want[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] | flags[0];
    end else if (work && k == 1) begin
      want[EJ_X_ANGLE_LSB+:EJ_Q15_W] = EJ_Q15_W'(angle1);
      want[EJ_X_NANG_LSB+:EJ_K_W] = 3'd1;
    end else if (work) begin
      for (int c = 0; c < 4; c++) want[EJ_X_ANGLE_LSB+c*EJ_Q15_W+:EJ_Q15_W] = EJ_Q15_W'(angle[c]);
      want[EJ_X_NANG_LSB+:EJ_K_W] = EJ_K_W'(nang);
      want[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W] = EJ_SWEEP_W'(sweeps);
      want[EJ_X_QR2_LSB+:EJ_ESP_QR_W] = EJ_ESP_QR_W'(steps);
      want[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP] = flags[0] | cap;
      want[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS] = fewer[0];
      check(int'(rot_sat_count) - sat_start == sat_tls + sat_pen + sat_qr, $sformatf(
            "%s: sat %0d, model %0d", name, int'(rot_sat_count) - sat_start,
            sat_tls + sat_pen + sat_qr));
    end
    if (work && k == 1 && kind == RUN_CLEAN)
      check(int'(rot_sat_count) - sat_start == sat_tls, $sformatf("%s: sat", name));
    check(ctx_out == want, $sformatf("%s: context differs in bits %h", name, ctx_out ^ want));
    if (work && kind == RUN_CLEAN) begin
      check(ctx_out[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W] == want[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W],
            $sformatf("%s: angles", name));
    end
    $display("%s: M=%0d K=%0d, %0d cycles, NANG %0d, angles %0d %0d %0d %0d, sweeps2 %0d, qr2 %0d",
             name, m, k, cycles, ctx_out[EJ_X_NANG_LSB+:EJ_K_W],
             shortint'(ctx_out[EJ_X_ANGLE_LSB+:EJ_Q15_W]),
             shortint'(ctx_out[EJ_X_ANGLE_LSB+EJ_Q15_W+:EJ_Q15_W]),
             shortint'(ctx_out[EJ_X_ANGLE_LSB+2*EJ_Q15_W+:EJ_Q15_W]),
             shortint'(ctx_out[EJ_X_ANGLE_LSB+3*EJ_Q15_W+:EJ_Q15_W]),
             ctx_out[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W], ctx_out[EJ_X_QR2_LSB+:EJ_ESP_QR_W]);
  endtask

  initial begin
    int seed;
    int idx[4];
    vmat_t v;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mdl_ctx_valid = 1'b0;
    mdl_ctx = '0;
    spec_ctx_ready = 1'b0;
    jac_ctx_ready = 1'b0;
    jac_esp_valid = 1'b0;
    jac_ctx = '0;
    jac_eig_idx = '0;
    jobq_abort = 1'b0;
    ld_a_wr_en = 1'b0;
    ld_v_wr_en = 1'b0;
    ld_line = '0;
    ld_half = 1'b0;
    ld_a_data = '0;
    ld_v_data = '0;
    rot_sat_clear = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // every size and order
    for (int m = 4; m <= 16; m++) begin
      for (int k = 1; k <= 4 && k <= m - 1; k++) begin
        v = random_v(m);
        pick_idx(m, k, idx);
        run($sformatf("job_m%0d_k%0d", m, k), m, k, idx, v);
      end
    end
    for (int n = 0; n < 20; n++) begin
      automatic int m = $urandom_range(4, 16);
      automatic int k = $urandom_range(1, m - 1 < 4 ? m - 1 : 4);
      v = random_v(m);
      pick_idx(m, k, idx);
      run($sformatf("job%0d", n), m, k, idx, v);
    end

    // contexts that pass with no work
    v = random_v(8);
    pick_idx(8, 2, idx);
    run("music", 8, 2, idx, v, 0, 0);
    run("malformed", 8, 2, idx, v, EJ_CODE_MALFORMED);
    run("zero_signal", 8, 0, idx, v, 0, 1, 1'b1);
    run("k0", 8, 0, idx, v);
    run("abort_on_arrival", 8, 2, idx, v, 0, 1, 1'b0, RUN_ABORT, -1);
    run("abort_music", 8, 2, idx, v, 0, 0, 1'b0, RUN_ABORT, -1);

    // abort and parity in the subspace passes, a second solve that comes back aborted
    run("abort_tls", 12, 3, idx, v, 0, 1, 1'b0, RUN_ABORT, 30);
    run("abort_tls_k1", 12, 1, idx, v, 0, 1, 1'b0, RUN_ABORT, 60);
    v = random_v(10);
    pick_idx(10, 2, idx);
    run("parity_tls", 10, 2, idx, v, 0, 1, 1'b0, RUN_FLIP);
    run("back_aborted", 10, 2, idx, v, 0, 1, 1'b0, RUN_BACK_ABORTED);
    run("after_errors", 10, 2, idx, v);

    $display("%s: %0d jobs, %0d checks, %0d failures", fails == 0 ? "PASS" : "FAIL", jobs, checks,
             fails);
    foreach (fail_log[i]) $display("  %s", fail_log[i]);
    if (fails != 0) $fatal(1, "test-esp failed");
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "timeout");
  end

endmodule
