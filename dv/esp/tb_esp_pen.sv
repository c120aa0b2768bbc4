module tb_esp_pen;

  `include "ej_defs.vh"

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

  localparam int RANDOM_CASES = 40;
  localparam int STOP_CASES = 6;
  localparam int TIMEOUT = 6000;
  // the longest lane pass, at K = 4: the cofactor pass with its reads of E
  localparam int STOP_LATENCY = 400;
  localparam int V_ONE = (1 << 20) - 1;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // unit under test
  logic pen_start;
  logic pen_stop;
  logic [EJ_K_W-1:0] pen_k;
  logic [EJ_K_MAX*EJ_IDX_W-1:0] pen_idx;
  logic pen_done;
  logic [16*EJ_A_W-1:0] pen_h;
  logic [5:0] pen_q;
  logic [EJ_A_W-1:0] pen_d;
  logic [2:0] pen_m;
  logic pen_rd_en;
  logic [EJ_IDX_W-1:0] pen_rd_line;
  logic pen_rd_half;
  logic [EJ_BANKS-1:0] pen_rd_keep;
  logic pen_rot_valid;
  logic [EJ_ROT_OP_W-1:0] pen_rot_op;
  logic [EJ_ROT_TAG_W-1:0] pen_rot_tag;
  logic [EJ_ROT_SHIFT_W-1:0] pen_rot_shift;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] pen_rot_a0;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] pen_rot_a1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b0;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b2;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b3;

  // lanes
  logic rot_sat_clear;
  logic rot_valid;
  logic [EJ_ROT_TAG_W-1:0] rot_tag;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r0;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r1;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc0;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc1;
  logic [EJ_SAT_W-1:0] rot_sat_count;

  // store
  logic ld_wr_en;
  logic [EJ_IDX_W-1:0] ld_wr_line;
  logic [EJ_BANKS*EJ_V_W-1:0] ld_wr_data;
  logic [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data;
  logic [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data;
  logic ms_perr_valid;
  logic ms_perr_field;
  logic [2:0] ms_perr_bank;
  logic [EJ_BANK_ADDR_W-1:0] ms_perr_word;
  logic [EJ_MS_PHASE_W-1:0] ms_perr_phase;

  ej_esp_pen u_pen (
      .clk               (clk),
      .rst_n             (rst_n),
      .pen_start_i       (pen_start),
      .pen_stop_i        (pen_stop),
      .pen_k_i           (pen_k),
      .pen_idx_i         (pen_idx),
      .pen_done_o        (pen_done),
      .pen_h_o           (pen_h),
      .pen_h_load_i      (1'b0),
      .pen_h_i           ('0),
      .pen_q_o           (pen_q),
      .pen_d_o           (pen_d),
      .pen_m_o           (pen_m),
      .pen_ms_v_rd_en_o  (pen_rd_en),
      .pen_ms_v_rd_line_o(pen_rd_line),
      .pen_ms_v_rd_half_o(pen_rd_half),
      .pen_ms_v_rd_keep_o(pen_rd_keep),
      .ms_v_rd_data_i    (ms_v_rd_data),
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
      .rot_valid_i       (rot_valid),
      .rot_tag_i         (rot_tag),
      .rot_r0_i          (rot_r0),
      .rot_r1_i          (rot_r1),
      .rot_acc0_i        (rot_acc0),
      .rot_acc1_i        (rot_acc1)
  );

  ej_rot u_rot (
      .clk            (clk),
      .rst_n          (rst_n),
      .rot_valid_i    (pen_rot_valid),
      .rot_op_i       (pen_rot_op),
      .rot_tag_i      (pen_rot_tag),
      .rot_shift_i    (pen_rot_shift),
      .rot_vsat_i     (1'b0),
      .rot_a0_i       (pen_rot_a0),
      .rot_a1_i       (pen_rot_a1),
      .rot_b0_i       (pen_rot_b0),
      .rot_b1_i       (pen_rot_b1),
      .rot_b2_i       (pen_rot_b2),
      .rot_b3_i       (pen_rot_b3),
      .rot_sat_clear_i(rot_sat_clear),
      .rot_valid_o    (rot_valid),
      .rot_tag_o      (rot_tag),
      .rot_r0_o       (rot_r0),
      .rot_r1_o       (rot_r1),
      .rot_acc0_o     (rot_acc0),
      .rot_acc1_o     (rot_acc1),
      .rot_sat_count_o(rot_sat_count)
  );

  ej_mstore u_ms (
      .clk             (clk),
      .rst_n           (rst_n),
      .ms_a_rd_en_i    (1'b0),
      .ms_a_rd_col_i   (1'b0),
      .ms_a_rd_line_i  ('0),
      .ms_a_rd_half_i  (1'b0),
      .ms_a_rd_data_o  (ms_a_rd_data),
      .ms_a_wr_en_i    (ld_wr_en),
      .ms_a_wr_col_i   (1'b0),
      .ms_a_wr_line_i  (ld_wr_line),
      .ms_a_wr_half_i  (1'b0),
      .ms_a_wr_mask_i  ({EJ_BANKS{1'b1}}),
      .ms_a_wr_data_i  ('0),
      .ms_v_rd_en_i    (pen_rd_en),
      .ms_v_rd_col_i   (1'b0),
      .ms_v_rd_line_i  (pen_rd_line),
      .ms_v_rd_half_i  (pen_rd_half),
      .ms_v_rd_data_o  (ms_v_rd_data),
      .ms_v_wr_en_i    (ld_wr_en),
      .ms_v_wr_col_i   (1'b0),
      .ms_v_wr_line_i  (ld_wr_line),
      .ms_v_wr_half_i  (1'b0),
      .ms_v_wr_mask_i  ({EJ_BANKS{1'b1}}),
      .ms_v_wr_data_i  (ld_wr_data),
      .ms_a_rd_keep_i  ('0),
      .ms_a_rd_off_i   (1'b0),
      .ms_v_rd_keep_i  (pen_rd_keep),
      .ms_a_wr_inject_i(1'b0),
      .ms_v_wr_inject_i(1'b0),
      .ms_perr_valid_o (ms_perr_valid),
      .ms_perr_field_o (ms_perr_field),
      .ms_perr_bank_o  (ms_perr_bank),
      .ms_perr_word_o  (ms_perr_word),
      .ms_perr_phase_o (ms_perr_phase)
  );

  // protocol checks
  logic running;
  logic [3:0] in_flight;

  always @(posedge clk) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= in_flight + 4'(pen_rot_valid) - 4'(rot_valid);
  end

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> !pen_rot_valid && !pen_rd_en &&
      (pen_rot_a0 == '0) && (pen_rot_a1 == '0) && (pen_rot_b0 == '0) && (pen_rot_b1 == '0) &&
      (pen_rot_tag == '0) && (pen_rd_keep == '0));
  a_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (pen_rot_b2 == '0) && (pen_rot_b3 == '0) &&
      (pen_rot_a0[EJ_LANES*EJ_LANE_A_W-1:EJ_LANE_A_W] == '0) &&
      (pen_rot_b0[EJ_LANES*EJ_LANE_B_W-1:EJ_LANE_B_W] == '0));
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) pen_done |-> (in_flight == 0) && !pen_rot_valid);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pen_done |=> !pen_done);
  a_read_half :
  assert property (@(posedge clk) disable iff (!rst_n) pen_rd_en |-> !pen_rd_half);
  a_no_parity :
  assert property (@(posedge clk) disable iff (!rst_n) !ms_perr_valid);

  // test state
  int v2[256];
  int idx2[16];
  int errors = 0;
  int cases = 0;
  int cycles_min[5];
  int cycles_max[5];
  longint cycles_sum[5];
  int cycles_count[5];
  int m_seen[5][5];
  int zero_det_cases = 0;
  int stop_latency[5];

  function automatic real uniform();
    return (real'($urandom_range(2000000)) - 1000000.0) / 1000000.0;
  endfunction

  function automatic int quantize(real value);
    int code;
    code = $rtoi(value * 1048576.0 + (value < 0.0 ? -0.5 : 0.5));
    if (code > V_ONE) code = V_ONE;
    if (code < -V_ONE - 1) code = -V_ONE - 1;
    return code;
  endfunction

  // columns of an orthonormal n x n matrix by Gram-Schmidt, the first columns as given
  function automatic void orthonormal(int n, int given, inout real basis[8][8]);
    real norm;
    real dot;
    for (int col = 0; col < n; col++) begin
      if (col >= given) begin
        for (int r = 0; r < n; r++) basis[r][col] = uniform();
      end
      for (int pass = 0; pass < 2; pass++) begin
        for (int prev = 0; prev < col; prev++) begin
          dot = 0.0;
          for (int r = 0; r < n; r++) dot += basis[r][col] * basis[r][prev];
          for (int r = 0; r < n; r++) basis[r][col] -= dot * basis[r][prev];
        end
      end
      norm = 0.0;
      for (int r = 0; r < n; r++) norm += basis[r][col] * basis[r][col];
      norm = $sqrt(norm);
      for (int r = 0; r < n; r++) basis[r][col] /= norm;
    end
  endfunction

  function automatic void random_permutation(int n);
    int other;
    int swap;
    for (int i = 0; i < 16; i++) idx2[i] = (i < n) ? i : 0;
    for (int i = n - 1; i > 0; i--) begin
      other = $urandom_range(i);
      swap = idx2[i];
      idx2[i] = idx2[other];
      idx2[other] = swap;
    end
  endfunction

  function automatic void store_basis(int n, real basis[8][8]);
    for (int i = 0; i < 256; i++) v2[i] = 0;
    for (int r = 0; r < n; r++) begin
      for (int col = 0; col < n; col++) v2[r*16+col] = quantize(basis[r][col]);
    end
  endfunction

  // V2 from a random orthonormal matrix
  function automatic void make_random(int k);
    real basis[8][8];
    random_permutation(2 * k);
    orthonormal(2 * k, 0, basis);
    store_basis(2 * k, basis);
  endfunction

  // the first column of E has no bottom half, so det E22 is 0 before the rotation
  function automatic void make_endfire(int k);
    real basis [8] [8];
    real column[8];
    random_permutation(2 * k);
    for (int r = 0; r < 8; r++) column[r] = (r < k) ? uniform() : 0.0;
    for (int r = 0; r < 8; r++) basis[r][0] = column[r];
    orthonormal(2 * k, 1, basis);
    // move that column to idx2[K] and the rest around it
    store_basis(2 * k, basis);
    for (int r = 0; r < 2 * k; r++) begin
      int first;
      first = v2[r*16+0];
      v2[r*16+0] = v2[r*16+idx2[k]];
      v2[r*16+idx2[k]] = first;
    end
  endfunction

  // E22 = 0 and E12 orthonormal: d_0 is exactly 0 and the opposite rotations tie
  function automatic void make_e22_zero(int k);
    real upper[8][8];
    random_permutation(2 * k);
    orthonormal(k, 0, upper);
    for (int i = 0; i < 256; i++) v2[i] = 0;
    for (int c = 0; c < k; c++) begin
      for (int r = 0; r < k; r++) begin
        v2[r*16+idx2[k+c]]   = quantize(upper[r][c]);
        v2[(k+r)*16+idx2[c]] = quantize(upper[r][c]);
      end
    end
  endfunction

  // a signed permutation at full scale
  function automatic void make_full_scale(int k);
    random_permutation(2 * k);
    for (int i = 0; i < 256; i++) v2[i] = 0;
    for (int r = 0; r < 2 * k; r++)
    v2[r*16+idx2[(r+1)%(2*k)]] = $urandom_range(1) != 0 ? V_ONE : -V_ONE - 1;
  endfunction

  function automatic void make_zero(int k);
    random_permutation(2 * k);
    for (int i = 0; i < 256; i++) v2[i] = 0;
  endfunction

  // a V read also checks the parity of A in its word, so A is written beside V
  task automatic load_v(int k);
    for (int r = 0; r < 2 * k; r++) begin
      ld_wr_en   <= 1'b1;
      ld_wr_line <= EJ_IDX_W'(r);
      for (int t = 0; t < EJ_BANKS; t++) ld_wr_data[t*EJ_V_W+:EJ_V_W] <= EJ_V_W'(v2[r*16+t]);
      @(posedge clk);
    end
    ld_wr_en <= 1'b0;
    @(posedge clk);
  endtask

  function automatic int h_entry(int index);
    return int'($signed(pen_h[index*EJ_A_W+:EJ_A_W]));
  endfunction

  // reset while the stage runs; the lanes and the store reset with it
  task automatic reset_case(int k, int reset_at);
    load_v(k);
    pen_k <= EJ_K_W'(k);
    for (int c = 0; c < EJ_K_MAX; c++)
      pen_idx[c*EJ_IDX_W+:EJ_IDX_W] <= (c < k) ? EJ_IDX_W'(idx2[k+c]) : '0;
    pen_start <= 1'b1;
    running   <= 1'b1;
    @(posedge clk);
    pen_start <= 1'b0;
    repeat (reset_at) @(posedge clk);
    rst_n   <= 1'b0;
    running <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    if (pen_done) begin
      $display("FAIL reset K=%0d: done after reset", k);
      errors++;
    end
  endtask

  // one stage run, compared with the model; stop_at > 0 raises stop after that many cycles
  task automatic run_case(int k, string name, int stop_at = 0);
    int h[16];
    int q;
    int d;
    int m_sel;
    int sat;
    int cycles;
    int held[16];
    bit bad;

    load_v(k);
    rot_sat_clear <= 1'b1;
    @(posedge clk);
    rot_sat_clear <= 1'b0;
    pen_k <= EJ_K_W'(k);
    for (int c = 0; c < EJ_K_MAX; c++)
      pen_idx[c*EJ_IDX_W+:EJ_IDX_W] <= (c < k) ? EJ_IDX_W'(idx2[k+c]) : '0;
    pen_start <= 1'b1;
    running   <= 1'b1;
    @(posedge clk);
    pen_start <= 1'b0;
    pen_k <= '0;
    pen_idx <= '0;
    cycles = 1;
    while (!pen_done) begin
      if (stop_at > 0 && cycles == stop_at) pen_stop <= 1'b1;
      @(posedge clk);
      cycles++;
      if (cycles > TIMEOUT) begin
        $display("FAIL %s K=%0d: no done after %0d cycles", name, k, TIMEOUT);
        errors++;
        return;
      end
    end
    running  <= 1'b0;
    pen_stop <= 1'b0;
    cases++;
    @(posedge clk);
    @(posedge clk);

    if (stop_at > 0) begin
      if (cycles - stop_at > stop_latency[k]) stop_latency[k] = cycles - stop_at;
      if (cycles - stop_at > STOP_LATENCY) begin
        $display("FAIL %s K=%0d: stop at cycle %0d, done at %0d", name, k, stop_at, cycles);
        errors++;
      end
      return;
    end

    ej_dpi_esp_pen(k, idx2, v2, h, q, d, m_sel, sat);
    bad = 0;
    for (int i = 0; i < 16; i++) if (h_entry(i) != h[i]) bad = 1;
    if (int'($signed(
            pen_q
        )) != q || int'($signed(
            pen_d
        )) != d || int'(pen_m) != m_sel || int'(rot_sat_count) != sat)
      bad = 1;
    if (bad) begin
      errors++;
      $display("FAIL %s K=%0d: q %0d/%0d d %0d/%0d m %0d/%0d sat %0d/%0d", name, k, $signed(pen_q),
               q, $signed(pen_d), d, pen_m, m_sel, rot_sat_count, sat);
      for (int i = 0; i < 16; i++) begin
        if (h_entry(i) != h[i]) $display("  h[%0d] %0d expected %0d", i, h_entry(i), h[i]);
      end
    end
    if (d == 0) zero_det_cases++;
    m_seen[k][m_sel]++;

    // results hold until the next start
    for (int i = 0; i < 16; i++) held[i] = h_entry(i);
    repeat (5) @(posedge clk);
    for (int i = 0; i < 16; i++) begin
      if (h_entry(i) != held[i]) begin
        $display("FAIL %s K=%0d: H changed after done", name, k);
        errors++;
        break;
      end
    end

    if (name == "random") begin
      cycles_sum[k] += longint'(cycles);
      cycles_count[k]++;
      if (cycles < cycles_min[k]) cycles_min[k] = cycles;
      if (cycles > cycles_max[k]) cycles_max[k] = cycles;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    running = 1'b0;
    pen_start = 1'b0;
    pen_stop = 1'b0;
    pen_k = '0;
    pen_idx = '0;
    rot_sat_clear = 1'b0;
    ld_wr_en = 1'b0;
    ld_wr_line = '0;
    ld_wr_data = '0;
    for (int k = 0; k < 5; k++) begin
      cycles_min[k]   = TIMEOUT;
      cycles_max[k]   = 0;
      cycles_sum[k]   = 0;
      cycles_count[k] = 0;
      stop_latency[k] = 0;
      for (int m = 0; m < 5; m++) m_seen[k][m] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int k = 2; k <= 4; k++) begin
      for (int n = 0; n < RANDOM_CASES; n++) begin
        make_random(k);
        run_case(k, "random");
      end
      for (int n = 0; n < 4; n++) begin
        make_endfire(k);
        run_case(k, "endfire");
        make_e22_zero(k);
        run_case(k, "e22_zero");
        make_full_scale(k);
        run_case(k, "full_scale");
      end
      make_zero(k);
      run_case(k, "zero");
      for (int n = 0; n < STOP_CASES; n++) begin
        make_random(k);
        run_case(k, "stop", 1 + $urandom_range(k * 350));
        make_random(k);
        run_case(k, "after_stop");
      end
      for (int n = 0; n < 3; n++) begin
        make_random(k);
        reset_case(k, 1 + $urandom_range(k * 350));
        make_random(k);
        run_case(k, "after_reset");
      end
    end

    // entries outside K x K are cleared after a larger K, and K below 2 gives zeros
    for (int k = 3; k >= 0; k--) begin
      make_random(k);
      run_case(k, "smaller_k");
    end

    for (int k = 2; k <= 4; k++) begin
      $display("cycles K=%0d: min %0d mean %0d max %0d over %0d random cases", k, cycles_min[k],
               int'(cycles_sum[k] / longint'(cycles_count[k])), cycles_max[k], cycles_count[k]);
      $display("stop to done at K=%0d: at most %0d cycles", k, stop_latency[k]);
      $display("chosen m at K=%0d: %0d %0d %0d %0d %0d", k, m_seen[k][0], m_seen[k][1],
               m_seen[k][2], m_seen[k][3], m_seen[k][4]);
    end
    if (zero_det_cases == 0) begin
      $display("FAIL no case with d = 0");
      errors++;
    end
    if (errors != 0) begin
      $display("FAIL tb_esp_pen: %0d errors in %0d cases", errors, cases);
      $fatal(1);
    end
    $display("PASS tb_esp_pen: %0d cases", cases);
    $finish;
  end

endmodule
