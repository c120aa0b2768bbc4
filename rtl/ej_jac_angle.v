module ej_jac_angle (
    clk,
    rst_n,
    ang_own_i,
    ang_clear_i,
    ang_p_i,
    ang_q_i,
    ang_valid_i,
    ang_phantom_i,
    ang_row_done_i,
    ang_diag_i,
    ang_apq_i,
    ang_omc_o,
    ang_sin_o,
    ang_done_o,
    jac_cor_valid_o,
    jac_cor_op_o,
    jac_cor_tag_o,
    jac_cor_gain_o,
    jac_cor_x_o,
    jac_cor_y_o,
    jac_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i
);

  `include "ej_defs.vh"

  parameter M_MAX = EJ_M_MAX;

  localparam PAIRS = M_MAX / 2;
  localparam PAIR_W = 3;
  localparam IDX_W = $clog2(M_MAX);
  localparam TAG_ROTATE = EJ_COR_TAG_W - 1;
  localparam DIFF_W = EJ_A_W + 1;

  // a pivot of at most three LSB is not rotated
  localparam SKIP_BITS = 2;
  localparam OMC_SUM_W = EJ_COR_W + 2;
  localparam signed [EJ_COR_W:0] SIN_MAX = (1 <<< (EJ_SIN_W - 1)) - 1;
  localparam signed [EJ_COR_W:0] SIN_MIN = -(1 <<< (EJ_SIN_W - 1));
  localparam signed [OMC_SUM_W-1:0] OMC_MAX = (1 <<< EJ_OMC_W) - 1;
  localparam signed [OMC_SUM_W-1:0] OMC_ONE = 1 <<< (EJ_COR_W - 2);

  input wire clk;
  input wire rst_n;
  input wire ang_own_i;
  input wire ang_clear_i;
  input wire [PAIRS*EJ_IDX_W-1:0] ang_p_i;
  input wire [PAIRS*EJ_IDX_W-1:0] ang_q_i;
  input wire [PAIRS-1:0] ang_valid_i;
  input wire ang_phantom_i;
  input wire [M_MAX-1:0] ang_row_done_i;
  input wire [M_MAX*EJ_A_W-1:0] ang_diag_i;
  input wire [PAIRS*EJ_A_W-1:0] ang_apq_i;
  output reg [PAIRS*EJ_OMC_W-1:0] ang_omc_o;
  output reg [PAIRS*EJ_SIN_W-1:0] ang_sin_o;
  output wire ang_done_o;
  output reg jac_cor_valid_o;
  output reg [EJ_COR_OP_W-1:0] jac_cor_op_o;
  output reg [EJ_COR_TAG_W-1:0] jac_cor_tag_o;
  output wire jac_cor_gain_o;
  output reg [EJ_COR_W-1:0] jac_cor_x_o;
  output reg [EJ_COR_W-1:0] jac_cor_y_o;
  output reg [EJ_ANG_W-1:0] jac_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;

  assign jac_cor_gain_o = 1'b0;

  // table reads, written as plain multiplexers
  function automatic [EJ_IDX_W-1:0] pick_index;
    input [PAIRS*EJ_IDX_W-1:0] table_bus;
    input [PAIR_W-1:0] sel;
    integer e;
    begin
      pick_index = {EJ_IDX_W{1'b0}};
      for (e = 0; e < PAIRS; e = e + 1) begin
        if (sel == e[PAIR_W-1:0]) pick_index = table_bus[e*EJ_IDX_W+:EJ_IDX_W];
      end
    end
  endfunction

  function automatic [EJ_A_W-1:0] pick_diag;
    input [M_MAX*EJ_A_W-1:0] table_bus;
    input [EJ_IDX_W-1:0] sel;
    integer e;
    begin
      pick_diag = {EJ_A_W{1'b0}};
      for (e = 0; e < M_MAX; e = e + 1) begin
        if (sel == e[EJ_IDX_W-1:0]) pick_diag = table_bus[e*EJ_A_W+:EJ_A_W];
      end
    end
  endfunction

  function automatic [EJ_A_W-1:0] pick_pivot;
    input [PAIRS*EJ_A_W-1:0] table_bus;
    input [PAIR_W-1:0] sel;
    integer e;
    begin
      pick_pivot = {EJ_A_W{1'b0}};
      for (e = 0; e < PAIRS; e = e + 1) begin
        if (sel == e[PAIR_W-1:0]) pick_pivot = table_bus[e*EJ_A_W+:EJ_A_W];
      end
    end
  endfunction

  // pair status
  reg [PAIRS-1:0] ang_issued_q;
  reg [PAIRS-1:0] ang_done_q;
  reg [PAIRS-1:0] ang_real;
  reg [PAIRS-1:0] ang_ready;
  reg [PAIRS-1:0] ang_small;
  integer l;

  always @(*) begin
    for (l = 0; l < PAIRS; l = l + 1) begin
      ang_real[l] = ang_valid_i[l] && !(l == 0 && ang_phantom_i);
      ang_ready[l] = ang_real[l] && ang_row_done_i[ang_p_i[l*EJ_IDX_W+:IDX_W]] &&
          ang_row_done_i[ang_q_i[l*EJ_IDX_W+:IDX_W]];
      ang_small[l] = ang_apq_i[l*EJ_A_W+SKIP_BITS+:EJ_A_W-SKIP_BITS] == {(EJ_A_W - SKIP_BITS) {1'b0}} ||
          (ang_apq_i[l*EJ_A_W+SKIP_BITS+:EJ_A_W-SKIP_BITS] == {(EJ_A_W - SKIP_BITS) {1'b1}} &&
           ang_apq_i[l*EJ_A_W+:SKIP_BITS] != {SKIP_BITS{1'b0}});
    end
  end

  assign ang_done_o = &(ang_done_q | ~ang_real);

  // results
  wire ang_vec_result;
  wire ang_rot_result;

  assign ang_vec_result = ang_own_i && cor_valid_i && !cor_tag_i[TAG_ROTATE];
  assign ang_rot_result = ang_own_i && cor_valid_i && cor_tag_i[TAG_ROTATE];

  // pick the lowest ready pair
  reg ang_sel_valid_q;
  reg [PAIR_W-1:0] ang_sel_pair_q;
  reg ang_vec_valid_q;
  reg [PAIR_W-1:0] ang_vec_pair_q;
  reg [EJ_COR_W-1:0] ang_vec_x_q;
  reg [EJ_COR_W-1:0] ang_vec_y_q;
  wire ang_vec_fire;
  wire ang_vec_free;
  wire ang_sel_free;
  wire [PAIRS-1:0] ang_cand;
  wire [PAIRS-1:0] ang_skip;
  reg [PAIR_W-1:0] ang_pick;
  reg ang_pick_valid;

  assign ang_vec_fire = ang_vec_valid_q && !ang_vec_result;
  assign ang_vec_free = !ang_vec_valid_q || ang_vec_fire;
  assign ang_sel_free = !ang_sel_valid_q || ang_vec_free;
  assign ang_cand = ang_ready & ~ang_small & ~ang_issued_q;
  assign ang_skip = ang_ready & ang_small & ~ang_issued_q;

  always @(*) begin
    ang_pick = {PAIR_W{1'b0}};
    ang_pick_valid = 1'b0;
    for (l = PAIRS - 1; l >= 0; l = l - 1) begin
      if (ang_cand[l]) begin
        ang_pick = l[PAIR_W-1:0];
        ang_pick_valid = 1'b1;
      end
    end
  end

  // vectoring operands
  wire [EJ_IDX_W-1:0] ang_vec_p;
  wire [EJ_IDX_W-1:0] ang_vec_q;
  wire signed [EJ_A_W-1:0] ang_app;
  wire signed [EJ_A_W-1:0] ang_aqq;
  wire signed [EJ_A_W-1:0] ang_apq;
  wire signed [DIFF_W-1:0] ang_diff;
  wire signed [DIFF_W-1:0] ang_twice;
  reg [EJ_COR_W-1:0] ang_x_sat;
  reg [EJ_COR_W-1:0] ang_y_sat;

  assign ang_vec_p = pick_index(ang_p_i, ang_sel_pair_q);
  assign ang_vec_q = pick_index(ang_q_i, ang_sel_pair_q);
  assign ang_app   = pick_diag(ang_diag_i, ang_vec_p);
  assign ang_aqq   = pick_diag(ang_diag_i, ang_vec_q);
  assign ang_apq   = pick_pivot(ang_apq_i, ang_sel_pair_q);
  assign ang_diff  = {ang_aqq[EJ_A_W-1], ang_aqq} - {ang_app[EJ_A_W-1], ang_app};
  assign ang_twice = {ang_apq, 1'b0};

  always @(*) begin
    if (ang_diff[DIFF_W-1] != ang_diff[DIFF_W-2]) begin
      ang_x_sat = {ang_diff[DIFF_W-1], {(EJ_COR_W - 1) {~ang_diff[DIFF_W-1]}}};
    end else begin
      ang_x_sat = ang_diff[EJ_COR_W-1:0];
    end
    if (ang_twice[DIFF_W-1] != ang_twice[DIFF_W-2]) begin
      ang_y_sat = {ang_twice[DIFF_W-1], {(EJ_COR_W - 1) {~ang_twice[DIFF_W-1]}}};
    end else begin
      ang_y_sat = ang_twice[EJ_COR_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_sel_valid_q <= 1'b0;
      ang_vec_valid_q <= 1'b0;
    end else if (ang_clear_i) begin
      ang_sel_valid_q <= 1'b0;
      ang_vec_valid_q <= 1'b0;
    end else begin
      if (ang_sel_free) begin
        ang_sel_valid_q <= ang_pick_valid;
      end
      if (ang_vec_free) begin
        ang_vec_valid_q <= ang_sel_valid_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_sel_pair_q <= {PAIR_W{1'b0}};
      ang_vec_pair_q <= {PAIR_W{1'b0}};
    end else begin
      if (!ang_clear_i && ang_sel_free) begin
        ang_sel_pair_q <= ang_pick;
      end
      if (!ang_clear_i && ang_vec_free && ang_sel_valid_q) begin
        ang_vec_pair_q <= ang_sel_pair_q;
      end
    end
  end

  always @(posedge clk) begin
    if (!ang_clear_i && ang_vec_free && ang_sel_valid_q) begin
      ang_vec_x_q <= ang_x_sat;
      ang_vec_y_q <= ang_y_sat;
    end
  end

  // cordic request, the rotate of a returned angle goes first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jac_cor_valid_o <= 1'b0;
      jac_cor_op_o <= EJ_COR_OP_ROTATE;
      jac_cor_tag_o <= {EJ_COR_TAG_W{1'b0}};
      jac_cor_x_o <= {EJ_COR_W{1'b0}};
      jac_cor_y_o <= {EJ_COR_W{1'b0}};
      jac_cor_z_o <= {EJ_ANG_W{1'b0}};
    end else if (ang_vec_result) begin
      jac_cor_valid_o <= 1'b1;
      jac_cor_op_o <= EJ_COR_OP_ROTATE;
      jac_cor_tag_o <= {1'b1, cor_tag_i[EJ_COR_TAG_W-2:0]};
      jac_cor_x_o <= {EJ_COR_W{1'b0}};
      jac_cor_y_o <= {EJ_COR_W{1'b0}};
      jac_cor_z_o <= {cor_z_i[EJ_ANG_W-1], cor_z_i[EJ_ANG_W-1:1]};
    end else if (ang_vec_fire && !ang_clear_i) begin
      jac_cor_valid_o <= 1'b1;
      jac_cor_op_o <= EJ_COR_OP_VECTOR;
      jac_cor_tag_o <= {{(EJ_COR_TAG_W - PAIR_W) {1'b0}}, ang_vec_pair_q};
      jac_cor_x_o <= ang_vec_x_q;
      jac_cor_y_o <= ang_vec_y_q;
      jac_cor_z_o <= {EJ_ANG_W{1'b0}};
    end else begin
      jac_cor_valid_o <= 1'b0;
    end
  end

  // coefficient rounding
  wire signed [EJ_COR_W-1:0] ang_cos;
  wire signed [EJ_COR_W-1:0] ang_sin;
  wire signed [EJ_COR_W:0] ang_sin_sum;
  wire signed [EJ_COR_W:0] ang_sin_round;
  wire signed [OMC_SUM_W-1:0] ang_omc_diff;
  wire signed [OMC_SUM_W-1:0] ang_omc_sum;
  wire signed [OMC_SUM_W-1:0] ang_omc_round;
  reg [EJ_SIN_W-1:0] ang_sin_code;
  reg [EJ_OMC_W-1:0] ang_omc_code;
  wire [PAIR_W-1:0] ang_rot_pair;

  assign ang_cos = cor_x_i;
  assign ang_sin = cor_y_i;
  assign ang_rot_pair = cor_tag_i[PAIR_W-1:0];
  assign ang_sin_sum = {ang_sin[EJ_COR_W-1], ang_sin} + 16 - {{EJ_COR_W{1'b0}}, ang_sin[EJ_COR_W-1]};
  assign ang_sin_round = ang_sin_sum >>> 5;
  assign ang_omc_diff = OMC_ONE - {{2{ang_cos[EJ_COR_W-1]}}, ang_cos};
  assign ang_omc_sum = ang_omc_diff + 4 - {{(OMC_SUM_W - 1) {1'b0}}, ang_omc_diff[OMC_SUM_W-1]};
  assign ang_omc_round = ang_omc_sum >>> 3;

  always @(*) begin
    if (ang_sin_round > SIN_MAX) begin
      ang_sin_code = {1'b0, {(EJ_SIN_W - 1) {1'b1}}};
    end else if (ang_sin_round < SIN_MIN) begin
      ang_sin_code = {1'b1, {(EJ_SIN_W - 1) {1'b0}}};
    end else begin
      ang_sin_code = ang_sin_round[EJ_SIN_W-1:0];
    end
    if (ang_omc_round[OMC_SUM_W-1]) begin
      ang_omc_code = {EJ_OMC_W{1'b0}};
    end else if (ang_omc_round > OMC_MAX) begin
      ang_omc_code = {EJ_OMC_W{1'b1}};
    end else begin
      ang_omc_code = ang_omc_round[EJ_OMC_W-1:0];
    end
  end

  reg [PAIRS*EJ_OMC_W-1:0] ang_omc_d;
  reg [PAIRS*EJ_SIN_W-1:0] ang_sin_d;

  always @(*) begin
    ang_omc_d = ang_omc_o;
    ang_sin_d = ang_sin_o;
    for (l = 0; l < PAIRS; l = l + 1) begin
      if (ang_rot_result && ang_rot_pair == l[PAIR_W-1:0]) begin
        ang_omc_d[l*EJ_OMC_W+:EJ_OMC_W] = ang_omc_code;
        ang_sin_d[l*EJ_SIN_W+:EJ_SIN_W] = ang_sin_code;
      end
    end
  end

  // a skipped pair keeps the identity from the clear
  always @(posedge clk) begin
    if (ang_clear_i) begin
      ang_omc_o <= {(PAIRS * EJ_OMC_W) {1'b0}};
      ang_sin_o <= {(PAIRS * EJ_SIN_W) {1'b0}};
    end else begin
      ang_omc_o <= ang_omc_d;
      ang_sin_o <= ang_sin_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_issued_q <= {PAIRS{1'b0}};
      ang_done_q   <= {PAIRS{1'b0}};
    end else if (ang_clear_i) begin
      ang_issued_q <= {PAIRS{1'b0}};
      ang_done_q   <= {PAIRS{1'b0}};
    end else begin
      ang_issued_q <= ang_issued_q | ang_skip |
          ((ang_pick_valid && ang_sel_free) ? ({{(PAIRS - 1) {1'b0}}, 1'b1} << ang_pick) :
           {PAIRS{1'b0}});
      ang_done_q <= ang_done_q | ang_skip |
          (ang_rot_result ? ({{(PAIRS - 1) {1'b0}}, 1'b1} << ang_rot_pair) : {PAIRS{1'b0}});
    end
  end

endmodule
