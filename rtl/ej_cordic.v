module ej_cordic (
    clk,
    rst_n,
    cor_valid_i,
    cor_op_i,
    cor_tag_i,
    cor_gain_i,
    cor_x_i,
    cor_y_i,
    cor_z_i,
    cor_valid_o,
    cor_tag_o,
    cor_x_o,
    cor_y_o,
    cor_z_o,
    cor_shift_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"
  `include "ej_cordic_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire cor_valid_i;
  input wire [EJ_COR_OP_W-1:0] cor_op_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire cor_gain_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;
  output wire cor_valid_o;
  output wire [EJ_COR_TAG_W-1:0] cor_tag_o;
  output wire [EJ_COR_W-1:0] cor_x_o;
  output wire [EJ_COR_W-1:0] cor_y_o;
  output wire [EJ_ANG_W-1:0] cor_z_o;
  output wire [EJ_COR_SHIFT_W-1:0] cor_shift_o;

  localparam COR_IN_W = EJ_COR_W + 1;
  localparam COR_POS_W = 5;
  localparam COR_XY_W = EJ_COR_XY_W;
  localparam COR_Z_W = EJ_COR_ATAN_W;
  localparam COR_ANGLE_GUARD = COR_Z_W - EJ_ANG_W;
  localparam COR_VECTOR_TOP = 26;
  localparam COR_RECIP_TOP = 28;
  localparam COR_TAIL_DROP = 6;
  localparam COR_MA_W = 24;
  localparam COR_MB_W = 18;
  localparam COR_RAD_DROP = 17;
  localparam COR_PROD_W = COR_MA_W + COR_MB_W;
  localparam COR_SEED_INDEX_LSB = 14;
  localparam COR_RAD_W = COR_RAD_DROP + COR_MB_W;
  localparam COR_D_LSB = 11;
  localparam COR_F_LSB = 14;
  localparam COR_G_DROP = 25;
  localparam COR_ROT_W = COR_XY_W + 22;
  localparam COR_ROT_DROP = 27;
  localparam COR_TURN_DROP = 20;
  localparam COR_TURN_W = COR_TURN_DROP + EJ_ANG_W;
  localparam COR_TURN_Z_SHIFT = 12;
  localparam COR_Q_W = COR_MA_W + 1;
  localparam COR_CTL_W = EJ_COR_OP_W + EJ_COR_TAG_W + 3 + EJ_COR_SHIFT_W;

  localparam [EJ_COR_W-1:0] COR_Q_MAX = {1'b0, {(EJ_COR_W - 1) {1'b1}}};
  localparam [EJ_COR_W-1:0] COR_Q_MIN = {1'b1, {(EJ_COR_W - 1) {1'b0}}};
  localparam [EJ_COR_W-1:0] COR_Q_NEG_MAX = {1'b1, {(EJ_COR_W - 2) {1'b0}}, 1'b1};
  localparam [EJ_ANG_W-1:0] COR_QUARTER = {2'b01, {(EJ_ANG_W - 2) {1'b0}}};
  localparam [EJ_ANG_W-1:0] COR_MINUS_QUARTER = {2'b11, {(EJ_ANG_W - 2) {1'b0}}};
  localparam [EJ_COR_SHIFT_W-1:0] COR_EXP_ZERO_DIVISOR = {1'b0, {(EJ_COR_SHIFT_W - 1) {1'b1}}};

  function automatic [COR_POS_W-1:0] cor_lead;
    input [COR_IN_W-1:0] value;
    integer bit_index;
    begin
      cor_lead = 0;
      for (bit_index = 0; bit_index < COR_IN_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) cor_lead = bit_index[COR_POS_W-1:0];
      end
    end
  endfunction

  // fold and leading ones
  wire cor_is_rotate_d = (cor_op_i == EJ_COR_OP_ROTATE);
  wire cor_is_vector_d = (cor_op_i == EJ_COR_OP_VECTOR);
  wire cor_is_recip_d = (cor_op_i == EJ_COR_OP_RECIP);
  wire cor_x_neg_d = cor_x_i[EJ_COR_W-1];
  wire cor_y_neg_d = cor_y_i[EJ_COR_W-1];
  wire [COR_IN_W-1:0] cor_x_ext_d = {cor_x_neg_d, cor_x_i};
  wire [COR_IN_W-1:0] cor_y_ext_d = {cor_y_neg_d, cor_y_i};
  wire [COR_IN_W-1:0] cor_x_abs_d = cor_x_neg_d ? -cor_x_ext_d : cor_x_ext_d;
  wire [COR_IN_W-1:0] cor_y_abs_d = cor_y_neg_d ? -cor_y_ext_d : cor_y_ext_d;
  wire [COR_IN_W-1:0] cor_y_fold_d = cor_x_neg_d ? -cor_y_ext_d : cor_y_ext_d;
  wire [COR_POS_W-1:0] cor_lead_xy_d = cor_lead(cor_x_abs_d | cor_y_abs_d);
  wire [COR_POS_W-1:0] cor_lead_x_d = cor_lead(cor_x_abs_d);
  wire [COR_POS_W-1:0] cor_lead_y_d = cor_lead(cor_y_abs_d);
  wire [EJ_COR_SHIFT_W-1:0] cor_exp_d = {1'b0, cor_lead_y_d} - {1'b0, cor_lead_x_d};

  // angle fold and start vector
  wire cor_z_flip_d = cor_z_i[EJ_ANG_W-1] ^ cor_z_i[EJ_ANG_W-2];
  wire [EJ_ANG_W-1:0] cor_z_fold_d = {cor_z_i[EJ_ANG_W-1] ^ cor_z_flip_d, cor_z_i[EJ_ANG_W-2:0]};
  wire [COR_XY_W-1:0] cor_start_d = cor_gain_i ? EJ_COR_START_G2 : EJ_COR_START_G1;

  reg [COR_POS_W-1:0] cor_shift_x_d;
  reg [COR_POS_W-1:0] cor_shift_y_d;
  reg [COR_XY_W-1:0] cor_x_d;
  reg [COR_IN_W-1:0] cor_y_d;
  reg [COR_Z_W-1:0] cor_z_d;

  always @(*) begin
    cor_shift_x_d = 0;
    cor_shift_y_d = 0;
    cor_x_d = {{(COR_XY_W - COR_IN_W) {1'b0}}, cor_x_abs_d};
    cor_y_d = cor_y_fold_d;
    cor_z_d = 0;
    if (cor_is_rotate_d) begin
      cor_x_d = cor_z_flip_d ? -cor_start_d : cor_start_d;
      cor_y_d = 0;
      cor_z_d = {cor_z_fold_d, {COR_ANGLE_GUARD{1'b0}}};
    end else if (cor_is_vector_d) begin
      cor_shift_x_d = COR_VECTOR_TOP - cor_lead_xy_d;
      cor_shift_y_d = COR_VECTOR_TOP - cor_lead_xy_d;
    end else if (cor_is_recip_d) begin
      cor_shift_x_d = COR_RECIP_TOP - cor_lead_x_d;
      cor_shift_y_d = COR_RECIP_TOP - cor_lead_y_d;
    end
  end

  reg cor_valid_s1;
  reg [COR_CTL_W-1:0] cor_ctl_s1;
  reg [COR_POS_W-1:0] cor_shift_x_s1;
  reg [COR_POS_W-1:0] cor_shift_y_s1;
  reg [COR_XY_W-1:0] cor_x_s1;
  reg [COR_IN_W-1:0] cor_y_s1;
  reg [COR_Z_W-1:0] cor_z_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_valid_s1 <= 1'b0;
      cor_ctl_s1   <= {COR_CTL_W{1'b0}};
    end else begin
      cor_valid_s1 <= cor_valid_i;
      cor_ctl_s1   <= {cor_op_i, cor_tag_i, cor_x_i == 0, cor_y_i == 0, cor_y_neg_d, cor_exp_d};
    end
  end

  always @(posedge clk) begin
    cor_shift_x_s1 <= cor_shift_x_d;
    cor_shift_y_s1 <= cor_shift_y_d;
    cor_x_s1 <= cor_x_d;
    cor_y_s1 <= cor_y_d;
    cor_z_s1 <= cor_z_d;
  end

  // normalization, feeding micro-rotation 0
  wire [COR_XY_W-1:0] cor_y_wide_s1 = {{(COR_XY_W - COR_IN_W) {cor_y_s1[COR_IN_W-1]}}, cor_y_s1};
  wire [COR_XY_W*(EJ_COR_STAGES+1)-1:0] cor_x_chain;
  wire [COR_XY_W*(EJ_COR_STAGES+1)-1:0] cor_y_chain;
  wire [COR_Z_W*(EJ_COR_STAGES+1)-1:0] cor_z_chain;
  wire [COR_CTL_W*(EJ_COR_STAGES+1)-1:0] cor_ctl_chain;
  wire [EJ_COR_STAGES:0] cor_valid_chain;

  assign cor_x_chain[COR_XY_W-1:0] = cor_x_s1 << cor_shift_x_s1;
  assign cor_y_chain[COR_XY_W-1:0] = cor_y_wide_s1 << cor_shift_y_s1;
  assign cor_z_chain[COR_Z_W-1:0] = cor_z_s1;
  assign cor_ctl_chain[COR_CTL_W-1:0] = cor_ctl_s1;
  assign cor_valid_chain[0] = cor_valid_s1;

  // micro-rotations
  genvar stage;
  generate
    for (stage = 0; stage < EJ_COR_STAGES; stage = stage + 1) begin : g_stage
      wire [COR_XY_W-1:0] x_in = cor_x_chain[stage*COR_XY_W+:COR_XY_W];
      wire [COR_XY_W-1:0] y_in = cor_y_chain[stage*COR_XY_W+:COR_XY_W];
      wire [COR_Z_W-1:0] z_in = cor_z_chain[stage*COR_Z_W+:COR_Z_W];
      wire [COR_CTL_W-1:0] ctl_in = cor_ctl_chain[stage*COR_CTL_W+:COR_CTL_W];
      wire [EJ_COR_OP_W-1:0] op_in = ctl_in[COR_CTL_W-1-:EJ_COR_OP_W];
      wire [COR_XY_W-1:0] x_step = $signed(y_in) >>> stage;
      wire [COR_XY_W-1:0] y_step = $signed(x_in) >>> stage;
      wire [COR_Z_W-1:0] z_step = EJ_COR_ATAN[stage*COR_Z_W+:COR_Z_W];
      wire rotating = (op_in == EJ_COR_OP_ROTATE) || (op_in == EJ_COR_OP_VECTOR);
      wire counterclockwise = (op_in == EJ_COR_OP_ROTATE) ? !z_in[COR_Z_W-1] : y_in[COR_XY_W-1];

      reg valid_q;
      reg [COR_XY_W-1:0] x_q;
      reg [COR_XY_W-1:0] y_q;
      reg [COR_Z_W-1:0] z_q;
      reg [COR_CTL_W-1:0] ctl_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          ctl_q   <= {COR_CTL_W{1'b0}};
        end else begin
          valid_q <= cor_valid_chain[stage];
          ctl_q   <= ctl_in;
        end
      end

      always @(posedge clk) begin
        if (!rotating) begin
          x_q <= x_in;
          y_q <= y_in;
          z_q <= z_in;
        end else if (counterclockwise) begin
          x_q <= x_in - x_step;
          y_q <= y_in + y_step;
          z_q <= z_in - z_step;
        end else begin
          x_q <= x_in + x_step;
          y_q <= y_in - y_step;
          z_q <= z_in + z_step;
        end
      end

      assign cor_x_chain[(stage+1)*COR_XY_W+:COR_XY_W] = x_q;
      assign cor_y_chain[(stage+1)*COR_XY_W+:COR_XY_W] = y_q;
      assign cor_z_chain[(stage+1)*COR_Z_W+:COR_Z_W] = z_q;
      assign cor_ctl_chain[(stage+1)*COR_CTL_W+:COR_CTL_W] = ctl_q;
      assign cor_valid_chain[stage+1] = valid_q;
    end
  endgenerate

  wire [COR_XY_W-1:0] cor_x_r = cor_x_chain[EJ_COR_STAGES*COR_XY_W+:COR_XY_W];
  wire [COR_XY_W-1:0] cor_y_r = cor_y_chain[EJ_COR_STAGES*COR_XY_W+:COR_XY_W];
  wire [COR_Z_W-1:0] cor_z_r = cor_z_chain[EJ_COR_STAGES*COR_Z_W+:COR_Z_W];
  wire [COR_CTL_W-1:0] cor_ctl_r = cor_ctl_chain[EJ_COR_STAGES*COR_CTL_W+:COR_CTL_W];
  wire [EJ_COR_OP_W-1:0] cor_op_r = cor_ctl_r[COR_CTL_W-1-:EJ_COR_OP_W];

  // residual angle in radians
  // 25736 = 2^14 + 2^13 + 2^10 + 2^7 + 2^3 is 2 pi times 2^12
  wire [COR_RAD_W-1:0] cor_z_wide = {{(COR_RAD_W - COR_Z_W) {cor_z_r[COR_Z_W-1]}}, cor_z_r};
  wire [COR_RAD_W-1:0] cor_rad_sum = (cor_z_wide << 14) + (cor_z_wide << 13) +
      (cor_z_wide << 10) + (cor_z_wide << 7) + (cor_z_wide << 3);
  wire [COR_MB_W-1:0] cor_rad = cor_rad_sum[COR_RAD_DROP+:COR_MB_W];

  // divisor into one to two, seed lookup
  wire [1:0] cor_norm = cor_x_r[COR_XY_W-2] ? 2'd0 : (cor_x_r[COR_XY_W-3] ? 2'd1 : 2'd2);
  wire [COR_XY_W-1:0] cor_x_norm = cor_x_r << cor_norm;
  wire [COR_XY_W-1:0] cor_y_norm = cor_y_r << cor_norm;
  wire [COR_MA_W-1:0] cor_divisor = cor_x_norm[COR_TAIL_DROP+:COR_MA_W];
  wire [EJ_RECIP_SEED_BITS-1:0] cor_seed_index =
      cor_divisor[COR_SEED_INDEX_LSB+:EJ_RECIP_SEED_BITS];
  wire [EJ_COR_SEED_W-1:0] cor_seed = ej_cor_seed(cor_seed_index);

  reg [COR_MA_W-1:0] cor_ma_x_d;
  reg [COR_MA_W-1:0] cor_ma_y_d;
  reg [COR_MB_W-1:0] cor_mb_d;

  always @(*) begin
    cor_ma_x_d = cor_divisor;
    cor_ma_y_d = cor_y_norm[COR_TAIL_DROP+:COR_MA_W];
    cor_mb_d   = {{(COR_MB_W - EJ_COR_SEED_W) {1'b0}}, cor_seed};
    if (cor_op_r == EJ_COR_OP_ROTATE) begin
      cor_ma_x_d = cor_x_r[COR_TAIL_DROP+:COR_MA_W];
      cor_ma_y_d = cor_y_r[COR_TAIL_DROP+:COR_MA_W];
      cor_mb_d   = cor_rad;
    end else if (cor_op_r == EJ_COR_OP_VECTOR) begin
      cor_ma_y_d = cor_y_norm[COR_MA_W-1:0];
    end
  end

  reg cor_valid_s14;
  reg cor_valid_s15;
  reg cor_valid_s16;
  reg cor_valid_s17;
  reg [COR_CTL_W-1:0] cor_ctl_s14;
  reg [COR_CTL_W-1:0] cor_ctl_s15;
  reg [COR_CTL_W-1:0] cor_ctl_s16;
  reg [COR_MA_W-1:0] cor_ma_x_s14;
  reg [COR_MA_W-1:0] cor_ma_y_s14;
  reg [COR_MB_W-1:0] cor_mb_s14;
  reg [COR_XY_W-1:0] cor_x_s14;
  reg [COR_XY_W-1:0] cor_y_s14;
  reg [COR_Z_W-1:0] cor_z_s14;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_valid_s14 <= 1'b0;
      cor_valid_s15 <= 1'b0;
      cor_valid_s16 <= 1'b0;
      cor_valid_s17 <= 1'b0;
      cor_ctl_s14   <= {COR_CTL_W{1'b0}};
      cor_ctl_s15   <= {COR_CTL_W{1'b0}};
      cor_ctl_s16   <= {COR_CTL_W{1'b0}};
    end else begin
      cor_valid_s14 <= cor_valid_chain[EJ_COR_STAGES];
      cor_valid_s15 <= cor_valid_s14;
      cor_valid_s16 <= cor_valid_s15;
      cor_valid_s17 <= cor_valid_s16;
      cor_ctl_s14   <= cor_ctl_r;
      cor_ctl_s15   <= cor_ctl_s14;
      cor_ctl_s16   <= cor_ctl_s15;
    end
  end

  always @(posedge clk) begin
    cor_ma_x_s14 <= cor_ma_x_d;
    cor_ma_y_s14 <= cor_ma_y_d;
    cor_mb_s14 <= cor_mb_d;
    cor_x_s14 <= cor_x_r;
    cor_y_s14 <= cor_y_r;
    cor_z_s14 <= cor_z_r;
  end

  // first tail products
  reg [COR_PROD_W-1:0] cor_prod_x_s15;
  reg [COR_PROD_W-1:0] cor_prod_y_s15;
  reg [COR_XY_W-1:0] cor_x_s15;
  reg [COR_XY_W-1:0] cor_y_s15;
  reg [COR_Z_W-1:0] cor_z_s15;

  always @(posedge clk) begin
    cor_prod_x_s15 <= $signed(cor_ma_x_s14) * $signed(cor_mb_s14);
    cor_prod_y_s15 <= $signed(cor_ma_y_s14) * $signed(cor_mb_s14);
    cor_x_s15 <= cor_x_s14;
    cor_y_s15 <= cor_y_s14;
    cor_z_s15 <= cor_z_s14;
  end

  // newton correction and rotation result
  // 1 - x r0 is taken as the complement of the product, which drops one LSB
  // of 2^-36 and keeps the subtraction off the multiplier input
  wire [COR_MB_W-1:0] cor_newton = ~cor_prod_x_s15[COR_D_LSB+:COR_MB_W];
  wire [COR_MA_W-1:0] cor_quotient = cor_prod_y_s15[COR_F_LSB+:COR_MA_W];
  wire [COR_ROT_W-1:0] cor_rot_x_sum =
      {cor_x_s15[COR_XY_W-1], cor_x_s15, {(COR_ROT_W - COR_XY_W - 1) {1'b0}}} -
      {{(COR_ROT_W - COR_PROD_W) {cor_prod_y_s15[COR_PROD_W-1]}}, cor_prod_y_s15} +
      ({{(COR_ROT_W - 1) {1'b0}}, 1'b1} << (COR_ROT_DROP - 1));
  wire [COR_ROT_W-1:0] cor_rot_y_sum =
      {cor_y_s15[COR_XY_W-1], cor_y_s15, {(COR_ROT_W - COR_XY_W - 1) {1'b0}}} +
      {{(COR_ROT_W - COR_PROD_W) {cor_prod_x_s15[COR_PROD_W-1]}}, cor_prod_x_s15} +
      ({{(COR_ROT_W - 1) {1'b0}}, 1'b1} << (COR_ROT_DROP - 1));

  // angle part of the vectoring sum
  // 10430 = 2^13 + 2^11 + 2^8 - 2^6 - 2^1 is 2^16 over 2 pi
  wire [COR_TURN_W-1:0] cor_quotient_wide = {
    {(COR_TURN_W - COR_MA_W) {cor_quotient[COR_MA_W-1]}}, cor_quotient
  };
  wire [COR_TURN_W-1:0] cor_turn_base =
      {cor_z_s15, {COR_TURN_Z_SHIFT{1'b0}}} +
      ({{(COR_TURN_W - 1) {1'b0}}, 1'b1} << (COR_TURN_DROP - 1)) +
      (cor_quotient_wide << 13) + (cor_quotient_wide << 11) + (cor_quotient_wide << 8) -
      (cor_quotient_wide << 6) - (cor_quotient_wide << 1);

  reg [COR_PROD_W-1:0] cor_prod_g_s16;
  reg [COR_MA_W-1:0] cor_quotient_s16;
  reg [COR_TURN_W-1:0] cor_turn_s16;
  reg [EJ_COR_W-1:0] cor_rot_x_s16;
  reg [EJ_COR_W-1:0] cor_rot_y_s16;

  always @(posedge clk) begin
    cor_prod_g_s16 <= $signed(cor_quotient) * $signed(cor_newton);
    cor_quotient_s16 <= cor_quotient;
    cor_turn_s16 <= cor_turn_base;
    cor_rot_x_s16 <= cor_rot_x_sum[COR_ROT_DROP+:EJ_COR_W];
    cor_rot_y_s16 <= cor_rot_y_sum[COR_ROT_DROP+:EJ_COR_W];
  end

  // final sums
  wire [EJ_COR_OP_W-1:0] cor_op_s16 = cor_ctl_s16[COR_CTL_W-1-:EJ_COR_OP_W];
  wire [EJ_COR_TAG_W-1:0] cor_tag_s16 = cor_ctl_s16[COR_CTL_W-EJ_COR_OP_W-1-:EJ_COR_TAG_W];
  wire cor_x_zero_s16 = cor_ctl_s16[EJ_COR_SHIFT_W+2];
  wire cor_y_zero_s16 = cor_ctl_s16[EJ_COR_SHIFT_W+1];
  wire cor_y_neg_s16 = cor_ctl_s16[EJ_COR_SHIFT_W];
  wire [EJ_COR_SHIFT_W-1:0] cor_exp_s16 = cor_ctl_s16[EJ_COR_SHIFT_W-1:0];

  localparam COR_GS_W = COR_PROD_W - COR_G_DROP;
  wire [COR_GS_W-1:0] cor_g_floor = cor_prod_g_s16[COR_PROD_W-1:COR_G_DROP];
  wire [COR_TURN_W-1:0] cor_g_wide = {
    {(COR_TURN_W - COR_GS_W) {cor_g_floor[COR_GS_W-1]}}, cor_g_floor
  };
  wire [COR_TURN_W-1:0] cor_turn_sum = cor_turn_s16 + (cor_g_wide << 13) + (cor_g_wide << 11) +
      (cor_g_wide << 8) - (cor_g_wide << 6) - (cor_g_wide << 1);

  wire [COR_PROD_W:0] cor_g_half = {cor_prod_g_s16[COR_PROD_W-1], cor_prod_g_s16} +
      ({{COR_PROD_W{1'b0}}, 1'b1} << (COR_G_DROP - 1));
  wire [COR_PROD_W-COR_G_DROP:0] cor_g_round = cor_g_half[COR_PROD_W:COR_G_DROP];
  wire [COR_Q_W-1:0] cor_q_sum = {cor_quotient_s16[COR_MA_W-1], cor_quotient_s16} +
      {{(COR_Q_W - COR_PROD_W + COR_G_DROP - 1) {cor_g_round[COR_PROD_W-COR_G_DROP]}}, cor_g_round};
  wire cor_q_over = cor_q_sum[COR_Q_W-1] != cor_q_sum[COR_Q_W-2];
  wire [EJ_COR_W-1:0] cor_q_sat = cor_q_over ? (cor_q_sum[COR_Q_W-1] ? COR_Q_MIN : COR_Q_MAX) :
      cor_q_sum[EJ_COR_W-1:0];

  reg [EJ_COR_W-1:0] cor_x_d17;
  reg [EJ_COR_W-1:0] cor_y_d17;
  reg [EJ_ANG_W-1:0] cor_z_d17;
  reg [EJ_COR_SHIFT_W-1:0] cor_shift_d17;

  always @(*) begin
    cor_x_d17 = 0;
    cor_y_d17 = 0;
    cor_z_d17 = 0;
    cor_shift_d17 = 0;
    case (cor_op_s16)
      EJ_COR_OP_ROTATE: begin
        cor_x_d17 = cor_rot_x_s16;
        cor_y_d17 = cor_rot_y_s16;
      end
      EJ_COR_OP_VECTOR: begin
        if (!cor_x_zero_s16) begin
          cor_z_d17 = cor_turn_sum[COR_TURN_DROP+:EJ_ANG_W];
        end else if (!cor_y_zero_s16) begin
          cor_z_d17 = cor_y_neg_s16 ? COR_MINUS_QUARTER : COR_QUARTER;
        end
      end
      EJ_COR_OP_RECIP: begin
        if (cor_x_zero_s16) begin
          cor_y_d17 = cor_y_neg_s16 ? COR_Q_NEG_MAX : COR_Q_MAX;
          cor_shift_d17 = COR_EXP_ZERO_DIVISOR;
        end else if (!cor_y_zero_s16) begin
          cor_y_d17 = cor_q_sat;
          cor_shift_d17 = cor_exp_s16;
        end
      end
      default: begin
        cor_x_d17 = 0;
      end
    endcase
  end

  reg [EJ_COR_TAG_W-1:0] cor_tag_s17;
  reg [EJ_COR_W-1:0] cor_x_s17;
  reg [EJ_COR_W-1:0] cor_y_s17;
  reg [EJ_ANG_W-1:0] cor_z_s17;
  reg [EJ_COR_SHIFT_W-1:0] cor_shift_s17;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_tag_s17 <= {EJ_COR_TAG_W{1'b0}};
    end else begin
      cor_tag_s17 <= cor_tag_s16;
    end
  end

  always @(posedge clk) begin
    cor_x_s17 <= cor_x_d17;
    cor_y_s17 <= cor_y_d17;
    cor_z_s17 <= cor_z_d17;
    cor_shift_s17 <= cor_shift_d17;
  end

  // bits below each rounding point
  wire cor_unused = &{
    1'b0,
    cor_rad_sum[COR_RAD_DROP-1:0],
    cor_x_norm[COR_TAIL_DROP-1:0],
    cor_rot_x_sum[COR_ROT_W-1],
    cor_rot_x_sum[COR_ROT_DROP-1:0],
    cor_rot_y_sum[COR_ROT_W-1],
    cor_rot_y_sum[COR_ROT_DROP-1:0],
    cor_turn_sum[COR_TURN_DROP-1:0],
    cor_g_half[COR_G_DROP-1:0]
  };

  assign cor_valid_o = cor_valid_s17;
  assign cor_tag_o = cor_tag_s17;
  assign cor_x_o = cor_x_s17;
  assign cor_y_o = cor_y_s17;
  assign cor_z_o = cor_z_s17;
  assign cor_shift_o = cor_shift_s17;

endmodule
