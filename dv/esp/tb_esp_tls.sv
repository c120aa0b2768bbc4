module tb_esp_tls;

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

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // unit under test
  logic tls_start;
  logic tls_stop;
  logic [EJ_M_W-1:0] tls_m;
  logic [EJ_K_W-1:0] tls_k;
  logic [EJ_K_MAX*EJ_IDX_W-1:0] tls_idx;
  logic tls_done;
  logic [EJ_X_TRACE_W-1:0] tls_trace;
  logic [EJ_Q15_W-1:0] tls_angle;
  logic tls_v_rd_en;
  logic [EJ_IDX_W-1:0] tls_v_rd_line;
  logic tls_v_rd_half;
  logic [EJ_BANKS-1:0] tls_v_rd_keep;
  logic tls_a_wr_en;
  logic tls_a_wr_col;
  logic [EJ_IDX_W-1:0] tls_a_wr_line;
  logic tls_a_wr_half;
  logic [EJ_BANKS-1:0] tls_a_wr_mask;
  logic [EJ_BANKS*EJ_A_W-1:0] tls_a_wr_data;
  logic tls_v_wr_en;
  logic [EJ_IDX_W-1:0] tls_v_wr_line;
  logic tls_v_wr_half;
  logic [EJ_BANKS-1:0] tls_v_wr_mask;
  logic [EJ_BANKS*EJ_V_W-1:0] tls_v_wr_data;
  logic tls_rot_valid;
  logic [EJ_ROT_OP_W-1:0] tls_rot_op;
  logic [EJ_ROT_TAG_W-1:0] tls_rot_tag;
  logic [EJ_ROT_SHIFT_W-1:0] tls_rot_shift;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] tls_rot_a0;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] tls_rot_a1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b0;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b2;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b3;
  logic tls_cor_valid;
  logic [EJ_COR_OP_W-1:0] tls_cor_op;
  logic [EJ_COR_TAG_W-1:0] tls_cor_tag;
  logic tls_cor_gain;
  logic [EJ_COR_W-1:0] tls_cor_x;
  logic [EJ_COR_W-1:0] tls_cor_y;
  logic [EJ_ANG_W-1:0] tls_cor_z;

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

  // testbench loader of the store
  logic busy;
  logic ld_a_wr_en;
  logic ld_v_wr_en;
  logic [EJ_IDX_W-1:0] ld_line;
  logic ld_half;
  logic [EJ_BANKS*EJ_A_W-1:0] ld_a_data;
  logic [EJ_BANKS*EJ_V_W-1:0] ld_v_data;

  ej_esp_tls u_tls (
      .clk               (clk),
      .rst_n             (rst_n),
      .tls_start_i       (tls_start),
      .tls_stop_i        (tls_stop),
      .tls_m_i           (tls_m),
      .tls_k_i           (tls_k),
      .tls_idx_i         (tls_idx),
      .tls_done_o        (tls_done),
      .tls_trace_o       (tls_trace),
      .tls_angle_o       (tls_angle),
      .tls_ms_v_rd_en_o  (tls_v_rd_en),
      .tls_ms_v_rd_line_o(tls_v_rd_line),
      .tls_ms_v_rd_half_o(tls_v_rd_half),
      .tls_ms_v_rd_keep_o(tls_v_rd_keep),
      .ms_v_rd_data_i    (ms_v_rd_data),
      .tls_ms_a_wr_en_o  (tls_a_wr_en),
      .tls_ms_a_wr_col_o (tls_a_wr_col),
      .tls_ms_a_wr_line_o(tls_a_wr_line),
      .tls_ms_a_wr_half_o(tls_a_wr_half),
      .tls_ms_a_wr_mask_o(tls_a_wr_mask),
      .tls_ms_a_wr_data_o(tls_a_wr_data),
      .tls_ms_v_wr_en_o  (tls_v_wr_en),
      .tls_ms_v_wr_line_o(tls_v_wr_line),
      .tls_ms_v_wr_half_o(tls_v_wr_half),
      .tls_ms_v_wr_mask_o(tls_v_wr_mask),
      .tls_ms_v_wr_data_o(tls_v_wr_data),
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
      .rot_valid_i       (rot_valid),
      .rot_acc0_i        (rot_acc0),
      .rot_acc1_i        (rot_acc1),
      .tls_cor_valid_o   (tls_cor_valid),
      .tls_cor_op_o      (tls_cor_op),
      .tls_cor_tag_o     (tls_cor_tag),
      .tls_cor_gain_o    (tls_cor_gain),
      .tls_cor_x_o       (tls_cor_x),
      .tls_cor_y_o       (tls_cor_y),
      .tls_cor_z_o       (tls_cor_z),
      .cor_valid_i       (cor_valid),
      .cor_z_i           (cor_z)
  );

  ej_rot u_rot (
      .clk            (clk),
      .rst_n          (rst_n),
      .rot_valid_i    (tls_rot_valid),
      .rot_op_i       (tls_rot_op),
      .rot_tag_i      (tls_rot_tag),
      .rot_shift_i    (tls_rot_shift),
      .rot_vsat_i     (1'b0),
      .rot_a0_i       (tls_rot_a0),
      .rot_a1_i       (tls_rot_a1),
      .rot_b0_i       (tls_rot_b0),
      .rot_b1_i       (tls_rot_b1),
      .rot_b2_i       (tls_rot_b2),
      .rot_b3_i       (tls_rot_b3),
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
      .cor_valid_i(tls_cor_valid),
      .cor_op_i   (tls_cor_op),
      .cor_tag_i  (tls_cor_tag),
      .cor_gain_i (tls_cor_gain),
      .cor_x_i    (tls_cor_x),
      .cor_y_i    (tls_cor_y),
      .cor_z_i    (tls_cor_z),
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
      .ms_a_wr_en_i    (busy ? tls_a_wr_en : ld_a_wr_en),
      .ms_a_wr_col_i   (busy & tls_a_wr_col),
      .ms_a_wr_line_i  (busy ? tls_a_wr_line : ld_line),
      .ms_a_wr_half_i  (busy ? tls_a_wr_half : ld_half),
      .ms_a_wr_mask_i  (busy ? tls_a_wr_mask : {EJ_BANKS{1'b1}}),
      .ms_a_wr_data_i  (busy ? tls_a_wr_data : ld_a_data),
      .ms_v_rd_en_i    (busy & tls_v_rd_en),
      .ms_v_rd_col_i   (1'b0),
      .ms_v_rd_line_i  (busy ? tls_v_rd_line : '0),
      .ms_v_rd_half_i  (busy & tls_v_rd_half),
      .ms_v_rd_data_o  (ms_v_rd_data),
      .ms_v_wr_en_i    (busy ? tls_v_wr_en : ld_v_wr_en),
      .ms_v_wr_col_i   (1'b0),
      .ms_v_wr_line_i  (busy ? tls_v_wr_line : ld_line),
      .ms_v_wr_half_i  (busy ? tls_v_wr_half : ld_half),
      .ms_v_wr_mask_i  (busy ? tls_v_wr_mask : {EJ_BANKS{1'b1}}),
      .ms_v_wr_data_i  (busy ? tls_v_wr_data : ld_v_data),
      .ms_a_rd_keep_i  ('0),
      .ms_a_rd_off_i   (1'b0),
      .ms_v_rd_keep_i  (busy ? tls_v_rd_keep : '0),
      .ms_v_rd_phase_i (busy & tls_v_rd_en ? EJ_MS_PHASE_ESP_SUB : '0),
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

  // every request output is zero while the unit is idle
  always @(posedge clk) begin
    if (rst_n && !busy) begin
      if (tls_rot_valid || tls_cor_valid || tls_v_rd_en || tls_a_wr_en || tls_v_wr_en ||
          (|tls_rot_a0) || (|tls_rot_a1) || (|tls_rot_b0) || (|tls_rot_b1) || (|tls_rot_b2) ||
          (|tls_rot_b3) || (|tls_rot_op) || (|tls_cor_x) || (|tls_cor_y) || (|tls_v_rd_line) ||
          (|tls_a_wr_mask) || (|tls_v_wr_mask))
        fail($sformatf("request output not zero while idle at %0t", $time));
    end
    if (rst_n && ms_perr_valid) fail($sformatf("parity report at %0t", $time));
  end

  // a store write of the unit and a read of the same word never meet
  always @(posedge clk) begin
    if (busy && tls_v_rd_en && (tls_a_wr_en || tls_v_wr_en))
      fail($sformatf("read and write in one cycle at %0t", $time));
  end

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

  // one run of the unit, compared with the model
  task automatic run(string name, int m, int k, int idx[4], vmat_t v, int stop_after = -1);
    int ag[64];
    int trace;
    int angle1;
    int sat;
    int cycles;
    int sat_start;
    load_store(v);
    ej_dpi_esp_tls(m, k, idx, v, ag, trace, angle1, sat);
    @(negedge clk);
    rot_sat_clear = 1'b1;
    @(negedge clk);
    rot_sat_clear = 1'b0;
    sat_start = rot_sat_count;
    busy = 1'b1;
    tls_m = m[EJ_M_W-1:0];
    tls_k = k[EJ_K_W-1:0];
    for (int c = 0; c < EJ_K_MAX; c++) tls_idx[c*EJ_IDX_W+:EJ_IDX_W] = idx[c][EJ_IDX_W-1:0];
    tls_start = 1'b1;
    @(negedge clk);
    tls_start = 1'b0;
    tls_m = '0;
    tls_k = '0;
    tls_idx = '0;
    cycles = 0;
    while (!tls_done && cycles < 4000) begin
      if (stop_after >= 0 && cycles == stop_after) tls_stop = 1'b1;
      @(negedge clk);
      cycles++;
    end
    tls_stop = 1'b0;
    jobs++;
    check(tls_done, $sformatf("%s: no done after %0d cycles", name, cycles));
    @(negedge clk);
    busy = 1'b0;
    repeat (2) @(negedge clk);
    check(!rot_valid && !cor_valid, $sformatf("%s: results after done", name));
    if (stop_after >= 0) begin
      $display("%s: M=%0d K=%0d stopped after %0d cycles", name, m, k, cycles);
      return;
    end
    cycles_total += cycles;
    check(int'(rot_sat_count) - sat_start == sat, $sformatf("%s: sat %0d, model %0d", name,
                                                            int'(rot_sat_count) - sat_start, sat));
    check(int'(tls_trace) == trace, $sformatf("%s: trace %0d, model %0d", name, tls_trace, trace));
    if (k == 1) begin
      check(int'(signed'(tls_angle)) == angle1, $sformatf(
            "%s: angle %0d, model %0d", name, signed'(tls_angle), angle1));
    end else begin
      for (int i = 0; i < 2 * k; i++)
      for (int j = 0; j < 2 * k; j++) begin
        check(store_a(i, j) == ag[8*i+j], $sformatf(
              "%s: AG[%0d][%0d] %0d, model %0d", name, i, j, store_a(i, j), ag[8*i+j]));
        check(store_v(i, j) == ((i == j) ? 1048575 : 0), $sformatf(
              "%s: V[%0d][%0d] %0d after the identity", name, i, j, store_v(i, j)));
      end
    end
    $display("%s: M=%0d K=%0d idx %0d %0d %0d %0d, %0d cycles, trace %0d, sat %0d", name, m, k,
             idx[0], idx[1], idx[2], idx[3], cycles, trace, sat);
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

  initial begin
    int seed;
    int idx[4];
    vmat_t v;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tls_start = 1'b0;
    tls_stop = 1'b0;
    tls_m = '0;
    tls_k = '0;
    tls_idx = '0;
    busy = 1'b0;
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
        run($sformatf("random_m%0d_k%0d", m, k), m, k, idx, v);
      end
    end

    // the signal columns at the top of the index range and in reverse order
    for (int m = 9; m <= 16; m += 7) begin
      v = random_v(m);
      idx = '{m - 1, m - 2, 0, 7};
      run($sformatf("high_idx_m%0d", m), m, 4, idx, v);
    end

    // columns of the identity, an exact V
    for (int i = 0; i < 256; i++) v[i] = (i / 16 == i % 16) ? 1048575 : 0;
    idx = '{3, 0, 2, 1};
    run("identity_m4", 4, 3, idx, v);
    idx = '{15, 8, 7, 0};
    run("identity_m16", 16, 4, idx, v);

    // two columns of one source pair direction, a near-zero x and y for K = 1
    for (int i = 0; i < 256; i++) v[i] = 0;
    for (int r = 0; r < 8; r++) v[16*r] = (r % 2 == 0) ? 370727 : -370727;
    idx = '{0, 1, 2, 3};
    run("alternating_k1", 8, 1, idx, v);
    for (int i = 0; i < 256; i++) v[i] = 0;
    idx = '{5, 1, 2, 3};
    run("zero_column_k1", 8, 1, idx, v);

    // random seeds over the whole range
    for (int n = 0; n < 40; n++) begin
      automatic int m = $urandom_range(4, 16);
      automatic int k = $urandom_range(1, m - 1 < 4 ? m - 1 : 4);
      v = random_v(m);
      pick_idx(m, k, idx);
      run($sformatf("random%0d", n), m, k, idx, v);
    end

    // a stop at a pass boundary, then a full run from the state it leaves
    v = random_v(12);
    pick_idx(12, 3, idx);
    run("stop_early", 12, 3, idx, v, 5);
    run("stop_late", 12, 3, idx, v, 150);
    run("after_stop", 12, 3, idx, v);

    $display("%s: %0d runs, %0d checks, %0d failures, %0d cycles", fails == 0 ? "PASS" : "FAIL",
             jobs, checks, fails, cycles_total);
    foreach (fail_log[i]) $display("  %s", fail_log[i]);
    if (fails != 0) $fatal(1, "test-esp-tls failed");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "timeout");
  end

endmodule
