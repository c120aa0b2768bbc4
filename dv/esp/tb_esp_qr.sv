module tb_esp_qr;

  `include "ej_defs.vh"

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

  localparam int JOB_TIMEOUT = 20000;
  // one givens rotation and a lane pass, with the cordic request register
  localparam int STOP_LIMIT = 64;
  localparam int QUIET_CYCLES = 40;
  localparam int OMC_LIMIT = 153616;
  localparam int STOP_EVERY = 7;
  localparam int RESET_EVERY = 50;
  localparam int TURN_PLUS = 1;
  localparam int TURN_MINUS = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // unit under test
  logic qr_start;
  logic qr_stop;
  logic [EJ_K_W-1:0] qr_k;
  logic [16*EJ_A_W-1:0] qr_h;

  // registers of H, held by ej_esp_pen in the block
  logic [16*EJ_A_W-1:0] qr_matrix;
  logic [16*EJ_A_W-1:0] qr_matrix_next;

  logic qr_done;
  logic [EJ_K_MAX*EJ_A_W-1:0] qr_nu;
  logic [EJ_K_W-1:0] qr_count;
  logic [EJ_ESP_QR_W-1:0] qr_steps;
  logic qr_cap;
  logic qr_fewer;
  logic qr_rot_valid;
  logic [EJ_ROT_OP_W-1:0] qr_rot_op;
  logic [EJ_ROT_TAG_W-1:0] qr_rot_tag;
  logic [EJ_ROT_SHIFT_W-1:0] qr_rot_shift;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] qr_rot_a0;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] qr_rot_a1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b0;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b2;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b3;
  logic qr_cor_valid;
  logic [EJ_COR_OP_W-1:0] qr_cor_op;
  logic [EJ_COR_TAG_W-1:0] qr_cor_tag;
  logic qr_cor_gain;
  logic [EJ_COR_W-1:0] qr_cor_x;
  logic [EJ_COR_W-1:0] qr_cor_y;
  logic [EJ_ANG_W-1:0] qr_cor_z;

  // lanes and cordic
  logic rot_sat_clear;
  logic rot_valid;
  logic [EJ_ROT_TAG_W-1:0] rot_tag;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r0;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r1;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc0;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc1;
  logic [EJ_SAT_W-1:0] rot_sat_count;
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

  always @(posedge clk) qr_matrix <= qr_start ? qr_h : qr_matrix_next;

  ej_esp_qr u_qr (
      .clk(clk),
      .rst_n(rst_n),
      .qr_start_i(qr_start),
      .qr_stop_i(qr_stop),
      .qr_k_i(qr_k),
      .qr_h_i(qr_matrix),
      .qr_h_o(qr_matrix_next),
      .qr_done_o(qr_done),
      .qr_nu_o(qr_nu),
      .qr_count_o(qr_count),
      .qr_steps_o(qr_steps),
      .qr_cap_o(qr_cap),
      .qr_fewer_o(qr_fewer),
      .qr_rot_valid_o(qr_rot_valid),
      .qr_rot_op_o(qr_rot_op),
      .qr_rot_tag_o(qr_rot_tag),
      .qr_rot_shift_o(qr_rot_shift),
      .qr_rot_a0_o(qr_rot_a0),
      .qr_rot_a1_o(qr_rot_a1),
      .qr_rot_b0_o(qr_rot_b0),
      .qr_rot_b1_o(qr_rot_b1),
      .qr_rot_b2_o(qr_rot_b2),
      .qr_rot_b3_o(qr_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1),
      .qr_cor_valid_o(qr_cor_valid),
      .qr_cor_op_o(qr_cor_op),
      .qr_cor_tag_o(qr_cor_tag),
      .qr_cor_gain_o(qr_cor_gain),
      .qr_cor_x_o(qr_cor_x),
      .qr_cor_y_o(qr_cor_y),
      .qr_cor_z_o(qr_cor_z),
      .cor_valid_i(cor_valid),
      .cor_tag_i(cor_tag),
      .cor_x_i(cor_x),
      .cor_y_i(cor_y),
      .cor_z_i(cor_z)
  );

  ej_rot u_rot (
      .clk(clk),
      .rst_n(rst_n),
      .rot_valid_i(qr_rot_valid),
      .rot_op_i(qr_rot_op),
      .rot_tag_i(qr_rot_tag),
      .rot_shift_i(qr_rot_shift),
      .rot_vsat_i(1'b0),
      .rot_a0_i(qr_rot_a0),
      .rot_a1_i(qr_rot_a1),
      .rot_b0_i(qr_rot_b0),
      .rot_b1_i(qr_rot_b1),
      .rot_b2_i(qr_rot_b2),
      .rot_b3_i(qr_rot_b3),
      .rot_sat_clear_i(rot_sat_clear),
      .rot_valid_o(rot_valid),
      .rot_tag_o(rot_tag),
      .rot_r0_o(rot_r0),
      .rot_r1_o(rot_r1),
      .rot_acc0_o(rot_acc0),
      .rot_acc1_o(rot_acc1),
      .rot_sat_count_o(rot_sat_count)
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
      cor_req_valid <= qr_cor_valid;
      cor_req_op <= qr_cor_op;
      cor_req_tag <= qr_cor_tag;
      cor_req_gain <= qr_cor_gain;
      cor_req_x <= qr_cor_x;
      cor_req_y <= qr_cor_y;
      cor_req_z <= qr_cor_z;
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
  logic running;

  task automatic fail(string message);
    failed++;
    if (failed <= 30) $display("MISMATCH %s", message);
  endtask

  function automatic int code(logic [EJ_A_W-1:0] value);
    return int'($signed(value));
  endfunction

  // every rotation stays within the 1 - cos range of the lanes
  always @(posedge clk) begin
    if (rst_n && qr_rot_valid && qr_rot_op == EJ_ROT_OP_ROTATE) begin
      for (int lane = 0; lane < EJ_LANES; lane++) begin
        if (int'(qr_rot_b0[lane*EJ_LANE_B_W+:EJ_LANE_B_W]) > OMC_LIMIT) begin
          fail($sformatf(
               "lane %0d 1 - cos operand %0d above %0d",
               lane,
               qr_rot_b0[lane*EJ_LANE_B_W+:EJ_LANE_B_W],
               OMC_LIMIT
               ));
        end
      end
    end
  end

  // an idle unit drives no request
  always @(posedge clk) begin
    if (rst_n && !running) begin
      if (qr_rot_valid || qr_rot_op != '0 || qr_rot_tag != '0 || qr_rot_shift != '0 ||
          qr_rot_a0 != '0 || qr_rot_a1 != '0 || qr_rot_b0 != '0 || qr_rot_b1 != '0 ||
          qr_rot_b2 != '0 || qr_rot_b3 != '0) begin
        fail("lane request while idle");
      end
      if (qr_cor_valid || qr_cor_op != '0 || qr_cor_tag != '0 || qr_cor_gain ||
          qr_cor_x != '0 || qr_cor_y != '0 || qr_cor_z != '0) begin
        fail("cordic request while idle");
      end
    end
  end

  // rotations seen, for the coverage of the directed cases
  int turns_plus;
  int turns_minus;
  int turns_none;
  int identities;

  always @(posedge clk) begin
    if (rst_n && u_qr.u_givens.giv_done_o) begin
      if (u_qr.u_givens.giv_identity_o) identities++;
      else if (int'(u_qr.u_givens.giv_turn_o) == TURN_PLUS) turns_plus++;
      else if (int'(u_qr.u_givens.giv_turn_o) == TURN_MINUS) turns_minus++;
      else turns_none++;
    end
  end

  // one job; stop_at >= 0 raises the stop that many cycles after the start
  task automatic run(string name, int k, int h[16], int stop_at, output int cycles);
    logic seen_stop;
    int   stop_cycle;
    @(negedge clk);
    rot_sat_clear = 1'b1;
    @(negedge clk);
    rot_sat_clear = 1'b0;
    qr_start = 1'b1;
    qr_k = EJ_K_W'(k);
    for (int e = 0; e < 16; e++) qr_h[e*EJ_A_W+:EJ_A_W] = EJ_A_W'(h[e]);
    running = 1'b1;
    @(negedge clk);
    qr_start = 1'b0;
    qr_h = '0;
    qr_k = '0;
    cycles = 1;
    seen_stop = 1'b0;
    stop_cycle = 0;
    while (!qr_done && cycles < JOB_TIMEOUT) begin
      if (stop_at >= 0 && cycles == stop_at) begin
        qr_stop = 1'b1;
        seen_stop = 1'b1;
        stop_cycle = cycles;
      end
      @(negedge clk);
      cycles++;
    end
    running = 1'b0;
    if (!qr_done) begin
      fail($sformatf("%s: no done within %0d cycles", name, JOB_TIMEOUT));
      return;
    end
    if (seen_stop) begin
      checks++;
      if (cycles - stop_cycle > STOP_LIMIT) begin
        fail($sformatf("%s: done %0d cycles after the stop", name, cycles - stop_cycle));
      end
    end
    qr_stop = 1'b0;
  endtask

  // a reset in mid-job clears the requests while it is asserted, and the next job runs normally
  task automatic reset_during(string name, int k, int h[16]);
    @(negedge clk);
    qr_start = 1'b1;
    qr_k = EJ_K_W'(k);
    for (int e = 0; e < 16; e++) qr_h[e*EJ_A_W+:EJ_A_W] = EJ_A_W'(h[e]);
    running = 1'b1;
    @(negedge clk);
    qr_start = 1'b0;
    qr_h = '0;
    qr_k = '0;
    repeat ($urandom_range(300, 1)) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    checks++;
    if (qr_rot_valid || qr_cor_valid || qr_done) fail($sformatf("%s: request in reset", name));
    running = 1'b0;
    rst_n   = 1'b1;
  endtask

  // nothing the unit asked for may still arrive after its done
  task automatic quiet(string name);
    repeat (QUIET_CYCLES) begin
      @(negedge clk);
      if (rot_valid || cor_valid) fail($sformatf("%s: result after done", name));
    end
  endtask

  task automatic compare(string name, int k, int h[16]);
    int nu[4];
    int count;
    int steps;
    int cap;
    int fewer;
    int sat;
    logic match;
    ej_dpi_esp_qr(k, h, nu, count, steps, cap, fewer, sat);
    @(negedge clk);
    @(negedge clk);
    match = 1'b1;
    for (int e = 0; e < EJ_K_MAX; e++) match &= code(qr_nu[e*EJ_A_W+:EJ_A_W]) == nu[e];
    match &= int'(qr_count) == count && int'(qr_steps) == steps;
    match &= int'(qr_cap) == cap && int'(qr_fewer) == fewer;
    match &= int'(rot_sat_count) == sat;
    checks++;
    if (!match) begin
      fail($sformatf("%s K %0d", name, k));
      if (failed <= 30) begin
        $display("  nu    %0d %0d %0d %0d / %0d %0d %0d %0d", code(qr_nu[0+:EJ_A_W]), code(
                 qr_nu[EJ_A_W+:EJ_A_W]), code(qr_nu[2*EJ_A_W+:EJ_A_W]), code(
                 qr_nu[3*EJ_A_W+:EJ_A_W]), nu[0], nu[1], nu[2], nu[3]);
        $display("  count %0d/%0d steps %0d/%0d cap %0d/%0d fewer %0d/%0d sat %0d/%0d", qr_count,
                 count, qr_steps, steps, qr_cap, cap, qr_fewer, fewer, rot_sat_count, sat);
      end
    end
  endtask

  initial begin
    string path;
    string name;
    int fd;
    int k;
    int h[16];
    int cycles;
    int cases;
    int stopped;
    int resets;
    int capped;
    int complex_pairs;
    int k2_jobs;
    real k2_sum_steps;
    real k2_sum_cycles;
    real k2_sum_ss;
    real k2_sum_sc;
    real k2_slope;
    int k4_jobs;
    int k4_cycles;
    int k4_max;
    int steps_max;
    int noisy_steps[5];
    int noisy_capped;

    failed = 0;
    checks = 0;
    running = 1'b0;
    qr_start = 1'b0;
    qr_stop = 1'b0;
    qr_k = '0;
    qr_h = '0;
    rot_sat_clear = 1'b0;
    turns_plus = 0;
    turns_minus = 0;
    turns_none = 0;
    identities = 0;
    cases = 0;
    stopped = 0;
    resets = 0;
    capped = 0;
    complex_pairs = 0;
    k2_jobs = 0;
    k2_sum_steps = 0.0;
    k2_sum_cycles = 0.0;
    k2_sum_ss = 0.0;
    k2_sum_sc = 0.0;
    k4_jobs = 0;
    k4_cycles = 0;
    k4_max = 0;
    steps_max = 0;
    noisy_steps = '{0, 0, 0, 0, 0};
    noisy_capped = 0;

    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL tb_esp_qr: no +cases file");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_esp_qr: cannot open %s", path);
      $finish;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    while (!$feof(
        fd
    )) begin
      int fields;
      fields = $fscanf(fd, "%s %d", name, k);
      if (fields <= 0) break;
      for (int e = 0; e < 16; e++) fields += $fscanf(fd, "%d", h[e]);
      if (fields != 18 || k < 1 || k > EJ_K_MAX) begin
        $display("FAIL tb_esp_qr: unreadable case after %0d cases", cases);
        $finish;
      end
      cases++;

      // some jobs are first stopped part-way, which must leave nothing behind
      if (cases % STOP_EVERY == 0) begin
        run(name, k, h, $urandom_range(400, 1), cycles);
        quiet(name);
        stopped++;
      end

      if (cases % RESET_EVERY == 0) begin
        reset_during(name, k, h);
        resets++;
      end

      run(name, k, h, -1, cycles);
      compare(name, k, h);
      quiet(name);
      if (name.substr(0, 4) == "equal" || name.substr(0, 3) == "cap_") begin
        $display("tb_esp_qr: %s K %0d steps %0d count %0d cap %0d fewer %0d, %0d cycles", name, k,
                 qr_steps, qr_count, qr_cap, qr_fewer, cycles);
      end

      if (qr_cap) capped++;
      if (qr_fewer) complex_pairs++;
      if (int'(qr_steps) > steps_max) steps_max = int'(qr_steps);
      if (name.substr(0, 2) == "snr") begin
        if (int'(qr_steps) > noisy_steps[k]) noisy_steps[k] = int'(qr_steps);
        if (qr_cap) noisy_capped++;
      end
      if (k == 2) begin
        k2_jobs++;
        k2_sum_steps += real'(qr_steps);
        k2_sum_cycles += real'(cycles);
        k2_sum_ss += real'(qr_steps) * real'(qr_steps);
        k2_sum_sc += real'(qr_steps) * real'(cycles);
      end
      if (k == 4) begin
        k4_jobs++;
        k4_cycles += cycles;
        if (cycles > k4_max) k4_max = cycles;
      end
    end
    $fclose(fd);

    // the directed cases must have reached what they were written for
    if (cases == 0) fail("no cases");
    if (capped == 0) fail("no job reached the step cap");
    if (complex_pairs == 0) fail("no complex pair");
    if (turns_plus == 0 || turns_minus == 0) fail("a quarter turn direction was never taken");
    if (identities == 0 || turns_none == 0) fail("no identity rotation or none without a turn");

    k2_slope = (k2_jobs * k2_sum_sc - k2_sum_steps * k2_sum_cycles) /
        (k2_jobs * k2_sum_ss - k2_sum_steps * k2_sum_steps);
    $display(
        "tb_esp_qr: %0d cases, %0d stopped, %0d reset, %0d at the cap, %0d with a complex pair, most steps %0d",
        cases, stopped, resets, capped, complex_pairs, steps_max);
    $display("tb_esp_qr: rotations %0d with +90, %0d with -90, %0d without a turn, %0d identity",
             turns_plus, turns_minus, turns_none, identities);
    $display(
        "tb_esp_qr: pencils at 20 and 40 dB, most steps %0d, %0d and %0d at K = 2, 3 and 4, %0d at the cap",
        noisy_steps[2], noisy_steps[3], noisy_steps[4], noisy_capped);
    $display("tb_esp_qr: K = 2 %.1f cycles per QR step, mean job %.1f cycles", k2_slope,
             k2_sum_cycles / k2_jobs);
    $display("tb_esp_qr: K = 4 mean job %.1f cycles, longest %0d", real'(k4_cycles) / k4_jobs,
             k4_max);
    if (failed == 0) $display("PASS tb_esp_qr: %0d checks", checks);
    else $display("FAIL tb_esp_qr: %0d of %0d checks failed", failed, checks);
    $finish;
  end

endmodule
