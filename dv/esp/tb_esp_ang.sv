module tb_esp_ang;

  `include "ej_defs.vh"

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

  localparam int RANDOM_CASES = 3000;
  localparam int JOB_TIMEOUT = 400;
  // one angle in flight through the cordic and its request register
  localparam int STOP_LIMIT = 30;
  localparam int QUIET_CYCLES = 30;
  localparam int STOP_EVERY = 9;
  localparam int NEAR_END = 32000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // unit under test
  logic ang_start;
  logic ang_stop;
  logic [EJ_K_W-1:0] ang_k;
  logic [2:0] ang_m;
  logic [5:0] ang_q;
  logic [EJ_A_W-1:0] ang_d;
  logic [EJ_K_MAX*EJ_A_W-1:0] ang_nu;
  logic [EJ_K_W-1:0] ang_count;
  logic ang_done;
  logic [EJ_K_MAX*EJ_Q15_W-1:0] ang_angle;
  logic [EJ_K_W-1:0] ang_nang;
  logic ang_cor_valid;
  logic [EJ_COR_OP_W-1:0] ang_cor_op;
  logic [EJ_COR_TAG_W-1:0] ang_cor_tag;
  logic ang_cor_gain;
  logic [EJ_COR_W-1:0] ang_cor_x;
  logic [EJ_COR_W-1:0] ang_cor_y;
  logic [EJ_ANG_W-1:0] ang_cor_z;

  // cordic
  logic cor_req_valid;
  logic [EJ_COR_OP_W-1:0] cor_req_op;
  logic [EJ_COR_TAG_W-1:0] cor_req_tag;
  logic cor_req_gain;
  logic [EJ_COR_W-1:0] cor_req_x;
  logic [EJ_COR_W-1:0] cor_req_y;
  logic [EJ_ANG_W-1:0] cor_req_z;
  logic cor_valid;
  logic [EJ_COR_TAG_W-1:0] cor_tag;
  logic [EJ_COR_W-1:0] cor_x;
  logic [EJ_COR_W-1:0] cor_y;
  logic [EJ_ANG_W-1:0] cor_z;
  logic [EJ_COR_SHIFT_W-1:0] cor_shift;

  ej_esp_ang u_ang (
      .clk(clk),
      .rst_n(rst_n),
      .ang_start_i(ang_start),
      .ang_stop_i(ang_stop),
      .ang_k_i(ang_k),
      .ang_m_i(ang_m),
      .ang_q_i(ang_q),
      .ang_d_i(ang_d),
      .ang_nu_i(ang_nu),
      .ang_count_i(ang_count),
      .ang_done_o(ang_done),
      .ang_angle_o(ang_angle),
      .ang_nang_o(ang_nang),
      .ang_cor_valid_o(ang_cor_valid),
      .ang_cor_op_o(ang_cor_op),
      .ang_cor_tag_o(ang_cor_tag),
      .ang_cor_gain_o(ang_cor_gain),
      .ang_cor_x_o(ang_cor_x),
      .ang_cor_y_o(ang_cor_y),
      .ang_cor_z_o(ang_cor_z),
      .cor_valid_i(cor_valid),
      .cor_tag_i(cor_tag),
      .cor_x_i(cor_x),
      .cor_y_i(cor_y),
      .cor_z_i(cor_z)
  );

  // the request register that ej_top places after its cordic owner multiplexer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_req_valid <= 1'b0;
      cor_req_op <= '0;
      cor_req_tag <= '0;
      cor_req_gain <= 1'b0;
      cor_req_x <= '0;
      cor_req_y <= '0;
      cor_req_z <= '0;
    end else begin
      cor_req_valid <= ang_cor_valid;
      cor_req_op <= ang_cor_op;
      cor_req_tag <= ang_cor_tag;
      cor_req_gain <= ang_cor_gain;
      cor_req_x <= ang_cor_x;
      cor_req_y <= ang_cor_y;
      cor_req_z <= ang_cor_z;
    end
  end

  ej_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .cor_valid_i(cor_req_valid),
      .cor_op_i(cor_req_op),
      .cor_tag_i(cor_req_tag),
      .cor_gain_i(cor_req_gain),
      .cor_x_i(cor_req_x),
      .cor_y_i(cor_req_y),
      .cor_z_i(cor_req_z),
      .cor_valid_o(cor_valid),
      .cor_tag_o(cor_tag),
      .cor_x_o(cor_x),
      .cor_y_o(cor_y),
      .cor_z_o(cor_z),
      .cor_shift_o(cor_shift)
  );

  int   failed;
  int   checks;
  int   cases;
  int   near_end;
  logic running;

  task automatic fail(string message);
    failed++;
    if (failed <= 30) $display("MISMATCH %s", message);
  endtask

  function automatic int angle_code(int e);
    return int'($signed(ang_angle[e*EJ_Q15_W+:EJ_Q15_W]));
  endfunction

  // an idle unit drives no request
  always @(posedge clk) begin
    if (rst_n && !running) begin
      if (ang_cor_valid || ang_cor_op != '0 || ang_cor_tag != '0 || ang_cor_gain ||
          ang_cor_x != '0 || ang_cor_y != '0 || ang_cor_z != '0) begin
        fail("cordic request while idle");
      end
    end
  end

  // a 24-bit code of random magnitude
  function automatic int random_code(int top);
    int value;
    value = int'($urandom_range(32'((1 << top) - 1), 0)) >> $urandom_range(top, 0);
    return $urandom_range(1, 0) == 1 ? -value : value;
  endfunction

  task automatic run(string name, int k, int m, int q, int d, int nu[4], int count, int stop_at);
    int   cycles;
    int   stop_cycle;
    logic seen_stop;
    @(negedge clk);
    ang_start = 1'b1;
    ang_k = EJ_K_W'(k);
    ang_m = 3'(m);
    ang_q = 6'(q);
    ang_d = EJ_A_W'(d);
    for (int e = 0; e < EJ_K_MAX; e++) ang_nu[e*EJ_A_W+:EJ_A_W] = EJ_A_W'(nu[e]);
    ang_count = EJ_K_W'(count);
    running   = 1'b1;
    @(negedge clk);
    ang_start = 1'b0;
    cycles = 1;
    seen_stop = 1'b0;
    stop_cycle = 0;
    while (!ang_done && cycles < JOB_TIMEOUT) begin
      if (stop_at >= 0 && cycles == stop_at) begin
        ang_stop   = 1'b1;
        seen_stop  = 1'b1;
        stop_cycle = cycles;
      end
      @(negedge clk);
      cycles++;
    end
    running  = 1'b0;
    ang_stop = 1'b0;
    ang_k = '0;
    ang_m = '0;
    ang_q = '0;
    ang_d = '0;
    ang_nu = '0;
    ang_count = '0;
    if (!ang_done) begin
      fail($sformatf("%s: no done within %0d cycles", name, JOB_TIMEOUT));
    end else if (seen_stop) begin
      checks++;
      if (cycles - stop_cycle > STOP_LIMIT) begin
        fail($sformatf("%s: done %0d cycles after the stop", name, cycles - stop_cycle));
      end
    end
    repeat (QUIET_CYCLES) begin
      @(negedge clk);
      if (cor_valid) fail($sformatf("%s: result after done", name));
    end
  endtask

  task automatic check(string name, int k, int m, int q, int d, int nu[4], int count);
    int   angle [4];
    int   nang;
    logic match;
    ej_dpi_esp_ang(k, m, q, d, nu, count, angle, nang);
    run(name, k, m, q, d, nu, count, -1);
    match = int'(ang_nang) == nang;
    for (int e = 0; e < EJ_K_MAX; e++) begin
      match &= angle_code(e) == angle[e];
      if (angle[e] >= NEAR_END || angle[e] <= -NEAR_END) near_end++;
    end
    checks++;
    cases++;
    if (!match) begin
      fail($sformatf(
           "%s K %0d m %0d q %0d d %0d nu %0d %0d %0d %0d count %0d",
           name,
           k,
           m,
           q,
           d,
           nu[0],
           nu[1],
           nu[2],
           nu[3],
           count
           ));
      if (failed <= 30) begin
        $display("  angle %0d %0d %0d %0d / %0d %0d %0d %0d nang %0d/%0d", angle_code(0),
                 angle_code(1), angle_code(2), angle_code(3), angle[0], angle[1], angle[2],
                 angle[3], ang_nang, nang);
      end
    end
  endtask

  initial begin
    int nu[4];
    int k;
    int m;
    int q;
    int d;
    int count;
    int stopped;
    int seed;

    failed = 0;
    checks = 0;
    near_end = 0;
    running = 1'b0;
    ang_start = 1'b0;
    ang_stop = 1'b0;
    ang_k = '0;
    ang_m = '0;
    ang_q = '0;
    ang_d = '0;
    ang_nu = '0;
    ang_count = '0;
    cases = 0;
    stopped = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // d = 0, and d = nu = 0, at every rotation
    for (k = 2; k <= EJ_K_MAX; k++) begin
      for (m = 0; m <= k; m++) begin
        nu = '{300000, -300000, 0, 5};
        check("d_zero", k, m, 3, 0, nu, k);
        nu = '{0, 0, 0, 0};
        check("d_nu_zero", k, m, -2, 0, nu, k);
      end
    end

    // signs of d and q, and the extremes of both codes
    nu = '{262144, -524288, 1, -1};
    check("d_negative", 4, 1, 2, -70000, nu, 4);
    check("d_positive", 4, 4, 2, 70000, nu, 4);
    nu = '{8388607, -8388608, 100, -100};
    check("nu_extreme", 4, 2, 0, 1 << 20, nu, 4);
    check("d_most_negative", 4, 3, 0, -8388608, nu, 4);
    check("d_most_positive", 4, 0, 5, 8388607, nu, 4);
    for (q = -32; q < 32; q++) begin
      nu = '{random_code(23), random_code(23), random_code(23), random_code(23)};
      check("q_sweep", 4, (q + 32) % 5, q, random_code(23), nu, 4);
      check("q_small_d", 3, (q + 32) % 4, q, random_code(4), nu, 3);
    end

    // wrap-around at u near +-1: PHI_m of 90 degrees with nu / d large of either sign
    for (int e = 0; e < 12; e++) begin
      d  = 1 + int'($urandom_range(40, 0));
      nu = '{524287 - e, 524288 + e * 3, -524287 + e, 300000};
      check("wrap", 3, 2, 0, d, nu, 3);
      check("wrap_neg_d", 3, 2, 1, -d, nu, 3);
    end

    // ties, and fewer angles than K
    nu = '{123456, 123456, -7, -7};
    check("tie", 4, 1, 4, 99999, nu, 4);
    nu = '{-400000, 2000, 0, 0};
    check("fewer", 4, 2, 1, 300000, nu, 3);
    check("one_left", 2, 1, 1, -300000, nu, 1);

    // random codes in the ranges the pencil gives, and stops
    for (int e = 0; e < RANDOM_CASES; e++) begin
      k = $urandom_range(EJ_K_MAX, 2);
      m = $urandom_range(k, 0);
      q = $urandom_range(9, 0) == 0 ? $urandom_range(63, 0) - 32 : $urandom_range(21, 0) - 3;
      d = random_code(21);
      foreach (nu[i]) nu[i] = random_code(22);
      count = $urandom_range(3, 0) == 0 ? $urandom_range(k, 1) : k;
      for (int i = count; i < EJ_K_MAX; i++) nu[i] = 0;
      if (e % STOP_EVERY == 0) begin
        run("stopped", k, m, q, d, nu, count, $urandom_range(12, 1));
        stopped++;
      end
      check("random", k, m, q, d, nu, count);
    end

    if (near_end == 0) fail("no angle near +-1");
    $display("tb_esp_ang: %0d cases, %0d stopped, %0d angles near +-1", cases, stopped, near_end);
    if (failed == 0) $display("PASS tb_esp_ang: %0d checks", checks);
    else $display("FAIL tb_esp_ang: %0d of %0d checks failed", failed, checks);
    $finish;
  end

endmodule
