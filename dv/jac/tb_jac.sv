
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

  localparam int S_OFF = 6;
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
  logic [EJ_BANKS-1:0] jac_ms_a_rd_keep;
  logic jac_ms_a_rd_off;
  logic [EJ_BANKS-1:0] jac_ms_v_rd_keep;
  logic ms_perr_valid;
  logic ms_perr_field;
  logic [2:0] ms_perr_bank;
  logic [EJ_BANK_ADDR_W-1:0] ms_perr_word;
  logic [EJ_MS_PHASE_W-1:0] ms_perr_phase;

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
  logic [EJ_BANKS-1:0] ld_keep = '1;
  logic ld_a_inject = 1'b0;
  logic ld_v_inject = 1'b0;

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
      .esp_jac_valid_i(1'b0),
      .esp_jac_ctx_i('0),
      .jac_esp_valid_o(),
      .esp_jac_ready_i(1'b0),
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
      .clk             (clk),
      .rst_n           (rst_n),
      .ms_a_rd_en_i    (jac_own ? jac_ms_a_rd_en : ld_rd_en),
      .ms_a_rd_col_i   (jac_own ? 1'b0 : ld_col),
      .ms_a_rd_line_i  (jac_own ? jac_ms_a_rd_line : ld_rd_line),
      .ms_a_rd_half_i  (jac_own ? jac_ms_a_rd_half : ld_rd_half),
      .ms_a_rd_data_o  (ms_a_rd_data),
      .ms_a_wr_en_i    (jac_own ? jac_ms_a_wr_en : ld_a_wr_en),
      .ms_a_wr_col_i   (jac_own ? 1'b0 : ld_col),
      .ms_a_wr_line_i  (jac_own ? jac_ms_a_wr_line : ld_a_wr_line),
      .ms_a_wr_half_i  (jac_own ? jac_ms_a_wr_half : ld_a_wr_half),
      .ms_a_wr_mask_i  (jac_own ? jac_ms_a_wr_mask : ld_mask),
      .ms_a_wr_data_i  (jac_own ? jac_ms_a_wr_data : ld_a_wr_data),
      .ms_v_rd_en_i    (jac_own ? jac_ms_v_rd_en : ld_rd_en),
      .ms_v_rd_col_i   (jac_own ? 1'b0 : ld_col),
      .ms_v_rd_line_i  (jac_own ? jac_ms_v_rd_line : ld_rd_line),
      .ms_v_rd_half_i  (jac_own ? jac_ms_v_rd_half : ld_rd_half),
      .ms_v_rd_data_o  (ms_v_rd_data),
      .ms_v_wr_en_i    (jac_own ? jac_ms_v_wr_en : ld_v_wr_en),
      .ms_v_wr_col_i   (1'b0),
      .ms_v_wr_line_i  (jac_own ? jac_ms_v_wr_line : ld_v_wr_line),
      .ms_v_wr_half_i  (jac_own ? jac_ms_v_wr_half : ld_v_wr_half),
      .ms_v_wr_mask_i  (jac_own ? jac_ms_v_wr_mask : ld_mask),
      .ms_v_wr_data_i  (jac_own ? jac_ms_v_wr_data : ld_v_wr_data),
      .ms_a_rd_keep_i  (jac_own ? jac_ms_a_rd_keep : ld_keep),
      .ms_a_rd_off_i   (jac_own & jac_ms_a_rd_off),
      .ms_v_rd_keep_i  (jac_own ? jac_ms_v_rd_keep : ld_keep),
      .ms_v_rd_phase_i('0),
      .ms_a_wr_inject_i(!jac_own & ld_a_inject),
      .ms_v_wr_inject_i(!jac_own & ld_v_inject),
      .ms_perr_valid_o (ms_perr_valid),
      .ms_perr_field_o (ms_perr_field),
      .ms_perr_bank_o  (ms_perr_bank),
      .ms_perr_word_o  (ms_perr_word),
      .ms_perr_phase_o (ms_perr_phase)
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

  // jobs of the store tests are left out of the step and sweep figures
  bit untimed = 1'b0;

  // parity reports, the first of a job kept
  int perr_count = 0;
  logic perr_first_field;
  logic [2:0] perr_first_bank;
  logic [EJ_BANK_ADDR_W-1:0] perr_first_word;
  logic [EJ_MS_PHASE_W-1:0] perr_first_phase;
  longint perr_first_time;

  always @(negedge clk) begin
    if (rst_n && ms_perr_valid) begin
      if (perr_count == 0) begin
        perr_first_field = ms_perr_field;
        perr_first_bank  = ms_perr_bank;
        perr_first_word  = ms_perr_word;
        perr_first_phase = ms_perr_phase;
        perr_first_time  = $time;
      end
      perr_count++;
    end
  end

  // fault hook of the bank macro models: element (i, j) is in bank (i + j) mod 8 at
  // word 2 i + j / 8, A in bits 23:0, V in bits 44:24 and A's parity bit in bit 45
  task automatic flip(input int i, input int j, input int bit_index);
    logic [4:0] word;
    logic [5:0] position;
    word = 5'(2 * i + j / 8);
    position = 6'(bit_index);
`ifdef EJ_RAM_MACRO
    case ((i + j) % 8)
      0: u_ms.g_bank[0].u_ram.g_small.u_rf.flip_bit(word, position);
      1: u_ms.g_bank[1].u_ram.g_small.u_rf.flip_bit(word, position);
      2: u_ms.g_bank[2].u_ram.g_small.u_rf.flip_bit(word, position);
      3: u_ms.g_bank[3].u_ram.g_small.u_rf.flip_bit(word, position);
      4: u_ms.g_bank[4].u_ram.g_small.u_rf.flip_bit(word, position);
      5: u_ms.g_bank[5].u_ram.g_small.u_rf.flip_bit(word, position);
      6: u_ms.g_bank[6].u_ram.g_small.u_rf.flip_bit(word, position);
      default: u_ms.g_bank[7].u_ram.g_small.u_rf.flip_bit(word, position);
    endcase
`else
    $fatal(1, "the flip-flop arrays have no fault hook");
`endif
  endtask

  // Loader, as the covariance phase leaves the store. It writes every row, and
  // random values outside the matrix, unless only the matrix is asked for, as
  // the covariance pass writes it.
  task automatic load(input mat_t a, input int m, input bit matrix_only = 1'b0,
                      input bit inject_a = 1'b0, input bit inject_v = 1'b0);
    ld_a_inject = inject_a;
    ld_v_inject = inject_v;
    for (int i = 0; i < EJ_M_MAX; i++) begin
      for (int h = 0; h < 2; h++) begin
        if (matrix_only && (i >= m || 8 * h >= m)) continue;
        @(negedge clk);
        ld_a_wr_en   = 1'b1;
        ld_a_wr_line = i[EJ_IDX_W-1:0];
        ld_a_wr_half = h[0];
        ld_v_wr_en   = 1'b1;
        ld_v_wr_line = i[EJ_IDX_W-1:0];
        ld_v_wr_half = h[0];
        for (int t = 0; t < 8; t++) begin
          ld_mask[t] = !matrix_only || 8 * h + t < m;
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
    ld_mask = '1;
    ld_a_inject = 1'b0;
    ld_v_inject = 1'b0;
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
  int step_cycles[$];
  int sweep_cycles[$];

  // bits flipped between the load and the start of the next job, {i, j, bit} each
  int flips_after_load[$];

  task automatic run_job(input string name, input mat_t a_in, input int m, input int e,
                         input bit zero_signal = 1'b0, input int code = 0,
                         input int abort_at_step = -1, input bit never_converge = 1'b0,
                         input bit matrix_only = 1'b0);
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

    load(a_in, m, matrix_only);
    while (flips_after_load.size() >= 3) begin
      int i;
      int j;
      int bit_index;
      i = flips_after_load.pop_front();
      j = flips_after_load.pop_front();
      bit_index = flips_after_load.pop_front();
      flip(i, j, bit_index);
    end
    perr_count = 0;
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
        if (m == M_MAX && advances > 1 && !untimed)
          step_cycles.push_back(int'(($time - last_advance) / 2));
        if (m == M_MAX && snap_count % ref_model.steps == 0 && !untimed) begin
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
    if (perr_count != 0)
      fail($sformatf(
           "%s: %0d parity reports, first in bank %0d word %0d",
           name,
           perr_count,
           perr_first_bank,
           perr_first_word
           ));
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

  // A job with a corrupted store word. The bit is flipped just before the pass
  // that reads it first, or the matrix is written with inverted parity, and the
  // job must end STORE_ERROR with the report of that word.
  typedef enum {
    FAULT_PRIME,
    FAULT_STEP_A,
    FAULT_STEP_V,
    FAULT_OFF,
    FAULT_INJECT
  } fault_t;

  localparam int OFF_LAST_SWEEP = 0;

  task automatic run_fault_job(
      input string name, input mat_t a_in, input int m, input int e, input fault_t kind,
      input int row = 0, input int col = 0, input int bit_index = 0, input int off_sweep = 1,
      input bit inject_a = 1'b0, input bit inject_v = 1'b0, input bit abort_too = 1'b0);
    jac_ref ref_model;
    longint trace;
    int ref_sweeps;
    int target;
    int advances;
    int sweeps_seen;
    bit flipped;
    bit in_off;
    logic [EJ_CTX_W-1:0] ctx;
    bit want_field;
    int want_bank;
    int want_word;
    int want_phase;
    int want_count;
    int ended;
    bit passed_boundary;

    if (only != "" && only != name) return;
    if (m > M_MAX) begin
      jobs_above++;
      return;
    end
    jobs++;
    trace = 0;
    for (int i = 0; i < m; i++) trace += a_in[i][i];

    // the sweep whose norm pass reads the flipped word, the last one if asked
    target = off_sweep;
    if (kind == FAULT_OFF && off_sweep == OFF_LAST_SWEEP) begin
      ref_model   = new(m);
      ref_model.a = a_in;
      for (int i = 0; i < N; i++)
      for (int j = 0; j < N; j++) ref_model.v[i][j] = (i == j) ? (1 << 20) - 1 : 0;
      ref_sweeps = EJ_SWEEP_MAX;
      for (int sweep = 1; sweep <= EJ_SWEEP_MAX; sweep++) begin
        for (int s = 0; s < ref_model.steps; s++) ref_model.step(s);
        if (ref_model.off_norm() <= ref_model.threshold(trace, e)) begin
          ref_sweeps = sweep;
          break;
        end
      end
      target = ref_sweeps;
    end

    // expected report
    if (kind == FAULT_INJECT) begin
      want_field = inject_a ? EJ_MS_FIELD_A : EJ_MS_FIELD_V;
      want_bank  = 0;
      want_word  = 0;
      want_phase = inject_a ? EJ_MS_PHASE_APASS : EJ_MS_PHASE_VPASS;
      want_count = (m > EJ_BANKS) ? 2 * m : m;
    end else begin
      want_field = (bit_index >= EJ_A_W && bit_index < EJ_MS_APAR_BIT) ? EJ_MS_FIELD_V :
          EJ_MS_FIELD_A;
      want_bank = (row + col) % EJ_BANKS;
      want_word = 2 * row + col / 8;
      want_phase = (kind == FAULT_STEP_V) ? EJ_MS_PHASE_VPASS :
          ((kind == FAULT_OFF) ? EJ_MS_PHASE_OFF : EJ_MS_PHASE_APASS);
      want_count = 1;
    end

    load(a_in, m, 1'b0, inject_a, inject_v);
    if (kind == FAULT_PRIME) flip(row, col, bit_index);
    perr_count = 0;

    ctx = '0;
    ctx[EJ_X_TAG_LSB+:32] = $urandom();
    ctx[EJ_X_M_LSB+:EJ_M_W] = m[EJ_M_W-1:0];
    ctx[EJ_X_TRACE_LSB+:EJ_X_TRACE_W] = trace[EJ_X_TRACE_W-1:0];
    ctx[EJ_X_EXP_LSB+:EJ_EXP_W] = 8'h5A;
    @(negedge clk);
    reg_thresh = e[EJ_THRESH_W-1:0];
    cov_ctx = ctx;
    cov_ctx_valid = 1'b1;
    do @(posedge clk); while (!jac_ctx_ready);
    @(negedge clk);
    cov_ctx_valid = 1'b0;
    cov_ctx = '0;

    // A flips go before the second step's A pass, V flips before the V pass of
    // the last step of the first sweep, and norm flips before the norm pass of
    // the chosen sweep, once the last A row of that sweep is written.
    advances = 0;
    sweeps_seen = 0;
    flipped = kind == FAULT_PRIME || kind == FAULT_INJECT;
    in_off = 1'b0;
    passed_boundary = 1'b0;
    forever begin
      @(negedge clk);
      if (jac_ctx_valid) break;
      if (abort_too && perr_count != 0) jobq_abort = 1'b1;
      // the job must end at the first boundary after the error, so no A pass
      // or norm pass may start once it has been reported
      if (perr_count != 0 && (u_jac.ap_start || u_jac.op_start)) passed_boundary = 1'b1;
      if (u_jac.jac_state_q == S_OFF && !in_off) begin
        sweeps_seen++;
        if (kind == FAULT_OFF && sweeps_seen == target && !flipped) begin
          flip(row, col, bit_index);
          flipped = 1'b1;
        end
      end
      in_off = u_jac.jac_state_q == S_OFF;
      if (u_jac.jac_state_q == S_STEP && u_jac.step_ready) begin
        if (!flipped && ((kind == FAULT_STEP_A && advances == 1) ||
                         (kind == FAULT_STEP_V && advances == u_jac.jac_last_step_q))) begin
          flip(row, col, bit_index);
          flipped = 1'b1;
        end
        advances++;
      end
    end
    ended = int'(($time - perr_first_time) / 2);
    jobq_abort = 1'b0;
    while (jac_own) @(negedge clk);

    checks++;
    if (!flipped) fail($sformatf("%s: the job ended before the bit was flipped", name));
    checks++;
    if (passed_boundary) fail($sformatf("%s: a pass started after the error was reported", name));
    checks++;
    if (jac_ctx[EJ_X_CODE_LSB+:EJ_CODE_W] != EJ_CODE_STORE_ERROR ||
        jac_ctx[EJ_X_TAG_LSB+:32] != ctx[EJ_X_TAG_LSB+:32] ||
        jac_ctx[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] != 0 || jac_ctx[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP])
      fail($sformatf(
           "%s: code %0d sweeps %0d cap %0d, expected STORE_ERROR with only the tag",
           name,
           jac_ctx[EJ_X_CODE_LSB+:EJ_CODE_W],
           jac_ctx[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W],
           jac_ctx[EJ_X_FLAG_LSB+EJ_FLAG_SWEEP_CAP]
           ));
    for (int r = 0; r < M_MAX; r++) begin
      checks++;
      if (jac_eig[r*EJ_A_W+:EJ_A_W] != 0 || jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W] != 0)
        fail($sformatf("%s: eigenvalue output not cleared", name));
    end
    checks++;
    if (perr_count != want_count || perr_first_field != want_field ||
        perr_first_bank != want_bank || perr_first_word != want_word ||
        perr_first_phase != want_phase)
      fail($sformatf(
           "%s: %0d reports, first field %0d bank %0d word %0d phase %0d, expected %0d, %0d %0d %0d %0d",
           name,
           perr_count,
           perr_first_field,
           perr_first_bank,
           perr_first_word,
           perr_first_phase,
           want_count,
           want_field,
           want_bank,
           want_word,
           want_phase
           ));
    $display(
        "%s: M=%0d STORE_ERROR %0d cycles after the first of %0d reports, field %0d bank %0d word %0d phase %0d",
        name, m, ended, perr_count, perr_first_field, perr_first_bank, perr_first_word,
        perr_first_phase);
  endtask

  // the first and the last element of a job's words: (0, 0), and the element of
  // the last word of row M - 1 in the highest bank
  function automatic int last_col(int m);
    int best;
    best = 8 * ((m - 1) / 8);
    for (int j = best; j < m; j++) if ((m - 1 + j) % 8 > (m - 1 + best) % 8) best = j;
    return best;
  endfunction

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
    perr_count = 0;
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
    checks++;
    if (perr_count != 0) fail($sformatf("store: %0d parity reports", perr_count));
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

  // Flips that no read may report: elements at index M and above, whose words
  // are left from before a reset so that no checker knows them, and words
  // rewritten by the next load.
  task automatic unchecked_flips();
    mat_t a;
    int   outside_sizes[2] = '{5, 12};
    if (only != "" && only != "unchecked_flips") return;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    foreach (outside_sizes[k]) begin
      int m;
      m = outside_sizes[k];
      a = random_psd(m, m);
      flips_after_load = {
        0,
        m,
        2,
        0,
        m,
        EJ_A_W + 6,
        m - 1,
        m,
        EJ_MS_APAR_BIT,
        m,
        0,
        7,
        m,
        m - 1,
        EJ_A_W + 16,
        m,
        m,
        EJ_MS_APAR_BIT
      };
      run_job($sformatf("outside_m%0d", m), a, m, 12, 1'b0, 0, -1, 1'b0, 1'b1);
    end
    foreach (outside_sizes[k]) begin
      int m;
      m = outside_sizes[k];
      a = random_psd(m, m);
      flip(0, 0, 3);
      flip(m - 1, last_col(m), EJ_MS_APAR_BIT);
      flip(m - 1, 0, EJ_A_W + 9);
      run_job($sformatf("rewritten_m%0d", m), a, m, 12);
    end
  endtask

  // every fault kind at M = 4, 5 and 16 in the first and last word of the
  // job, an abort after a found error, then the injection, each followed by a
  // job that must be correct
  task automatic parity_faults();
    mat_t a;
    int sizes[3] = '{4, 5, 16};
    int inject_sizes[4] = '{4, 5, 12, 16};
    int flip_bits[8] = '{
        3,
        EJ_MS_APAR_BIT,
        EJ_A_W - 1,
        EJ_MS_APAR_BIT,
        EJ_A_W + 5,
        EJ_MS_APAR_BIT - 1,
        0,
        EJ_MS_APAR_BIT
    };
    fault_t kinds[4] = '{FAULT_PRIME, FAULT_STEP_A, FAULT_STEP_V, FAULT_OFF};
    string kind_names[4] = '{"prime", "step_a", "step_v", "off"};
    int cases;
    cases = 8 * $size(sizes) + 1 + 3 * $size(inject_sizes);
    for (int c = 0; c < cases; c++) begin
      string name;
      int m;
      int row;
      int col;
      int bit_index;
      int off_sweep;
      int kind;
      bit last;
      bit inject_a;
      bit inject_v;
      bit abort_too;
      fault_t fault;
      row = 0;
      col = 0;
      bit_index = 0;
      off_sweep = 1;
      inject_a = 1'b0;
      inject_v = 1'b0;
      abort_too = 1'b0;
      if (c < 8 * $size(sizes)) begin
        m = sizes[c/8];
        kind = (c % 8) / 2;
        last = c[0];
        fault = kinds[kind];
        row = last ? m - 1 : 0;
        col = last ? last_col(m) : 0;
        bit_index = flip_bits[c%8];
        off_sweep = last ? OFF_LAST_SWEEP : 1;
        name = $sformatf("flip_%s_m%0d_%0d", kind_names[kind], m, last);
      end else if (c == 8 * $size(sizes)) begin
        m = 9;
        fault = FAULT_STEP_A;
        row = 3;
        col = 7;
        bit_index = 11;
        abort_too = 1'b1;
        name = "flip_and_abort";
      end else begin
        kind = c - 8 * $size(sizes) - 1;
        m = inject_sizes[kind/3];
        fault = FAULT_INJECT;
        inject_a = (kind % 3) != 1;
        inject_v = (kind % 3) != 0;
        name = $sformatf("inject_%0d%0d_m%0d", inject_a, inject_v, m);
      end
      a = random_psd(m, m);
      run_fault_job(name, a, m, 12, fault, row, col, bit_index, off_sweep, inject_a, inject_v,
                    abort_too);
      a = random_psd(m, m);
      run_job({name, "_next"}, a, m, 12);
    end
  endtask

  // mdl side takes the context after a random wait
  always @(posedge clk) begin
    mdl_ctx_ready <= jac_ctx_valid && !mdl_ctx_ready && ($urandom_range(0, 2) == 0);
  end

  bit model_ready;
  string only;

  task automatic summary();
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
  endtask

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

    // The parity faults run on their own. Every size also runs on its own from
    // the random state of power-up, with only the matrix written, so that no
    // parity bit outside it was ever written.
    if ($test$plusargs("parity")) begin
      untimed = 1'b1;
      parity_faults();
      summary();
    end
    if ($test$plusargs("power_up")) begin
      untimed = 1'b1;
      for (int m = 4; m <= 16; m++) begin
        a = random_psd(m, m);
        run_job($sformatf("power_up_m%0d", m), a, m, 12, 1'b0, 0, -1, 1'b0, 1'b1);
      end
      summary();
    end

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

    untimed = 1'b1;
    unchecked_flips();
    untimed = 1'b0;

    summary();
  end

  initial begin
    #20000000;
    $fatal(1, "timeout");
  end

endmodule
