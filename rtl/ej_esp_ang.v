module ej_esp_ang (
    clk,
    rst_n,
    ang_start_i,
    ang_stop_i,
    ang_k_i,
    ang_m_i,
    ang_q_i,
    ang_d_i,
    ang_nu_i,
    ang_count_i,
    ang_done_o,
    ang_angle_o,
    ang_nang_o,
    ang_cor_valid_o,
    ang_cor_op_o,
    ang_cor_tag_o,
    ang_cor_gain_o,
    ang_cor_x_o,
    ang_cor_y_o,
    ang_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i
);

  `include "ej_defs.vh"

  localparam M_W = 3;
  localparam Q_W = 6;
  localparam POS_W = 2;
  localparam MAG_W = EJ_A_W + 1;
  localparam LEAD_W = 5;
  localparam SHIFT_W = 8;
  localparam SUM_W = EJ_ANG_W + 1;
  localparam ROUND_BITS = EJ_ANG_W - EJ_Q15_W - 1;

  // tags carry the eigenvalue index in their low bits
  localparam [EJ_COR_TAG_W-POS_W-1:0] TAG_BASE = 6'h11;

  // pencil angles PHI_m of the K + 1 rotations
  localparam signed [EJ_ANG_W-1:0] PHI_K2_1 = 24'sd2796203;
  localparam signed [EJ_ANG_W-1:0] PHI_K3_1 = 24'sd2097152;
  localparam signed [EJ_ANG_W-1:0] PHI_K3_2 = 24'sd4194304;
  localparam signed [EJ_ANG_W-1:0] PHI_K4_1 = 24'sd1677722;
  localparam signed [EJ_ANG_W-1:0] PHI_K4_2 = 24'sd3355443;

  input wire clk;
  input wire rst_n;
  input wire ang_start_i;
  input wire ang_stop_i;
  input wire [EJ_K_W-1:0] ang_k_i;
  input wire [M_W-1:0] ang_m_i;
  input wire [Q_W-1:0] ang_q_i;
  input wire [EJ_A_W-1:0] ang_d_i;
  input wire [EJ_K_MAX*EJ_A_W-1:0] ang_nu_i;
  input wire [EJ_K_W-1:0] ang_count_i;
  output reg ang_done_o;
  output reg [EJ_K_MAX*EJ_Q15_W-1:0] ang_angle_o;
  output reg [EJ_K_W-1:0] ang_nang_o;
  output reg ang_cor_valid_o;
  output reg [EJ_COR_OP_W-1:0] ang_cor_op_o;
  output reg [EJ_COR_TAG_W-1:0] ang_cor_tag_o;
  output wire ang_cor_gain_o;
  output reg [EJ_COR_W-1:0] ang_cor_x_o;
  output reg [EJ_COR_W-1:0] ang_cor_y_o;
  output wire [EJ_ANG_W-1:0] ang_cor_z_o;
  input wire cor_valid_i;
  // the index bits of the tag and the vector outputs are not used by this unit
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EJ_ANG_W-1:0] cor_z_i;

  assign ang_cor_gain_o = 1'b0;
  assign ang_cor_z_o = {EJ_ANG_W{1'b0}};

  // significant bits of a value, its sign bit not counted
  function automatic [LEAD_W-1:0] width_of;
    input [MAG_W-1:0] value;
    integer b;
    begin
      width_of = {LEAD_W{1'b0}};
      for (b = 0; b < MAG_W - 1; b = b + 1) begin
        if (value[b] != value[MAG_W-1]) width_of = b[LEAD_W-1:0] + 1'b1;
      end
    end
  endfunction

  // left for a positive amount, right with the sign for a negative one
  function automatic [EJ_COR_W-1:0] align;
    input [MAG_W-1:0] value;
    input [SHIFT_W-1:0] amount;
    reg [SHIFT_W-1:0] right;
    // the aligned value fits the operand, so the top bit only repeats the sign
    /* verilator lint_off UNUSEDSIGNAL */
    reg [  MAG_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      shifted = {MAG_W{1'b0}};
      right   = -amount;
      if (!amount[SHIFT_W-1]) begin
        align = value[EJ_COR_W-1:0] << amount[LEAD_W-1:0];
      end else if (right >= MAG_W) begin
        align = {EJ_COR_W{value[MAG_W-1]}};
      end else begin
        shifted = $signed(value) >>> right[LEAD_W-1:0];
        align   = shifted[EJ_COR_W-1:0];
      end
    end
  endfunction

  reg signed [EJ_ANG_W-1:0] ang_phi;

  always @(*) begin
    case ({
      ang_k_i, ang_m_i
    })
      {3'd2, 3'd1} : ang_phi = PHI_K2_1;
      {3'd2, 3'd2} : ang_phi = -PHI_K2_1;
      {3'd3, 3'd1} : ang_phi = PHI_K3_1;
      {3'd3, 3'd2} : ang_phi = PHI_K3_2;
      {3'd3, 3'd3} : ang_phi = -PHI_K3_1;
      {3'd4, 3'd1} : ang_phi = PHI_K4_1;
      {3'd4, 3'd2} : ang_phi = PHI_K4_2;
      {3'd4, 3'd3} : ang_phi = -PHI_K4_2;
      {3'd4, 3'd4} : ang_phi = -PHI_K4_1;
      default: ang_phi = {EJ_ANG_W{1'b0}};
    endcase
  end

  // job operands
  // The pencil and QR results stay on the inputs until the unit is done, so
  // none of them is copied here.
  reg ang_busy_q;
  reg ang_prep_q;
  reg ang_issue_q;
  reg [EJ_K_W-1:0] ang_next_q;
  reg [EJ_K_W-1:0] ang_sent_q;
  reg [EJ_K_W-1:0] ang_back_q;
  reg [MAG_W-1:0] ang_x_q;
  reg [SHIFT_W-1:0] ang_x_bits_q;

  wire [EJ_K_W-1:0] ang_count;
  wire ang_d_neg;
  wire [SHIFT_W-1:0] ang_q_wide;
  wire [SHIFT_W-1:0] ang_q_left;
  wire [SHIFT_W-1:0] ang_q_right;

  assign ang_count   = (ang_count_i > EJ_K_MAX) ? EJ_K_MAX : ang_count_i;
  assign ang_d_neg   = ang_d_i[EJ_A_W-1];
  assign ang_q_wide  = {{(SHIFT_W - Q_W) {ang_q_i[Q_W-1]}}, ang_q_i};
  assign ang_q_left  = ang_q_i[Q_W-1] ? {SHIFT_W{1'b0}} : ang_q_wide;
  assign ang_q_right = ang_q_i[Q_W-1] ? -ang_q_wide : {SHIFT_W{1'b0}};

  // |d| and its bits after the shift of H, once per job
  wire [ MAG_W-1:0] ang_x_d;
  wire [LEAD_W-1:0] ang_x_width;

  assign ang_x_d = ang_d_neg ? -{1'b1, ang_d_i} : {1'b0, ang_d_i};
  assign ang_x_width = width_of(ang_x_d);

  // issue stage 1: sgn(d) nu and its bits after the shift of H
  reg ang_s1_valid_q;
  reg [POS_W-1:0] ang_s1_index_q;
  reg [MAG_W-1:0] ang_s1_y_q;
  reg [SHIFT_W-1:0] ang_s1_y_bits_q;
  wire ang_take;
  wire [MAG_W-1:0] ang_y_d;
  wire [SHIFT_W-1:0] ang_y_bits_d;

  assign ang_take = ang_issue_q && !ang_stop_i && (ang_next_q != ang_count);
  reg [EJ_A_W-1:0] ang_nu_pick;
  integer pick;

  always @(*) begin
    ang_nu_pick = {EJ_A_W{1'b0}};
    for (pick = 0; pick < EJ_K_MAX; pick = pick + 1) begin
      if (ang_next_q[POS_W-1:0] == pick[POS_W-1:0]) ang_nu_pick = ang_nu_i[pick*EJ_A_W+:EJ_A_W];
    end
  end

  assign ang_y_d = ang_d_neg ? -{ang_nu_pick[EJ_A_W-1], ang_nu_pick} :
      {ang_nu_pick[EJ_A_W-1], ang_nu_pick};
  assign ang_y_bits_d = (ang_y_d == {MAG_W{1'b0}}) ? {SHIFT_W{1'b0}} :
      {{(SHIFT_W - LEAD_W) {1'b0}}, width_of(
      ang_y_d
  )} + ang_q_right;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_s1_valid_q <= 1'b0;
      ang_s1_index_q <= {POS_W{1'b0}};
      ang_s1_y_q <= {MAG_W{1'b0}};
      ang_s1_y_bits_q <= {SHIFT_W{1'b0}};
    end else begin
      ang_s1_valid_q <= ang_take;
      if (ang_take) begin
        ang_s1_index_q <= ang_next_q[POS_W-1:0];
        ang_s1_y_q <= ang_y_d;
        ang_s1_y_bits_q <= ang_y_bits_d;
      end
    end
  end

  // issue stage 2: the common right shift n, then the aligned pair
  wire [SHIFT_W-1:0] ang_over;
  wire [SHIFT_W-1:0] ang_n;

  assign ang_over = (ang_x_bits_q > ang_s1_y_bits_q) ? ang_x_bits_q : ang_s1_y_bits_q;
  assign ang_n = (ang_over > EJ_COR_W - 1) ? ang_over - (EJ_COR_W - 1) : {SHIFT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_cor_valid_o <= 1'b0;
      ang_cor_op_o <= EJ_COR_OP_ROTATE;
      ang_cor_tag_o <= {EJ_COR_TAG_W{1'b0}};
      ang_cor_x_o <= {EJ_COR_W{1'b0}};
      ang_cor_y_o <= {EJ_COR_W{1'b0}};
    end else if (ang_s1_valid_q) begin
      ang_cor_valid_o <= 1'b1;
      ang_cor_op_o <= EJ_COR_OP_VECTOR;
      ang_cor_tag_o <= {TAG_BASE, ang_s1_index_q};
      ang_cor_x_o <= align(ang_x_q, ang_q_left - ang_n);
      ang_cor_y_o <= align(ang_s1_y_q, ang_q_right - ang_n);
    end else begin
      ang_cor_valid_o <= 1'b0;
      ang_cor_op_o <= EJ_COR_OP_ROTATE;
      ang_cor_tag_o <= {EJ_COR_TAG_W{1'b0}};
      ang_cor_x_o <= {EJ_COR_W{1'b0}};
      ang_cor_y_o <= {EJ_COR_W{1'b0}};
    end
  end

  // angle: z + PHI_m rounded to Q1.15, wrapping
  wire ang_result;
  wire signed [SUM_W-1:0] ang_sum;
  // only the bits of the wrapped Q1.15 result are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] ang_sum_round;
  /* verilator lint_on UNUSEDSIGNAL */
  reg ang_u_valid_q;
  reg [EJ_Q15_W-1:0] ang_u_q;

  assign ang_result = ang_busy_q && cor_valid_i && (cor_tag_i[EJ_COR_TAG_W-1:POS_W] == TAG_BASE);
  assign ang_sum = $signed(
      {cor_z_i[EJ_ANG_W-1], cor_z_i}
  ) + $signed(
      {ang_phi[EJ_ANG_W-1], ang_phi}
  );
  assign ang_sum_round = ang_sum + (1 <<< (ROUND_BITS - 1)) - {{(SUM_W - 1) {1'b0}}, ang_sum[SUM_W-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_u_valid_q <= 1'b0;
      ang_u_q <= {EJ_Q15_W{1'b0}};
    end else begin
      ang_u_valid_q <= ang_result;
      if (ang_result) ang_u_q <= ang_sum_round[ROUND_BITS+:EJ_Q15_W];
    end
  end

  // ascending insertion, a new angle goes in front of every larger one
  reg [EJ_K_MAX-1:0] ang_before;
  wire [EJ_K_MAX-1:0] ang_shift;
  reg [EJ_K_MAX*EJ_Q15_W-1:0] ang_angle_d;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] ang_angle_down;
  integer e;

  assign ang_shift = {ang_before[EJ_K_MAX-2:0], 1'b0};
  assign ang_angle_down = {ang_angle_o[(EJ_K_MAX-1)*EJ_Q15_W-1:0], {EJ_Q15_W{1'b0}}};

  always @(*) begin
    for (e = 0; e < EJ_K_MAX; e = e + 1) begin
      ang_before[e] = (e[EJ_K_W-1:0] >= ang_nang_o) ||
          ($signed(ang_u_q) < $signed(ang_angle_o[e*EJ_Q15_W+:EJ_Q15_W]));
    end
    ang_angle_d = ang_angle_o;
    for (e = 0; e < EJ_K_MAX; e = e + 1) begin
      if (ang_before[e] && !ang_shift[e]) begin
        ang_angle_d[e*EJ_Q15_W+:EJ_Q15_W] = ang_u_q;
      end else if (ang_before[e]) begin
        ang_angle_d[e*EJ_Q15_W+:EJ_Q15_W] = ang_angle_down[e*EJ_Q15_W+:EJ_Q15_W];
      end
    end
  end

  // sequence
  wire ang_drained;

  assign ang_drained = !ang_take && !ang_s1_valid_q && !ang_cor_valid_o && (ang_back_q == ang_sent_q) &&
      !ang_u_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_busy_q <= 1'b0;
      ang_prep_q <= 1'b0;
      ang_issue_q <= 1'b0;
      ang_done_o <= 1'b0;
      ang_next_q <= {EJ_K_W{1'b0}};
      ang_sent_q <= {EJ_K_W{1'b0}};
      ang_back_q <= {EJ_K_W{1'b0}};
      ang_x_q <= {MAG_W{1'b0}};
      ang_x_bits_q <= {SHIFT_W{1'b0}};
      ang_angle_o <= {(EJ_K_MAX * EJ_Q15_W) {1'b0}};
      ang_nang_o <= {EJ_K_W{1'b0}};
    end else if (ang_start_i) begin
      ang_busy_q  <= 1'b1;
      ang_prep_q  <= 1'b1;
      ang_issue_q <= 1'b0;
      ang_done_o  <= 1'b0;
      ang_next_q  <= {EJ_K_W{1'b0}};
      ang_sent_q  <= {EJ_K_W{1'b0}};
      ang_back_q  <= {EJ_K_W{1'b0}};
      ang_angle_o <= {(EJ_K_MAX * EJ_Q15_W) {1'b0}};
      ang_nang_o  <= {EJ_K_W{1'b0}};
    end else begin
      ang_done_o <= 1'b0;
      if (ang_prep_q) begin
        ang_prep_q <= 1'b0;
        ang_issue_q <= 1'b1;
        ang_x_q <= ang_x_d;
        ang_x_bits_q <= (ang_x_d == {MAG_W{1'b0}}) ? {SHIFT_W{1'b0}} :
            {{(SHIFT_W - LEAD_W) {1'b0}}, ang_x_width} + ang_q_left;
      end
      if (ang_take) begin
        ang_next_q <= ang_next_q + 1'b1;
      end
      if (ang_s1_valid_q) begin
        ang_sent_q <= ang_sent_q + 1'b1;
      end
      if (ang_result) begin
        ang_back_q <= ang_back_q + 1'b1;
      end
      if (ang_u_valid_q) begin
        ang_angle_o <= ang_angle_d;
        ang_nang_o  <= ang_nang_o + 1'b1;
      end
      if (ang_busy_q && ang_issue_q && ang_drained && (ang_stop_i || ang_next_q == ang_count)) begin
        ang_busy_q  <= 1'b0;
        ang_issue_q <= 1'b0;
        ang_done_o  <= 1'b1;
      end
    end
  end

endmodule
