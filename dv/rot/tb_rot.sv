module tb_rot;

  `include "ej_defs.vh"

  parameter int LANES = EJ_LANES;

  import "DPI-C" function void ej_dpi_lane(
    input int op,
    input int shift,
    input int vsat,
    input int a0,
    input int a1,
    input int b0,
    input int b1,
    input int b2,
    input int b3,
    inout longint acc0,
    inout longint acc1,
    output int r0,
    output int r1,
    output int sat
  );

  localparam int RANDOM_REQUESTS = 60000;
  // enough saturating requests to pin the count at its maximum
  localparam int STICK_REQUESTS = 33600 / LANES;
  localparam int DRAIN_LIMIT = 100;
  localparam int SAT_MAX = (1 << EJ_SAT_W) - 1;

  typedef struct {
    logic [EJ_ROT_TAG_W-1:0] tag;
    int op;
    int r0[LANES];
    int r1[LANES];
    longint acc0[LANES];
    longint acc1[LANES];
    int sat;
  } result_t;

  logic clk;
  logic rst_n;
  logic rot_valid_i;
  logic [EJ_ROT_OP_W-1:0] rot_op_i;
  logic [EJ_ROT_TAG_W-1:0] rot_tag_i;
  logic [EJ_ROT_SHIFT_W-1:0] rot_shift_i;
  logic rot_vsat_i;
  logic [LANES*EJ_LANE_A_W-1:0] rot_a0_i;
  logic [LANES*EJ_LANE_A_W-1:0] rot_a1_i;
  logic [LANES*EJ_LANE_B_W-1:0] rot_b0_i;
  logic [LANES*EJ_LANE_B_W-1:0] rot_b1_i;
  logic [LANES*EJ_LANE_B_W-1:0] rot_b2_i;
  logic [LANES*EJ_LANE_B_W-1:0] rot_b3_i;
  logic rot_sat_clear_i;
  logic rot_valid_o;
  logic [EJ_ROT_TAG_W-1:0] rot_tag_o;
  logic [LANES*EJ_A_W-1:0] rot_r0_o;
  logic [LANES*EJ_A_W-1:0] rot_r1_o;
  logic [LANES*EJ_ACC_W-1:0] rot_acc0_o;
  logic [LANES*EJ_ACC_W-1:0] rot_acc1_o;
  logic [EJ_SAT_W-1:0] rot_sat_count_o;

  ej_rot #(
      .LANES(LANES)
  ) u_rot (
      .clk(clk),
      .rst_n(rst_n),
      .rot_valid_i(rot_valid_i),
      .rot_op_i(rot_op_i),
      .rot_tag_i(rot_tag_i),
      .rot_shift_i(rot_shift_i),
      .rot_vsat_i(rot_vsat_i),
      .rot_a0_i(rot_a0_i),
      .rot_a1_i(rot_a1_i),
      .rot_b0_i(rot_b0_i),
      .rot_b1_i(rot_b1_i),
      .rot_b2_i(rot_b2_i),
      .rot_b3_i(rot_b3_i),
      .rot_sat_clear_i(rot_sat_clear_i),
      .rot_valid_o(rot_valid_o),
      .rot_tag_o(rot_tag_o),
      .rot_r0_o(rot_r0_o),
      .rot_r1_o(rot_r1_o),
      .rot_acc0_o(rot_acc0_o),
      .rot_acc1_o(rot_acc1_o),
      .rot_sat_count_o(rot_sat_count_o)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  result_t pending[$];
  longint model_acc0[LANES];
  longint model_acc1[LANES];
  logic [EJ_ROT_TAG_W-1:0] next_tag;
  int expected_count;
  int passed;
  int failed;
  int sent;
  int max_count_seen;

  function automatic int signed_value(int value, int width);
    return (value << (32 - width)) >>> (32 - width);
  endfunction

  function automatic int random_a();
    return signed_value(int'($urandom), EJ_LANE_A_W) >>> $urandom_range(23, 0);
  endfunction

  function automatic int random_b();
    return signed_value(int'($urandom), EJ_LANE_B_W) >>> $urandom_range(17, 0);
  endfunction

  task automatic fail(string message);
    failed++;
    if (failed <= 20) $display("MISMATCH %s", message);
  endtask

  // one cycle: check what the design shows, then drive the next request
  task automatic cycle(logic valid, int op, int shift, int vsat, int a0[LANES], int a1[LANES],
                       int b0[LANES], int b1[LANES], int b2[LANES], int b3[LANES], logic clear);
    result_t expected;
    result_t request;
    int result_sat;
    @(negedge clk);

    if (rot_sat_count_o == EJ_SAT_W'(expected_count)) passed++;
    else fail($sformatf("saturation count %0d, expected %0d", rot_sat_count_o, expected_count));
    if (int'(rot_sat_count_o) > max_count_seen) max_count_seen = int'(rot_sat_count_o);

    result_sat = 0;
    if (rot_valid_o) begin
      if (pending.size() == 0) begin
        fail("result without request");
      end else begin
        logic match;
        expected = pending.pop_front();
        result_sat = expected.sat;
        match = rot_tag_o == expected.tag;
        for (int lane = 0; lane < LANES; lane++) begin
          match &= rot_r0_o[lane*EJ_A_W+:EJ_A_W] == EJ_A_W'(expected.r0[lane]);
          match &= rot_r1_o[lane*EJ_A_W+:EJ_A_W] == EJ_A_W'(expected.r1[lane]);
          match &= rot_acc0_o[lane*EJ_ACC_W+:EJ_ACC_W] == EJ_ACC_W'(expected.acc0[lane]);
          match &= rot_acc1_o[lane*EJ_ACC_W+:EJ_ACC_W] == EJ_ACC_W'(expected.acc1[lane]);
        end
        if (match) begin
          passed++;
        end else begin
          fail($sformatf("op %0d tag %02h (expected %02h)", expected.op, rot_tag_o, expected.tag));
          if (failed <= 20) begin
            for (int lane = 0; lane < LANES; lane++) begin
              $display("  lane %0d r0 %06h/%06h r1 %06h/%06h acc0 %010h/%010h acc1 %010h/%010h",
                       lane, rot_r0_o[lane*EJ_A_W+:EJ_A_W], EJ_A_W'(expected.r0[lane]),
                       rot_r1_o[lane*EJ_A_W+:EJ_A_W], EJ_A_W'(expected.r1[lane]),
                       rot_acc0_o[lane*EJ_ACC_W+:EJ_ACC_W], EJ_ACC_W'(expected.acc0[lane]),
                       rot_acc1_o[lane*EJ_ACC_W+:EJ_ACC_W], EJ_ACC_W'(expected.acc1[lane]));
            end
          end
        end
      end
    end

    if (clear) expected_count = 0;
    else
      expected_count = expected_count + result_sat > SAT_MAX ? SAT_MAX :
        expected_count + result_sat;

    rot_valid_i = valid;
    rot_sat_clear_i = clear;
    rot_op_i = EJ_ROT_OP_W'(op);
    rot_shift_i = EJ_ROT_SHIFT_W'(shift);
    rot_vsat_i = vsat[0];
    rot_tag_i = next_tag;
    for (int lane = 0; lane < LANES; lane++) begin
      rot_a0_i[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = EJ_LANE_A_W'(a0[lane]);
      rot_a1_i[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = EJ_LANE_A_W'(a1[lane]);
      rot_b0_i[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = EJ_LANE_B_W'(b0[lane]);
      rot_b1_i[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = EJ_LANE_B_W'(b1[lane]);
      rot_b2_i[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = EJ_LANE_B_W'(b2[lane]);
      rot_b3_i[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = EJ_LANE_B_W'(b3[lane]);
    end
    if (valid) begin
      request.tag = next_tag;
      request.op  = op;
      request.sat = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        int lane_sat;
        ej_dpi_lane(
            op, shift, vsat, signed_value(a0[lane], EJ_LANE_A_W), signed_value(a1[lane], EJ_LANE_A_W
            ), op == int'(EJ_ROT_OP_ROTATE) ? b0[lane] & ((1 << EJ_LANE_B_W) - 1) : signed_value(
            b0[lane], EJ_LANE_B_W), signed_value(b1[lane], EJ_LANE_B_W), signed_value(
            b2[lane], EJ_LANE_B_W), signed_value(b3[lane], EJ_LANE_B_W), model_acc0[lane],
            model_acc1[lane], request.r0[lane], request.r1[lane], lane_sat);
        request.acc0[lane] = model_acc0[lane];
        request.acc1[lane] = model_acc1[lane];
        request.sat += lane_sat;
      end
      pending.push_back(request);
      next_tag++;
      sent++;
    end
  endtask

  task automatic idle(int count, logic clear);
    int zero[LANES];
    foreach (zero[lane]) zero[lane] = int'($urandom);
    repeat (count)
      cycle(1'b0, int'($urandom_range(3, 0)), 0, 0, zero, zero, zero, zero, zero, zero, clear);
  endtask

  task automatic random_request(int scale, logic clear);
    int a0[LANES];
    int a1[LANES];
    int b0[LANES];
    int b1[LANES];
    int b2[LANES];
    int b3[LANES];
    int op;
    int shift;
    op = $urandom_range(3, 0);
    shift = $urandom_range(3, 0) == 0 ? $urandom_range(63, 0) : $urandom_range(45, 0);
    for (int lane = 0; lane < LANES; lane++) begin
      a0[lane] = scale != 0 ? random_a() : $urandom_range(15, 0) - 8;
      a1[lane] = scale != 0 ? random_a() : $urandom_range(15, 0) - 8;
      b0[lane] = op == int'(EJ_ROT_OP_ROTATE) ? int'($urandom_range((1 << EJ_LANE_B_W) - 1, 0)) >>
          $urandom_range(17, 0) : (scale != 0 ? random_b() : $urandom_range(15, 0) - 8);
      b1[lane] = scale != 0 ? random_b() : $urandom_range(15, 0) - 8;
      b2[lane] = scale != 0 ? random_b() : $urandom_range(15, 0) - 8;
      b3[lane] = scale != 0 ? random_b() : $urandom_range(15, 0) - 8;
    end
    if (scale == 0) shift = $urandom_range(4, 0);
    cycle(1'b1, op, shift, $urandom_range(1, 0), a0, a1, b0, b1, b2, b3, clear);
  endtask

  task automatic saturating_request();
    int big_a[LANES];
    int big_b[LANES];
    foreach (big_a[lane]) big_a[lane] = -(1 << (EJ_LANE_A_W - 1));
    foreach (big_b[lane]) big_b[lane] = -(1 << (EJ_LANE_B_W - 1));
    cycle(1'b1, int'(EJ_ROT_OP_DOT), 0, 0, big_a, big_a, big_b, big_b, big_b, big_b, 1'b0);
  endtask

  int seed;
  int zero [LANES];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (zero[lane]) zero[lane] = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      model_acc0[lane] = 0;
      model_acc1[lane] = 0;
    end
    next_tag = EJ_ROT_TAG_W'($urandom);
    expected_count = 0;
    passed = 0;
    failed = 0;
    sent = 0;
    max_count_seen = 0;
    rst_n = 1'b0;
    rot_valid_i = 1'b0;
    rot_sat_clear_i = 1'b0;
    rot_op_i = '0;
    rot_tag_i = '0;
    rot_shift_i = '0;
    rot_vsat_i = 1'b0;
    rot_a0_i = '0;
    rot_a1_i = '0;
    rot_b0_i = '0;
    rot_b1_i = '0;
    rot_b2_i = '0;
    rot_b3_i = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // small operands, so rounding ties are frequent
    for (int count = 0; count < RANDOM_REQUESTS / 4; count++) begin
      random_request(0, $urandom_range(200, 0) == 0);
    end

    // full-scale operands with random gaps and clears
    for (int count = 0; count < RANDOM_REQUESTS; count++) begin
      random_request(1, $urandom_range(300, 0) == 0);
      if ($urandom_range(7, 0) == 0) idle($urandom_range(6, 1), $urandom_range(20, 0) == 0);
    end

    // the count stops at its maximum, and a clear during a result drops it
    idle(EJ_ROT_LAT + 1, 1'b1);
    for (int count = 0; count < STICK_REQUESTS; count++) saturating_request();
    idle(EJ_ROT_LAT, 1'b0);
    saturating_request();
    idle(EJ_ROT_LAT - 1, 1'b0);
    idle(1, 1'b1);
    idle(EJ_ROT_LAT + 2, 1'b0);

    for (int wait_cycles = 0; wait_cycles < DRAIN_LIMIT && pending.size() != 0; wait_cycles++) begin
      idle(1, 1'b0);
    end
    if (pending.size() != 0) begin
      failed += pending.size();
      $display("%0d requests without a result", pending.size());
    end
    if (max_count_seen == SAT_MAX) passed++;
    else fail("saturation count never reached its maximum");

    $display("rot: %0d lanes, %0d requests, seed %0d", LANES, sent, seed);
    failed += int'(u_rot.u_rot_chk.errors);
    $display("%s rot", failed == 0 ? "PASS" : "FAIL");
    $display("rot: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rot test failed");
    $finish;
  end

endmodule
