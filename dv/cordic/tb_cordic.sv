module tb_cordic;

  `include "ej_defs.vh"

  import "DPI-C" function void ej_dpi_cordic(
    input  int op,
    input  int gain,
    input  int x,
    input  int y,
    input  int z,
    output int xo,
    output int yo,
    output int zo,
    output int shift
  );

  localparam int OP_ROTATE = int'(EJ_COR_OP_ROTATE);
  localparam int OP_VECTOR = int'(EJ_COR_OP_VECTOR);
  localparam int OP_RECIP = int'(EJ_COR_OP_RECIP);
  localparam real TWO_PI = 6.283185307179586;
  localparam int RANDOM_REQUESTS = 150000;
  localparam int DRAIN_LIMIT = 1000;
  localparam real ROTATE_LIMIT = 1.5;
  localparam real VECTOR_LIMIT = 1.0;
  localparam real RECIP_LIMIT = 1.0 / 131072.0;

  typedef struct {
    int op;
    int gain;
    int x;
    int y;
    int z;
    int xo;
    int yo;
    int zo;
    int shift;
    logic [EJ_COR_TAG_W-1:0] tag;
  } request_t;

  logic clk;
  logic rst_n;
  logic cor_valid_i;
  logic [EJ_COR_OP_W-1:0] cor_op_i;
  logic [EJ_COR_TAG_W-1:0] cor_tag_i;
  logic cor_gain_i;
  logic [EJ_COR_W-1:0] cor_x_i;
  logic [EJ_COR_W-1:0] cor_y_i;
  logic [EJ_ANG_W-1:0] cor_z_i;
  logic cor_valid_o;
  logic [EJ_COR_TAG_W-1:0] cor_tag_o;
  logic [EJ_COR_W-1:0] cor_x_o;
  logic [EJ_COR_W-1:0] cor_y_o;
  logic [EJ_ANG_W-1:0] cor_z_o;
  logic [EJ_COR_SHIFT_W-1:0] cor_shift_o;

  ej_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .cor_valid_i(cor_valid_i),
      .cor_op_i(cor_op_i),
      .cor_tag_i(cor_tag_i),
      .cor_gain_i(cor_gain_i),
      .cor_x_i(cor_x_i),
      .cor_y_i(cor_y_i),
      .cor_z_i(cor_z_i),
      .cor_valid_o(cor_valid_o),
      .cor_tag_o(cor_tag_o),
      .cor_x_o(cor_x_o),
      .cor_y_o(cor_y_o),
      .cor_z_o(cor_z_o),
      .cor_shift_o(cor_shift_o)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  request_t pending[$];
  logic [EJ_COR_TAG_W-1:0] next_tag;
  int sent;
  int passed;
  int failed;
  int gap_mode;

  // error against double precision, per op
  real error_max[3];
  real error_sum[3];
  int error_count[3];

  function automatic int field(int value, int width);
    return value & ((1 << width) - 1);
  endfunction

  function automatic real signed_field(int value, int width);
    int shifted;
    shifted = value << (32 - width);
    return real'(shifted >>> (32 - width));
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  task automatic note_error(int op, real error);
    real magnitude;
    magnitude = abs_real(error);
    if (magnitude > error_max[op]) error_max[op] = magnitude;
    error_sum[op] += magnitude * magnitude;
    error_count[op]++;
  endtask

  // accuracy of one result against double precision
  task automatic measure(request_t request);
    real angle;
    real gain;
    real x;
    real y;
    real quotient;
    case (request.op)
      OP_ROTATE: begin
        angle = TWO_PI * real'(field(request.z, EJ_ANG_W)) / 16777216.0;
        gain  = request.gain != 0 ? $sqrt(2.0) : 1.0;
        note_error(0, signed_field(request.xo, EJ_COR_W) - gain * $cos(angle) * 4194304.0);
        note_error(0, signed_field(request.yo, EJ_COR_W) - gain * $sin(angle) * 4194304.0);
      end
      OP_VECTOR: begin
        x = signed_field(request.x, EJ_COR_W);
        y = signed_field(request.y, EJ_COR_W);
        if (x != 0.0) begin
          angle = $atan(y / x) / TWO_PI * 16777216.0;
          note_error(1, signed_field(request.zo, EJ_ANG_W) - angle);
        end
      end
      OP_RECIP: begin
        x = signed_field(request.x, EJ_COR_W);
        y = signed_field(request.y, EJ_COR_W);
        if (x != 0.0 && y != 0.0) begin
          quotient = signed_field(request.yo, EJ_COR_W) *
              (2.0 ** (signed_field(request.shift, EJ_COR_SHIFT_W) - 22.0));
          note_error(2, (quotient - y / x) / abs_real(y / x));
        end
      end
      default: ;
    endcase
  endtask

  task automatic idle_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      cor_valid_i = 1'b0;
      cor_op_i = EJ_COR_OP_W'($urandom);
      cor_x_i = EJ_COR_W'($urandom);
    end
  endtask

  task automatic send(int op, int gain, int x, int y, int z);
    request_t request;
    @(negedge clk);
    request.op = op;
    request.gain = gain;
    request.x = field(x, EJ_COR_W);
    request.y = field(y, EJ_COR_W);
    request.z = field(z, EJ_ANG_W);
    request.tag = next_tag;
    ej_dpi_cordic(op, gain, x << 8 >>> 8, y << 8 >>> 8, request.z, request.xo, request.yo,
                  request.zo, request.shift);
    pending.push_back(request);
    cor_valid_i = 1'b1;
    cor_op_i = EJ_COR_OP_W'(op);
    cor_gain_i = gain[0];
    cor_x_i = EJ_COR_W'(x);
    cor_y_i = EJ_COR_W'(y);
    cor_z_i = EJ_ANG_W'(z);
    cor_tag_i = next_tag;
    next_tag++;
    sent++;
    case (gap_mode)
      0: ;
      1: idle_cycles($urandom_range(1, 0));
      2: idle_cycles($urandom_range(3, 0) == 0 ? $urandom_range(20, 1) : 0);
      default: idle_cycles($urandom_range(EJ_COR_LAT + 2, 0));
    endcase
  endtask

  // results, compared field by field with the model
  always @(negedge clk) begin
    request_t expected;
    logic match;
    if (rst_n && cor_valid_o) begin
      if (pending.size() == 0) begin
        failed++;
        $error("result with tag %0h and no request outstanding", cor_tag_o);
      end else begin
        expected = pending.pop_front();
        match = cor_tag_o == expected.tag &&
            cor_x_o == EJ_COR_W'(expected.xo) && cor_y_o == EJ_COR_W'(expected.yo) &&
            cor_z_o == EJ_ANG_W'(expected.zo) && cor_shift_o == EJ_COR_SHIFT_W'(expected.shift);
        if (match) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 20) begin
            $display("MISMATCH op %0d gain %0d x %06h y %06h z %06h tag %02h", expected.op,
                     expected.gain, expected.x, expected.y, expected.z, expected.tag);
            $display("  design tag %02h x %06h y %06h z %06h shift %02h", cor_tag_o, cor_x_o,
                     cor_y_o, cor_z_o, cor_shift_o);
            $display("  model  tag %02h x %06h y %06h z %06h shift %02h", expected.tag, field(
                     expected.xo, EJ_COR_W), field(expected.yo, EJ_COR_W), field(
                     expected.zo, EJ_ANG_W), field(expected.shift, EJ_COR_SHIFT_W));
          end
        end
        measure(expected);
      end
    end
  end

  function automatic int random_operand();
    int value;
    value = int'($urandom) >>> $urandom_range(31, 8);
    return value;
  endfunction

  task automatic directed();
    int corner[$];
    int angle;
    int mantissa;
    corner = '{
        0,
        1,
        -1,
        2,
        -2,
        3,
        8388607,
        -8388608,
        -8388607,
        4194304,
        -4194304,
        4194303,
        1048576,
        -1048575,
        12345,
        -54321,
        8388606,
        255,
        -256
    };

    // rotation, every quadrant boundary and the wrap
    foreach (corner[index]) begin
      for (int gain = 0; gain < 2; gain++) begin
        send(OP_ROTATE, gain, 0, 0, corner[index]);
        send(OP_ROTATE, gain, 0, 0, corner[index] + 32'h400000);
        send(OP_ROTATE, gain, 0, 0, corner[index] + 32'h800000);
        send(OP_ROTATE, gain, 0, 0, corner[index] + 32'hc00000);
      end
    end
    for (angle = -64; angle <= 64; angle++) begin
      send(OP_ROTATE, angle & 1, 0, 0, angle);
      send(OP_ROTATE, angle & 1, 0, 0, angle + 32'h400000);
      send(OP_ROTATE, angle & 1, 0, 0, angle + 32'h800000);
      send(OP_ROTATE, angle & 1, 0, 0, angle + 32'hc00000);
    end

    // vectoring and division on every pair of corner values, both folds
    foreach (corner[index_x]) begin
      foreach (corner[index_y]) begin
        send(OP_VECTOR, 0, corner[index_x], corner[index_y], 0);
        send(OP_RECIP, 0, corner[index_x], corner[index_y], 0);
      end
    end

    // divisor over the whole seed table, every exponent
    for (int index = 0; index < 256; index++) begin
      for (int exponent = 0; exponent < 24; exponent++) begin
        mantissa = ((256 + index) << 15) | int'($urandom_range(32767, 0));
        send(OP_RECIP, 0, ((exponent & 1) != 0 ? -mantissa : mantissa) >>> exponent,
             random_operand(), 0);
      end
      mantissa = (256 + index) << 15;
      send(OP_RECIP, 0, mantissa, 8388607, 0);
      send(OP_RECIP, 0, mantissa + 32767, -8388608, 0);
      send(OP_RECIP, 0, -mantissa, 1, 0);
    end

    // vectoring near the quarter turns and near zero
    for (int step = 0; step < 24; step++) begin
      send(OP_VECTOR, 0, 1 << step, 8388607, 0);
      send(OP_VECTOR, 0, -(1 << step), 8388607, 0);
      send(OP_VECTOR, 0, 1 << step, -8388608, 0);
      send(OP_VECTOR, 0, 8388607, 1 << step, 0);
      send(OP_VECTOR, 0, -8388608, -(1 << step), 0);
      send(OP_VECTOR, 0, 0, 1 << step, 0);
      send(OP_VECTOR, 0, 0, -(1 << step), 0);
    end

    // reserved op
    send(3, 1, 12345, 678, 9);
  endtask

  int  seed;
  real rms;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    next_tag = EJ_COR_TAG_W'($urandom);
    sent = 0;
    passed = 0;
    failed = 0;
    gap_mode = 0;
    for (int op = 0; op < 3; op++) begin
      error_max[op]   = 0.0;
      error_sum[op]   = 0.0;
      error_count[op] = 0;
    end
    rst_n = 1'b0;
    cor_valid_i = 1'b0;
    cor_op_i = '0;
    cor_tag_i = '0;
    cor_gain_i = 1'b0;
    cor_x_i = '0;
    cor_y_i = '0;
    cor_z_i = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    directed();

    for (int count = 0; count < RANDOM_REQUESTS; count++) begin
      if (count % 2000 == 0) gap_mode = $urandom_range(3, 0);
      send($urandom_range(2, 0), $urandom_range(1, 0), random_operand(), random_operand(),
           int'($urandom));
    end

    @(negedge clk);
    cor_valid_i = 1'b0;
    for (int wait_cycles = 0; wait_cycles < DRAIN_LIMIT && pending.size() != 0; wait_cycles++) begin
      @(negedge clk);
    end
    if (pending.size() != 0) begin
      failed += pending.size();
      $error("%0d requests without a result", pending.size());
    end

    $display("cordic: %0d requests, seed %0d", sent, seed);
    for (int op = 0; op < 3; op++) begin
      rms = error_count[op] != 0 ? $sqrt(error_sum[op] / error_count[op]) : 0.0;
      case (op)
        0:
        $display(
            "  ROTATE error  max %0.3f LSB  rms %0.3f LSB  (limit %0.2f)",
            error_max[op],
            rms,
            ROTATE_LIMIT
        );
        1:
        $display(
            "  VECTOR error  max %0.3f LSB  rms %0.3f LSB  (limit %0.2f)",
            error_max[op],
            rms,
            VECTOR_LIMIT
        );
        default:
        $display(
            "  RECIP error   max 2^%0.2f  rms 2^%0.2f relative  (limit 2^-17)",
            $ln(
                error_max[op]
            ) / $ln(
                2.0
            ),
            $ln(
                rms
            ) / $ln(
                2.0
            )
        );
      endcase
    end
    if (error_max[0] <= ROTATE_LIMIT) passed++;
    else failed++;
    if (error_max[1] <= VECTOR_LIMIT) passed++;
    else failed++;
    if (error_max[2] <= RECIP_LIMIT) passed++;
    else failed++;

    failed += int'(u_cordic.u_cordic_chk.errors);
    $display("%s cordic", failed == 0 ? "PASS" : "FAIL");
    $display("cordic: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "cordic test failed");
    $finish;
  end

endmodule
