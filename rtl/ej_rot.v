module ej_rot (
    clk,
    rst_n,
    rot_valid_i,
    rot_op_i,
    rot_tag_i,
    rot_shift_i,
    rot_vsat_i,
    rot_a0_i,
    rot_a1_i,
    rot_b0_i,
    rot_b1_i,
    rot_b2_i,
    rot_b3_i,
    rot_sat_clear_i,
    rot_valid_o,
    rot_tag_o,
    rot_r0_o,
    rot_r1_o,
    rot_acc0_o,
    rot_acc1_o,
    rot_sat_count_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  // fewer lanes only for a layout of the unit alone
  parameter LANES = EJ_LANES;

  input wire clk;
  input wire rst_n;
  input wire rot_valid_i;
  input wire [EJ_ROT_OP_W-1:0] rot_op_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_ROT_SHIFT_W-1:0] rot_shift_i;
  input wire rot_vsat_i;
  input wire [LANES*EJ_LANE_A_W-1:0] rot_a0_i;
  input wire [LANES*EJ_LANE_A_W-1:0] rot_a1_i;
  input wire [LANES*EJ_LANE_B_W-1:0] rot_b0_i;
  input wire [LANES*EJ_LANE_B_W-1:0] rot_b1_i;
  input wire [LANES*EJ_LANE_B_W-1:0] rot_b2_i;
  input wire [LANES*EJ_LANE_B_W-1:0] rot_b3_i;
  input wire rot_sat_clear_i;
  output wire rot_valid_o;
  output wire [EJ_ROT_TAG_W-1:0] rot_tag_o;
  output wire [LANES*EJ_A_W-1:0] rot_r0_o;
  output wire [LANES*EJ_A_W-1:0] rot_r1_o;
  output wire [LANES*EJ_ACC_W-1:0] rot_acc0_o;
  output wire [LANES*EJ_ACC_W-1:0] rot_acc1_o;
  output wire [EJ_SAT_W-1:0] rot_sat_count_o;

  localparam ROT_MB_W = EJ_LANE_B_W + 1;
  localparam ROT_PROD_W = EJ_LANE_A_W + ROT_MB_W;
  localparam ROT_SUM_W = 46;
  localparam ROT_ACC_SUM_W = ROT_SUM_W + 1;
  localparam ROT_NSHIFT_W = 6;
  localparam ROT_FIXED_SHIFT = 19;
  localparam ROT_SIN_SCALE = 2;
  localparam ROT_SAT_PER_REQ_W = $clog2(2 * LANES + 1);

  localparam [EJ_SAT_W-1:0] ROT_SAT_MAX = {EJ_SAT_W{1'b1}};
  localparam [EJ_ACC_W-1:0] ROT_ACC_MAX = {1'b0, {(EJ_ACC_W - 1) {1'b1}}};
  localparam [EJ_ACC_W-1:0] ROT_ACC_MIN = {1'b1, {(EJ_ACC_W - 1) {1'b0}}};
  localparam [EJ_A_W-1:0] ROT_A_MAX = {1'b0, {(EJ_A_W - 1) {1'b1}}};
  localparam [EJ_A_W-1:0] ROT_A_MIN = {1'b1, {(EJ_A_W - 1) {1'b0}}};
  localparam [EJ_A_W-1:0] ROT_V_MAX = {{(EJ_A_W - EJ_V_W + 1) {1'b0}}, {(EJ_V_W - 1) {1'b1}}};
  localparam [EJ_A_W-1:0] ROT_V_MIN = {{(EJ_A_W - EJ_V_W + 1) {1'b1}}, {(EJ_V_W - 1) {1'b0}}};

  // request decode
  wire rot_is_rotate_d = (rot_op_i == EJ_ROT_OP_ROTATE);
  wire rot_is_dot_d = (rot_op_i == EJ_ROT_OP_DOT) || (rot_op_i == EJ_ROT_OP_DOTACC);

  // control pipeline
  reg rot_valid_s1;
  reg rot_valid_s2;
  reg rot_valid_s3;
  reg rot_valid_s4;
  reg [EJ_ROT_OP_W-1:0] rot_op_s1;
  reg [EJ_ROT_TAG_W-1:0] rot_tag_s1;
  reg [EJ_ROT_TAG_W-1:0] rot_tag_s2;
  reg [EJ_ROT_TAG_W-1:0] rot_tag_s3;
  reg [EJ_ROT_TAG_W-1:0] rot_tag_s4;
  reg [EJ_ROT_SHIFT_W-1:0] rot_shift_s1;
  reg rot_vsat_s1;
  reg rot_vsat_s2;
  reg [ROT_NSHIFT_W-1:0] rot_nshift_s2;
  reg rot_zero_s2;
  reg [ROT_SUM_W-1:0] rot_bias0_s2;
  reg [ROT_SUM_W-1:0] rot_bias1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_s1 <= 1'b0;
      rot_valid_s2 <= 1'b0;
      rot_valid_s3 <= 1'b0;
      rot_valid_s4 <= 1'b0;
      rot_op_s1 <= {EJ_ROT_OP_W{1'b0}};
      rot_tag_s1 <= {EJ_ROT_TAG_W{1'b0}};
      rot_tag_s2 <= {EJ_ROT_TAG_W{1'b0}};
      rot_tag_s3 <= {EJ_ROT_TAG_W{1'b0}};
      rot_tag_s4 <= {EJ_ROT_TAG_W{1'b0}};
      rot_shift_s1 <= {EJ_ROT_SHIFT_W{1'b0}};
      rot_vsat_s1 <= 1'b0;
      rot_vsat_s2 <= 1'b0;
    end else begin
      rot_valid_s1 <= rot_valid_i;
      rot_valid_s2 <= rot_valid_s1;
      rot_valid_s3 <= rot_valid_s2;
      rot_valid_s4 <= rot_valid_s3;
      rot_op_s1 <= rot_op_i;
      rot_tag_s1 <= rot_tag_i;
      rot_tag_s2 <= rot_tag_s1;
      rot_tag_s3 <= rot_tag_s2;
      rot_tag_s4 <= rot_tag_s3;
      rot_shift_s1 <= rot_shift_i;
      rot_vsat_s1 <= rot_vsat_i;
      rot_vsat_s2 <= rot_vsat_s1;
    end
  end

  // rounding constants
  // The sums carry 2^(n-1) - 1 plus the carries of the inverted products, and
  // the last stage adds one more when the sum is not negative and every bit
  // below the shift is one. This is round half away from zero without the
  // sign of the sum.
  reg [ROT_NSHIFT_W-1:0] rot_nshift_d;
  reg rot_zero_d;
  reg [ROT_SUM_W-1:0] rot_half_d;
  reg [1:0] rot_carry0_d;
  reg [1:0] rot_carry1_d;

  always @(*) begin
    rot_nshift_d = 0;
    rot_zero_d   = 1'b0;
    rot_carry0_d = 2'd0;
    rot_carry1_d = 2'd0;
    case (rot_op_s1)
      EJ_ROT_OP_ROTATE: begin
        rot_nshift_d = ROT_FIXED_SHIFT;
        rot_carry0_d = 2'd2;
        rot_carry1_d = 2'd1;
      end
      EJ_ROT_OP_CMUL: begin
        rot_nshift_d = rot_shift_s1;
        rot_zero_d   = (rot_shift_s1 >= ROT_SUM_W);
        rot_carry0_d = 2'd1;
      end
      default: begin
        rot_nshift_d = 0;
      end
    endcase
    rot_half_d = 0;
    if (rot_nshift_d != 0 && !rot_zero_d) begin
      rot_half_d = ({{(ROT_SUM_W - 1) {1'b0}}, 1'b1} << (rot_nshift_d - 1)) - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_nshift_s2 <= {ROT_NSHIFT_W{1'b0}};
      rot_zero_s2   <= 1'b0;
    end else begin
      rot_nshift_s2 <= rot_nshift_d;
      rot_zero_s2   <= rot_zero_d;
    end
  end

  always @(posedge clk) begin
    rot_bias0_s2 <= rot_half_d + {{(ROT_SUM_W - 2) {1'b0}}, rot_carry0_d};
    rot_bias1_s2 <= rot_half_d + {{(ROT_SUM_W - 2) {1'b0}}, rot_carry1_d};
  end

  wire rot_is_rotate_s1 = (rot_op_s1 == EJ_ROT_OP_ROTATE);
  wire rot_is_cmul_s1 = (rot_op_s1 == EJ_ROT_OP_CMUL);
  wire rot_is_dot_s1 = (rot_op_s1 == EJ_ROT_OP_DOT) || (rot_op_s1 == EJ_ROT_OP_DOTACC);
  wire rot_is_dotacc_s1 = (rot_op_s1 == EJ_ROT_OP_DOTACC);
  wire [ROT_SUM_W-1:0] rot_low_mask_s2 = ~({ROT_SUM_W{1'b1}} << rot_nshift_s2);

  wire [2*LANES-1:0] rot_sat_flag_d;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [EJ_LANE_A_W-1:0] a0_d = rot_a0_i[lane*EJ_LANE_A_W+:EJ_LANE_A_W];
      wire signed [EJ_LANE_A_W-1:0] a1_d = rot_a1_i[lane*EJ_LANE_A_W+:EJ_LANE_A_W];
      wire [EJ_LANE_B_W-1:0] b0_d = rot_b0_i[lane*EJ_LANE_B_W+:EJ_LANE_B_W];
      wire [EJ_LANE_B_W-1:0] b1_d = rot_b1_i[lane*EJ_LANE_B_W+:EJ_LANE_B_W];
      wire [EJ_LANE_B_W-1:0] b2_d = rot_b2_i[lane*EJ_LANE_B_W+:EJ_LANE_B_W];
      wire [EJ_LANE_B_W-1:0] b3_d = rot_b3_i[lane*EJ_LANE_B_W+:EJ_LANE_B_W];

      // operand select
      // 1 - cos is unsigned, so its products take a zero-extended operand
      wire b0_ext = rot_is_rotate_d ? 1'b0 : b0_d[EJ_LANE_B_W-1];
      wire [ROT_MB_W-1:0] mb0_d = {b0_ext, b0_d};
      wire [ROT_MB_W-1:0] mb2_d = rot_is_dot_d ? {b3_d[EJ_LANE_B_W-1], b3_d} : {b0_ext, b0_d};
      wire [EJ_LANE_B_W-1:0] mb3_d = rot_is_dot_d ? b2_d : b1_d;

      reg signed [EJ_LANE_A_W-1:0] a0_s1;
      reg signed [EJ_LANE_A_W-1:0] a1_s1;
      reg signed [ROT_MB_W-1:0] mb0_s1;
      reg signed [EJ_LANE_B_W-1:0] mb1_s1;
      reg signed [ROT_MB_W-1:0] mb2_s1;
      reg signed [EJ_LANE_B_W-1:0] mb3_s1;

      // decoded operation and round mask
      reg is_rotate_s2;
      reg is_cmul_s2;
      reg is_dot_s2;
      reg is_dotacc_s2;
      reg is_rotate_s3;
      reg is_cmul_s3;
      reg is_dot_s3;
      reg is_dotacc_s3;
      reg vsat_s3;
      reg zero_s3;
      reg [ROT_NSHIFT_W-1:0] nshift_s3;
      reg [ROT_SUM_W-1:0] low_mask_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          is_rotate_s2 <= 1'b0;
          is_cmul_s2 <= 1'b0;
          is_dot_s2 <= 1'b0;
          is_dotacc_s2 <= 1'b0;
          is_rotate_s3 <= 1'b0;
          is_cmul_s3 <= 1'b0;
          is_dot_s3 <= 1'b0;
          is_dotacc_s3 <= 1'b0;
          vsat_s3 <= 1'b0;
          zero_s3 <= 1'b0;
          nshift_s3 <= {ROT_NSHIFT_W{1'b0}};
        end else begin
          is_rotate_s2 <= rot_is_rotate_s1;
          is_cmul_s2 <= rot_is_cmul_s1;
          is_dot_s2 <= rot_is_dot_s1;
          is_dotacc_s2 <= rot_is_dotacc_s1;
          is_rotate_s3 <= is_rotate_s2;
          is_cmul_s3 <= is_cmul_s2;
          is_dot_s3 <= is_dot_s2;
          is_dotacc_s3 <= is_dotacc_s2;
          vsat_s3 <= rot_vsat_s2;
          zero_s3 <= rot_zero_s2;
          nshift_s3 <= rot_nshift_s2;
        end
      end

      always @(posedge clk) begin
        low_mask_s3 <= rot_low_mask_s2;
      end

      wire has_r_s3 = is_rotate_s3 || is_cmul_s3;

      always @(posedge clk) begin
        a0_s1  <= a0_d;
        a1_s1  <= a1_d;
        mb0_s1 <= mb0_d;
        mb1_s1 <= b1_d;
        mb2_s1 <= mb2_d;
        mb3_s1 <= mb3_d;
      end

      // products
      reg signed [EJ_LANE_A_W-1:0] a0_s2;
      reg signed [EJ_LANE_A_W-1:0] a1_s2;
      reg signed [ ROT_PROD_W-1:0] m0_s2;
      reg signed [ ROT_PROD_W-2:0] m1_s2;
      reg signed [ ROT_PROD_W-1:0] m2_s2;
      reg signed [ ROT_PROD_W-2:0] m3_s2;

      always @(posedge clk) begin
        a0_s2 <= a0_s1;
        a1_s2 <= a1_s1;
        m0_s2 <= a0_s1 * mb0_s1;
        m1_s2 <= a1_s1 * mb1_s1;
        m2_s2 <= a1_s1 * mb2_s1;
        m3_s2 <= a0_s1 * mb3_s1;
      end

      // pair sums
      // subtracted products are inverted here and their carries sit in the bias
      wire [ROT_SUM_W-1:0] m0_ext = {{(ROT_SUM_W - ROT_PROD_W) {m0_s2[ROT_PROD_W-1]}}, m0_s2};
      wire [ROT_SUM_W-1:0] m1_ext = {{(ROT_SUM_W - ROT_PROD_W + 1) {m1_s2[ROT_PROD_W-2]}}, m1_s2};
      wire [ROT_SUM_W-1:0] m2_ext = {{(ROT_SUM_W - ROT_PROD_W) {m2_s2[ROT_PROD_W-1]}}, m2_s2};
      wire [ROT_SUM_W-1:0] m3_ext = {{(ROT_SUM_W - ROT_PROD_W + 1) {m3_s2[ROT_PROD_W-2]}}, m3_s2};
      wire [ROT_SUM_W-1:0] x0_term = is_rotate_s2 ?
          {{(ROT_SUM_W - EJ_LANE_A_W - ROT_FIXED_SHIFT) {a0_s2[EJ_LANE_A_W-1]}}, a0_s2,
           {ROT_FIXED_SHIFT{1'b0}}} : {ROT_SUM_W{1'b0}};
      wire [ROT_SUM_W-1:0] x1_term = is_rotate_s2 ?
          {{(ROT_SUM_W - EJ_LANE_A_W - ROT_FIXED_SHIFT) {a1_s2[EJ_LANE_A_W-1]}}, a1_s2,
           {ROT_FIXED_SHIFT{1'b0}}} : {ROT_SUM_W{1'b0}};
      wire [ROT_SUM_W-1:0] p0_term = is_rotate_s2 ? ~m0_ext : m0_ext;
      wire [ROT_SUM_W-1:0] q0_term = is_rotate_s2 ? ~(m1_ext << ROT_SIN_SCALE) :
          (is_cmul_s2 ? ~m1_ext : m1_ext);
      wire [ROT_SUM_W-1:0] p1_term = is_rotate_s2 ? ~m2_ext : m2_ext;
      wire [ROT_SUM_W-1:0] q1_term = is_rotate_s2 ? (m3_ext << ROT_SIN_SCALE) : m3_ext;

      reg [ROT_SUM_W-1:0] sum0_s3;
      reg [ROT_SUM_W-1:0] sum1_s3;

      always @(posedge clk) begin
        sum0_s3 <= x0_term + p0_term + q0_term + rot_bias0_s2;
        sum1_s3 <= x1_term + p1_term + q1_term + rot_bias1_s2;
      end

      // round and saturate
      wire [ROT_SUM_W-1:0] shifted0 = $signed(sum0_s3) >>> nshift_s3;
      wire [ROT_SUM_W-1:0] shifted1 = $signed(sum1_s3) >>> nshift_s3;
      wire up0 = (nshift_s3 != 0) && !sum0_s3[ROT_SUM_W-1] && (&(sum0_s3 | ~low_mask_s3));
      wire up1 = (nshift_s3 != 0) && !sum1_s3[ROT_SUM_W-1] && (&(sum1_s3 | ~low_mask_s3));
      wire [ROT_SUM_W-1:0] rounded0 = zero_s3 ? {ROT_SUM_W{1'b0}} :
          shifted0 + {{(ROT_SUM_W - 1) {1'b0}}, up0};
      wire [ROT_SUM_W-1:0] rounded1 = zero_s3 ? {ROT_SUM_W{1'b0}} :
          shifted1 + {{(ROT_SUM_W - 1) {1'b0}}, up1};

      wire fits_a0 = (&rounded0[ROT_SUM_W-1:EJ_A_W-1]) || !(|rounded0[ROT_SUM_W-1:EJ_A_W-1]);
      wire fits_a1 = (&rounded1[ROT_SUM_W-1:EJ_A_W-1]) || !(|rounded1[ROT_SUM_W-1:EJ_A_W-1]);
      wire fits_v0 = (&rounded0[ROT_SUM_W-1:EJ_V_W-1]) || !(|rounded0[ROT_SUM_W-1:EJ_V_W-1]);
      wire fits_v1 = (&rounded1[ROT_SUM_W-1:EJ_V_W-1]) || !(|rounded1[ROT_SUM_W-1:EJ_V_W-1]);
      wire sat_r0 = vsat_s3 ? !fits_v0 : !fits_a0;
      wire sat_r1 = vsat_s3 ? !fits_v1 : !fits_a1;
      wire [EJ_A_W-1:0] max_r = vsat_s3 ? ROT_V_MAX : ROT_A_MAX;
      wire [EJ_A_W-1:0] min_r = vsat_s3 ? ROT_V_MIN : ROT_A_MIN;
      wire [EJ_A_W-1:0] r0_d = !has_r_s3 ? {EJ_A_W{1'b0}} :
          (sat_r0 ? (rounded0[ROT_SUM_W-1] ? min_r : max_r) : rounded0[EJ_A_W-1:0]);
      wire [EJ_A_W-1:0] r1_d = !has_r_s3 ? {EJ_A_W{1'b0}} :
          (sat_r1 ? (rounded1[ROT_SUM_W-1] ? min_r : max_r) : rounded1[EJ_A_W-1:0]);

      // accumulators
      reg [EJ_ACC_W-1:0] acc0_q;
      reg [EJ_ACC_W-1:0] acc1_q;
      wire [ROT_ACC_SUM_W-1:0] acc0_base = is_dotacc_s3 ?
          {{(ROT_ACC_SUM_W - EJ_ACC_W) {acc0_q[EJ_ACC_W-1]}}, acc0_q} : {ROT_ACC_SUM_W{1'b0}};
      wire [ROT_ACC_SUM_W-1:0] acc1_base = is_dotacc_s3 ?
          {{(ROT_ACC_SUM_W - EJ_ACC_W) {acc1_q[EJ_ACC_W-1]}}, acc1_q} : {ROT_ACC_SUM_W{1'b0}};
      wire [ROT_ACC_SUM_W-1:0] acc0_sum = acc0_base + {sum0_s3[ROT_SUM_W-1], sum0_s3};
      wire [ROT_ACC_SUM_W-1:0] acc1_sum = acc1_base + {sum1_s3[ROT_SUM_W-1], sum1_s3};
      wire acc0_fits = (&acc0_sum[ROT_ACC_SUM_W-1:EJ_ACC_W-1]) ||
          !(|acc0_sum[ROT_ACC_SUM_W-1:EJ_ACC_W-1]);
      wire acc1_fits = (&acc1_sum[ROT_ACC_SUM_W-1:EJ_ACC_W-1]) ||
          !(|acc1_sum[ROT_ACC_SUM_W-1:EJ_ACC_W-1]);
      wire [EJ_ACC_W-1:0] acc0_d = acc0_fits ? acc0_sum[EJ_ACC_W-1:0] :
          (acc0_sum[ROT_ACC_SUM_W-1] ? ROT_ACC_MIN : ROT_ACC_MAX);
      wire [EJ_ACC_W-1:0] acc1_d = acc1_fits ? acc1_sum[EJ_ACC_W-1:0] :
          (acc1_sum[ROT_ACC_SUM_W-1] ? ROT_ACC_MIN : ROT_ACC_MAX);
      wire acc_we = rot_valid_s3 && is_dot_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc0_q <= {EJ_ACC_W{1'b0}};
          acc1_q <= {EJ_ACC_W{1'b0}};
        end else if (acc_we) begin
          acc0_q <= acc0_d;
          acc1_q <= acc1_d;
        end
      end

      reg [EJ_A_W-1:0] r0_s4;
      reg [EJ_A_W-1:0] r1_s4;

      always @(posedge clk) begin
        r0_s4 <= r0_d;
        r1_s4 <= r1_d;
      end

      assign rot_sat_flag_d[2*lane] = rot_valid_s3 &&
          (is_dot_s3 ? !acc0_fits : (has_r_s3 && sat_r0));
      assign rot_sat_flag_d[2*lane+1] = rot_valid_s3 &&
          (is_dot_s3 ? !acc1_fits : (has_r_s3 && sat_r1));

      assign rot_r0_o[lane*EJ_A_W+:EJ_A_W] = r0_s4;
      assign rot_r1_o[lane*EJ_A_W+:EJ_A_W] = r1_s4;
      assign rot_acc0_o[lane*EJ_ACC_W+:EJ_ACC_W] = acc0_q;
      assign rot_acc1_o[lane*EJ_ACC_W+:EJ_ACC_W] = acc1_q;
    end
  endgenerate

  // saturation count
  reg [2*LANES-1:0] rot_sat_flag_s4;
  reg [EJ_SAT_W-1:0] rot_sat_count_q;
  reg [ROT_SAT_PER_REQ_W-1:0] rot_sat_incr;
  wire [EJ_SAT_W:0] rot_sat_sum = {1'b0, rot_sat_count_q} +
      {{(EJ_SAT_W + 1 - ROT_SAT_PER_REQ_W) {1'b0}}, rot_sat_incr};
  integer flag;

  always @(*) begin
    rot_sat_incr = 0;
    for (flag = 0; flag < 2 * LANES; flag = flag + 1) begin
      rot_sat_incr = rot_sat_incr + {{(ROT_SAT_PER_REQ_W - 1) {1'b0}}, rot_sat_flag_s4[flag]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_sat_flag_s4 <= 0;
      rot_sat_count_q <= 0;
    end else begin
      rot_sat_flag_s4 <= rot_sat_flag_d;
      if (rot_sat_clear_i) begin
        rot_sat_count_q <= 0;
      end else if (rot_sat_sum[EJ_SAT_W]) begin
        rot_sat_count_q <= ROT_SAT_MAX;
      end else begin
        rot_sat_count_q <= rot_sat_sum[EJ_SAT_W-1:0];
      end
    end
  end

  assign rot_valid_o = rot_valid_s4;
  assign rot_tag_o = rot_tag_s4;
  assign rot_sat_count_o = rot_sat_count_q;

endmodule
