module ej_esp_qr (
    clk,
    rst_n,
    qr_start_i,
    qr_stop_i,
    qr_k_i,
    qr_h_i,
    qr_h_o,
    qr_done_o,
    qr_nu_o,
    qr_count_o,
    qr_steps_o,
    qr_cap_o,
    qr_fewer_o,
    qr_rot_valid_o,
    qr_rot_op_o,
    qr_rot_tag_o,
    qr_rot_shift_o,
    qr_rot_a0_o,
    qr_rot_a1_o,
    qr_rot_b0_o,
    qr_rot_b1_o,
    qr_rot_b2_o,
    qr_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    qr_cor_valid_o,
    qr_cor_op_o,
    qr_cor_tag_o,
    qr_cor_gain_o,
    qr_cor_x_o,
    qr_cor_y_o,
    qr_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i
);

  `include "ej_defs.vh"

  localparam DIM = 4;
  localparam CELLS = DIM * DIM;
  localparam POS_W = 2;
  localparam SLOTS = DIM - 1;
  localparam MAG_W = EJ_A_W + 1;
  localparam WIDE_W = EJ_A_W + 2;
  localparam PAIR_SUM_W = EJ_ACC_W + 3;

  localparam TURN_W = 2;
  localparam [TURN_W-1:0] TURN_PLUS = 2'd1;
  localparam [TURN_W-1:0] TURN_MINUS = 2'd2;

  localparam [EJ_ROT_TAG_W-1:0] TAG_ROW = 8'h31;
  localparam [EJ_ROT_TAG_W-1:0] TAG_COL = 8'h32;
  localparam [EJ_ROT_TAG_W-1:0] TAG_PAIR = 8'h33;

  localparam [MAG_W-1:0] DEFLATE = EJ_ESP_DEFLATE;
  localparam [EJ_ESP_QR_W-1:0] QR_CAP = EJ_ESP_QR_CAP;
  localparam PAIR_SHIFT = 6;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_ANG = 4'd1;
  localparam [STATE_W-1:0] ST_ANG_WAIT = 4'd2;
  localparam [STATE_W-1:0] ST_ROW_WAIT = 4'd3;
  localparam [STATE_W-1:0] ST_COL = 4'd4;
  localparam [STATE_W-1:0] ST_COL_WAIT = 4'd5;
  localparam [STATE_W-1:0] ST_DRIVE = 4'd6;
  localparam [STATE_W-1:0] ST_PAIR_WAIT = 4'd7;
  localparam [STATE_W-1:0] ST_CAP = 4'd8;
  localparam [STATE_W-1:0] ST_SHIFT = 4'd9;
  localparam [STATE_W-1:0] ST_FINISH = 4'd10;
  localparam [STATE_W-1:0] ST_UNSHIFT = 4'd11;

  input wire clk;
  input wire rst_n;
  input wire qr_start_i;
  input wire qr_stop_i;
  input wire [EJ_K_W-1:0] qr_k_i;
  input wire [CELLS*EJ_A_W-1:0] qr_h_i;
  output wire [CELLS*EJ_A_W-1:0] qr_h_o;
  output reg qr_done_o;
  output reg [EJ_K_MAX*EJ_A_W-1:0] qr_nu_o;
  output reg [EJ_K_W-1:0] qr_count_o;
  output reg [EJ_ESP_QR_W-1:0] qr_steps_o;
  output reg qr_cap_o;
  output reg qr_fewer_o;
  output reg qr_rot_valid_o;
  output reg [EJ_ROT_OP_W-1:0] qr_rot_op_o;
  output reg [EJ_ROT_TAG_W-1:0] qr_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] qr_rot_shift_o;
  output reg [EJ_LANES*EJ_LANE_A_W-1:0] qr_rot_a0_o;
  output reg [EJ_LANES*EJ_LANE_A_W-1:0] qr_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] qr_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire qr_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] qr_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] qr_cor_tag_o;
  output wire qr_cor_gain_o;
  output wire [EJ_COR_W-1:0] qr_cor_x_o;
  output wire [EJ_COR_W-1:0] qr_cor_y_o;
  output wire [EJ_ANG_W-1:0] qr_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;

  assign qr_rot_shift_o = {EJ_ROT_SHIFT_W{1'b0}};
  assign qr_rot_b2_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};

  // every lane of a rotation takes the same coefficients, and the lanes beside the pair test
  // multiply zero operands, so one copy of each b operand is kept
  reg [EJ_LANE_B_W-1:0] qr_rot_b0_q;
  reg [EJ_LANE_B_W-1:0] qr_rot_b1_q;
  reg [EJ_LANE_B_W-1:0] qr_rot_b3_q;

  assign qr_rot_b0_o = {EJ_LANES{qr_rot_b0_q}};
  assign qr_rot_b1_o = {EJ_LANES{qr_rot_b1_q}};
  assign qr_rot_b3_o = {{((EJ_LANES - 1) * EJ_LANE_B_W) {1'b0}}, qr_rot_b3_q};

  function automatic [EJ_A_W-1:0] element;
    input [CELLS*EJ_A_W-1:0] matrix;
    input [POS_W-1:0] row;
    input [POS_W-1:0] col;
    integer entry;
    begin
      element = {EJ_A_W{1'b0}};
      for (entry = 0; entry < CELLS; entry = entry + 1) begin
        if ({row, col} == entry[2*POS_W-1:0]) element = matrix[entry*EJ_A_W+:EJ_A_W];
      end
    end
  endfunction

  function automatic [MAG_W-1:0] magnitude;
    input [EJ_A_W-1:0] value;
    begin
      magnitude = value[EJ_A_W-1] ? -{1'b1, value} : {1'b0, value};
    end
  endfunction

  function automatic [EJ_A_W-1:0] sat_a;
    input [WIDE_W-1:0] value;
    begin
      if (value[WIDE_W-1] && !(&value[WIDE_W-2:EJ_A_W-1])) begin
        sat_a = {1'b1, {(EJ_A_W - 1) {1'b0}}};
      end else if (!value[WIDE_W-1] && (|value[WIDE_W-2:EJ_A_W-1])) begin
        sat_a = {1'b0, {(EJ_A_W - 1) {1'b1}}};
      end else begin
        sat_a = value[EJ_A_W-1:0];
      end
    end
  endfunction

  // the scaled block never holds -2^23, but a quarter turn of it must not wrap
  function automatic [EJ_A_W-1:0] negate;
    input [EJ_A_W-1:0] value;
    begin
      if (value == {1'b1, {(EJ_A_W - 1) {1'b0}}}) begin
        negate = {1'b0, {(EJ_A_W - 1) {1'b1}}};
      end else begin
        negate = -value;
      end
    end
  endfunction

  function automatic [WIDE_W-1:0] widen;
    input [EJ_A_W-1:0] value;
    begin
      widen = {{(WIDE_W - EJ_A_W) {value[EJ_A_W-1]}}, value};
    end
  endfunction

  // state
  reg [STATE_W-1:0] qr_state_q;
  reg [EJ_K_W-1:0] qr_k_q;
  reg [EJ_K_W-1:0] qr_size_q;
  reg [POS_W-1:0] qr_lo_q;
  reg [POS_W-1:0] qr_p_q;
  reg [POS_W-1:0] qr_c_q;
  reg qr_hess_q;
  reg qr_mark_q;
  reg signed [MAG_W-1:0] qr_mu_q;
  reg [MAG_W-1:0] qr_sb_q;
  reg [SLOTS*TURN_W-1:0] qr_turn_q;
  reg [SLOTS*EJ_OMC_W-1:0] qr_omc_q;
  reg [SLOTS*EJ_SIN_W-1:0] qr_sin_q;
  reg [SLOTS-1:0] qr_ident_q;

  reg [CELLS*EJ_A_W-1:0] qr_h_step;
  wire qr_shift_now;
  wire qr_p_last;
  wire [POS_W-1:0] qr_hi;
  wire [POS_W-1:0] qr_k_top;
  wire [POS_W-1:0] qr_zc;
  wire [POS_W-1:0] qr_range_lo;
  wire [POS_W-1:0] qr_range_hi;

  assign qr_hi = qr_size_q[POS_W-1:0] - 1'b1;
  assign qr_k_top = qr_k_q[POS_W-1:0] - 1'b1;
  assign qr_zc = qr_hess_q ? qr_c_q : qr_p_q;
  assign qr_range_lo = qr_hess_q ? {POS_W{1'b0}} : qr_lo_q;
  assign qr_range_hi = qr_hess_q ? qr_k_top : qr_hi;

  // givens engine
  wire giv_start;
  wire giv_done;
  wire giv_identity;
  wire [TURN_W-1:0] giv_turn;
  wire [EJ_OMC_W-1:0] giv_omc;
  wire [EJ_SIN_W-1:0] giv_sin;

  wire [EJ_A_W-1:0] giv_x;
  wire [EJ_A_W-1:0] giv_y;

  // the first rotation of a step starts with the shifted diagonal element as it is written
  assign giv_start = (qr_state_q == ST_ANG || qr_shift_now) && !qr_stop_i && !qr_start_i;
  assign giv_x = qr_shift_now ? element(
      qr_h_step, qr_lo_q, qr_lo_q
  ) : element(
      qr_h_i, qr_p_q, qr_zc
  );
  assign giv_y = qr_shift_now ? element(
      qr_h_i, qr_lo_q + 1'b1, qr_lo_q
  ) : element(
      qr_h_i, qr_p_q + 1'b1, qr_zc
  );

  ej_esp_givens u_givens (
      .clk(clk),
      .rst_n(rst_n),
      .giv_start_i(giv_start),
      .giv_x_i(giv_x),
      .giv_y_i(giv_y),
      .giv_done_o(giv_done),
      .giv_identity_o(giv_identity),
      .giv_turn_o(giv_turn),
      .giv_omc_o(giv_omc),
      .giv_sin_o(giv_sin),
      .giv_cor_valid_o(qr_cor_valid_o),
      .giv_cor_op_o(qr_cor_op_o),
      .giv_cor_tag_o(qr_cor_tag_o),
      .giv_cor_gain_o(qr_cor_gain_o),
      .giv_cor_x_o(qr_cor_x_o),
      .giv_cor_y_o(qr_cor_y_o),
      .giv_cor_z_o(qr_cor_z_o),
      .cor_valid_i(cor_valid_i),
      .cor_tag_i(cor_tag_i),
      .cor_x_i(cor_x_i),
      .cor_y_i(cor_y_i),
      .cor_z_i(cor_z_i)
  );

  // deflation
  reg [DIM-1:0] qr_sub_big;
  reg [POS_W-1:0] qr_lo;
  integer i;

  always @(*) begin
    qr_sub_big = {DIM{1'b0}};
    for (i = 1; i < DIM; i = i + 1) begin
      qr_sub_big[i] = magnitude(element(qr_h_i, i[POS_W-1:0], i[POS_W-1:0] - 1'b1)) > DEFLATE;
    end
    qr_lo = qr_hi;
    for (i = DIM - 1; i > 0; i = i - 1) begin
      if (qr_size_q > i[EJ_K_W-1:0] && qr_lo == i[POS_W-1:0] && qr_sub_big[i]) begin
        qr_lo = i[POS_W-1:0] - 1'b1;
      end
    end
  end

  // shift and last subdiagonal
  wire [EJ_A_W-1:0] qr_last_diag;
  wire [MAG_W-1:0] qr_last_sub;
  wire signed [MAG_W-1:0] qr_mu_d;

  assign qr_last_diag = element(qr_h_i, qr_hi, qr_hi);
  assign qr_last_sub = magnitude(element(qr_h_i, qr_hi, qr_hi - 1'b1));
  assign qr_mu_d = $signed(
      {qr_last_diag[EJ_A_W-1], qr_last_diag}
  ) + $signed(
      qr_mark_q ? qr_last_sub : {MAG_W{1'b0}}
  );

  // complex-pair test on the trailing 2 x 2 block
  wire [POS_W-1:0] qr_hi_less;
  wire [EJ_A_W-1:0] qr_pair_a;
  wire [EJ_A_W-1:0] qr_pair_b;
  wire [EJ_A_W-1:0] qr_pair_c;
  wire [EJ_A_W-1:0] qr_pair_d;
  wire [WIDE_W-1:0] qr_pair_mean;
  wire signed [PAIR_SUM_W-1:0] qr_pair_sum;
  wire qr_complex;

  assign qr_hi_less = qr_hi - 1'b1;
  assign qr_pair_a = element(qr_h_i, qr_hi_less, qr_hi_less);
  assign qr_pair_b = element(qr_h_i, qr_hi_less, qr_hi);
  assign qr_pair_c = element(qr_h_i, qr_hi, qr_hi_less);
  assign qr_pair_d = sat_a(widen(qr_pair_a) - widen(qr_last_diag));
  assign qr_pair_mean = (widen(qr_pair_a) + widen(qr_last_diag)) >> 1;
  assign qr_pair_sum = $signed(
      {{3{rot_acc0_i[EJ_ACC_W-1]}}, rot_acc0_i[EJ_ACC_W-1:0]}
  ) + $signed(
      {rot_acc1_i[EJ_ACC_W-1], rot_acc1_i[EJ_ACC_W-1:0], 2'b00}
  );
  assign qr_complex = qr_pair_sum < 0;

  wire qr_unused = ^{qr_pair_c[PAIR_SHIFT-1:0], qr_pair_mean[WIDE_W-1:EJ_A_W]};

  // lane results of this unit
  wire qr_row_result;
  wire qr_col_result;
  wire qr_pair_result;

  assign qr_row_result  = (qr_state_q == ST_ROW_WAIT) && rot_valid_i && (rot_tag_i == TAG_ROW);
  assign qr_col_result  = (qr_state_q == ST_COL_WAIT) && rot_valid_i && (rot_tag_i == TAG_COL);
  assign qr_pair_result = (qr_state_q == ST_PAIR_WAIT) && rot_valid_i && (rot_tag_i == TAG_PAIR);

  // rotation pass operands, lane l takes column l of a row pass or row l of a column pass
  wire qr_row_issue;
  wire qr_col_issue;
  wire qr_col_skip;
  wire [TURN_W-1:0] qr_pass_turn;
  wire [EJ_OMC_W-1:0] qr_pass_omc;
  wire [EJ_SIN_W-1:0] qr_pass_sin;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] qr_pass_a0;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] qr_pass_a1;
  reg [EJ_A_W-1:0] qr_first;
  reg [EJ_A_W-1:0] qr_second;
  reg qr_in_range;
  integer lane;

  assign qr_row_issue = (qr_state_q == ST_ANG_WAIT) && giv_done && !giv_identity;
  assign qr_col_skip  = qr_ident_q[qr_p_q];
  assign qr_col_issue = (qr_state_q == ST_COL) && !qr_stop_i && !qr_col_skip;

  // kept rotation of the column pass
  reg [TURN_W-1:0] qr_slot_turn;
  reg [EJ_OMC_W-1:0] qr_slot_omc;
  reg [EJ_SIN_W-1:0] qr_slot_sin;
  integer step;

  always @(*) begin
    qr_slot_turn = {TURN_W{1'b0}};
    qr_slot_omc  = {EJ_OMC_W{1'b0}};
    qr_slot_sin  = {EJ_SIN_W{1'b0}};
    for (step = 0; step < SLOTS; step = step + 1) begin
      if (qr_p_q == step[POS_W-1:0]) begin
        qr_slot_turn = qr_turn_q[step*TURN_W+:TURN_W];
        qr_slot_omc  = qr_omc_q[step*EJ_OMC_W+:EJ_OMC_W];
        qr_slot_sin  = qr_sin_q[step*EJ_SIN_W+:EJ_SIN_W];
      end
    end
  end

  assign qr_pass_turn = qr_row_issue ? giv_turn : qr_slot_turn;
  assign qr_pass_omc  = qr_row_issue ? giv_omc : qr_slot_omc;
  assign qr_pass_sin  = qr_row_issue ? giv_sin : qr_slot_sin;

  always @(*) begin
    for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
      if (qr_row_issue) begin
        qr_first  = element(qr_h_i, qr_p_q, lane[POS_W-1:0]);
        qr_second = element(qr_h_i, qr_p_q + 1'b1, lane[POS_W-1:0]);
      end else begin
        qr_first  = element(qr_h_i, lane[POS_W-1:0], qr_p_q);
        qr_second = element(qr_h_i, lane[POS_W-1:0], qr_p_q + 1'b1);
      end
      qr_in_range = lane[POS_W-1:0] >= qr_range_lo && lane[POS_W-1:0] <= qr_range_hi;
      if (!qr_in_range) begin
        qr_pass_a0[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = {EJ_LANE_A_W{1'b0}};
        qr_pass_a1[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = {EJ_LANE_A_W{1'b0}};
      end else if (qr_pass_turn == TURN_PLUS) begin
        qr_pass_a0[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = negate(qr_second);
        qr_pass_a1[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = qr_first;
      end else if (qr_pass_turn == TURN_MINUS) begin
        qr_pass_a0[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = qr_second;
        qr_pass_a1[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = negate(qr_first);
      end else begin
        qr_pass_a0[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = qr_first;
        qr_pass_a1[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = qr_second;
      end
    end
  end

  // lane requests
  wire qr_pair_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_rot_valid_o <= 1'b0;
      qr_rot_op_o <= EJ_ROT_OP_ROTATE;
      qr_rot_tag_o <= {EJ_ROT_TAG_W{1'b0}};
      qr_rot_a0_o <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
      qr_rot_a1_o <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
      qr_rot_b0_q <= {EJ_LANE_B_W{1'b0}};
      qr_rot_b1_q <= {EJ_LANE_B_W{1'b0}};
      qr_rot_b3_q <= {EJ_LANE_B_W{1'b0}};
    end else if (qr_row_issue || qr_col_issue) begin
      qr_rot_valid_o <= 1'b1;
      qr_rot_op_o <= EJ_ROT_OP_ROTATE;
      qr_rot_tag_o <= qr_row_issue ? TAG_ROW : TAG_COL;
      qr_rot_a0_o <= qr_pass_a0;
      qr_rot_a1_o <= qr_pass_a1;
      qr_rot_b0_q <= qr_pass_omc;
      qr_rot_b1_q <= qr_pass_sin;
      qr_rot_b3_q <= {EJ_LANE_B_W{1'b0}};
    end else if (qr_pair_issue) begin
      qr_rot_valid_o <= 1'b1;
      qr_rot_op_o <= EJ_ROT_OP_DOT;
      qr_rot_tag_o <= TAG_PAIR;
      qr_rot_a0_o <= {{((EJ_LANES - 1) * EJ_LANE_A_W) {1'b0}}, qr_pair_d};
      qr_rot_a1_o <= {{((EJ_LANES - 1) * EJ_LANE_A_W) {1'b0}}, qr_pair_b};
      qr_rot_b0_q <= qr_pair_d[EJ_A_W-1:PAIR_SHIFT];
      qr_rot_b1_q <= {EJ_LANE_B_W{1'b0}};
      qr_rot_b3_q <= qr_pair_c[EJ_A_W-1:PAIR_SHIFT];
    end else begin
      qr_rot_valid_o <= 1'b0;
      qr_rot_op_o <= EJ_ROT_OP_ROTATE;
      qr_rot_tag_o <= {EJ_ROT_TAG_W{1'b0}};
      qr_rot_a0_o <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
      qr_rot_a1_o <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
      qr_rot_b0_q <= {EJ_LANE_B_W{1'b0}};
      qr_rot_b1_q <= {EJ_LANE_B_W{1'b0}};
      qr_rot_b3_q <= {EJ_LANE_B_W{1'b0}};
    end
  end

  // the shift and the shift back take cycles of their own, after the pair test result and
  // after the last column pass is written, because a lane result arrives too late in the
  // cycle for the diagonal arithmetic and the givens operands
  wire qr_unshift_now;

  assign qr_shift_now   = (qr_state_q == ST_SHIFT);
  assign qr_unshift_now = (qr_state_q == ST_UNSHIFT);

  reg [EJ_A_W-1:0] qr_diag;
  integer j;

  always @(*) begin
    qr_h_step = qr_h_i;
    qr_diag   = {EJ_A_W{1'b0}};
    if (qr_shift_now || qr_unshift_now) begin
      for (j = 0; j < DIM; j = j + 1) begin
        if (j[POS_W-1:0] >= qr_lo_q && j[POS_W-1:0] <= qr_hi) begin
          qr_diag = qr_h_i[(DIM*j+j)*EJ_A_W+:EJ_A_W];
          qr_h_step[(DIM*j+j)*EJ_A_W+:EJ_A_W] = qr_shift_now ?
              sat_a(widen(qr_diag) - {qr_mu_q[MAG_W-1], qr_mu_q}) :
              sat_a(widen(qr_diag) + {qr_mu_q[MAG_W-1], qr_mu_q});
        end
      end
    end
  end

  // pass results as they would be written, lane l holding column l of a row pass or row l
  // of a column pass
  reg [CELLS*EJ_A_W-1:0] qr_h_pass;
  wire qr_row_wait;
  wire [POS_W-1:0] qr_p_next;
  integer cell_row;
  integer cell_col;

  assign qr_row_wait = (qr_state_q == ST_ROW_WAIT);
  assign qr_p_next   = qr_p_q + 1'b1;

  always @(*) begin
    qr_h_pass = qr_h_i;
    for (cell_row = 0; cell_row < DIM; cell_row = cell_row + 1) begin
      for (cell_col = 0; cell_col < DIM; cell_col = cell_col + 1) begin
        if (qr_row_wait) begin
          if (cell_col[POS_W-1:0] >= qr_range_lo && cell_col[POS_W-1:0] <= qr_range_hi) begin
            if (cell_row[POS_W-1:0] == qr_p_q) begin
              qr_h_pass[(DIM*cell_row+cell_col)*EJ_A_W+:EJ_A_W] = rot_r0_i[cell_col*EJ_A_W+:EJ_A_W];
            end
            if (cell_row[POS_W-1:0] == qr_p_next) begin
              qr_h_pass[(DIM*cell_row+cell_col)*EJ_A_W+:EJ_A_W] = rot_r1_i[cell_col*EJ_A_W+:EJ_A_W];
            end
          end
          if (cell_row[POS_W-1:0] == qr_p_next && cell_col[POS_W-1:0] == qr_zc) begin
            qr_h_pass[(DIM*cell_row+cell_col)*EJ_A_W+:EJ_A_W] = {EJ_A_W{1'b0}};
          end
        end else if (cell_row[POS_W-1:0] >= qr_range_lo && cell_row[POS_W-1:0] <= qr_range_hi) begin
          if (cell_col[POS_W-1:0] == qr_p_q) begin
            qr_h_pass[(DIM*cell_row+cell_col)*EJ_A_W+:EJ_A_W] = rot_r0_i[cell_row*EJ_A_W+:EJ_A_W];
          end
          if (cell_col[POS_W-1:0] == qr_p_next) begin
            qr_h_pass[(DIM*cell_row+cell_col)*EJ_A_W+:EJ_A_W] = rot_r1_i[cell_row*EJ_A_W+:EJ_A_W];
          end
        end
      end
    end
  end

  // matrix updates, written back to the registers that hold H; the late lane result only
  // selects the written pass
  assign qr_h_o = (qr_row_result || qr_col_result) ? qr_h_pass : qr_h_step;

  // eigenvalue list
  reg qr_append;
  reg [EJ_A_W-1:0] qr_append_value;

  always @(*) begin
    qr_append = 1'b0;
    qr_append_value = qr_last_diag;
    case (qr_state_q)
      ST_DRIVE: begin
        qr_append = !qr_stop_i && qr_size_q != {EJ_K_W{1'b0}} && qr_lo == qr_hi;
      end
      ST_PAIR_WAIT: begin
        qr_append = qr_pair_result && qr_complex;
        qr_append_value = qr_pair_mean[EJ_A_W-1:0];
      end
      ST_CAP: begin
        qr_append = 1'b1;
        qr_append_value = element(qr_h_i, qr_p_q, qr_p_q);
      end
      default: begin
        qr_append = 1'b0;
      end
    endcase
  end

  // sequence
  wire qr_hess_next_col;
  reg [STATE_W-1:0] qr_state_d;

  assign qr_pair_issue = (qr_state_q == ST_DRIVE) && !qr_stop_i && !qr_start_i &&
      qr_size_q > 3'd1 && qr_lo != qr_hi && qr_lo == qr_hi_less;
  assign qr_p_last = (qr_p_q + 1'b1 == qr_hi);
  assign qr_hess_next_col = ({1'b0, qr_c_q} + 3'd3 < qr_k_q);

  always @(*) begin
    qr_state_d = qr_state_q;
    case (qr_state_q)
      ST_ANG: begin
        qr_state_d = qr_stop_i ? ST_FINISH : ST_ANG_WAIT;
      end
      ST_ANG_WAIT: begin
        if (giv_done && !giv_identity) begin
          qr_state_d = ST_ROW_WAIT;
        end else if (giv_done) begin
          qr_state_d = (qr_hess_q || qr_p_last) ? ST_COL : ST_ANG;
        end
      end
      ST_ROW_WAIT: begin
        if (qr_row_result) qr_state_d = (qr_hess_q || qr_p_last) ? ST_COL : ST_ANG;
      end
      ST_COL: begin
        if (qr_stop_i) begin
          qr_state_d = ST_FINISH;
        end else if (!qr_col_skip) begin
          qr_state_d = ST_COL_WAIT;
        end else if (qr_hess_q) begin
          qr_state_d = (qr_p_q == qr_c_q + 1'b1 && !qr_hess_next_col) ? ST_DRIVE : ST_ANG;
        end else begin
          qr_state_d = qr_p_last ? ST_UNSHIFT : ST_COL;
        end
      end
      ST_COL_WAIT: begin
        if (qr_col_result && qr_hess_q) begin
          qr_state_d = (qr_p_q == qr_c_q + 1'b1 && !qr_hess_next_col) ? ST_DRIVE : ST_ANG;
        end else if (qr_col_result) begin
          qr_state_d = qr_p_last ? ST_UNSHIFT : ST_COL;
        end
      end
      ST_DRIVE: begin
        if (qr_stop_i || qr_size_q <= 3'd1) begin
          qr_state_d = ST_FINISH;
        end else if (qr_lo == qr_hi) begin
          qr_state_d = ST_DRIVE;
        end else if (qr_lo == qr_hi_less) begin
          qr_state_d = ST_PAIR_WAIT;
        end else begin
          qr_state_d = (qr_steps_o == QR_CAP) ? ST_CAP : ST_SHIFT;
        end
      end
      ST_PAIR_WAIT: begin
        if (qr_pair_result && qr_complex) begin
          qr_state_d = ST_DRIVE;
        end else if (qr_pair_result && qr_steps_o == QR_CAP) begin
          qr_state_d = ST_CAP;
        end else if (qr_pair_result) begin
          qr_state_d = qr_stop_i ? ST_FINISH : ST_SHIFT;
        end
      end
      ST_CAP: begin
        if (qr_p_q == qr_hi) qr_state_d = ST_FINISH;
      end
      ST_SHIFT: begin
        qr_state_d = qr_stop_i ? ST_FINISH : ST_ANG_WAIT;
      end
      ST_UNSHIFT: begin
        qr_state_d = ST_DRIVE;
      end
      ST_FINISH: begin
        qr_state_d = ST_IDLE;
      end
      default: begin
        qr_state_d = ST_IDLE;
      end
    endcase
    if (qr_start_i) begin
      qr_state_d = (qr_k_i >= 3'd3) ? ST_ANG : ST_DRIVE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_state_q <= ST_IDLE;
      qr_done_o  <= 1'b0;
    end else begin
      qr_state_q <= qr_state_d;
      qr_done_o  <= (qr_state_q == ST_FINISH) && !qr_start_i;
    end
  end

  // loop indices and marks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_k_q <= {EJ_K_W{1'b0}};
      qr_size_q <= {EJ_K_W{1'b0}};
      qr_lo_q <= {POS_W{1'b0}};
      qr_p_q <= {POS_W{1'b0}};
      qr_c_q <= {POS_W{1'b0}};
      qr_hess_q <= 1'b0;
      qr_mark_q <= 1'b0;
      qr_steps_o <= {EJ_ESP_QR_W{1'b0}};
      qr_cap_o <= 1'b0;
      qr_fewer_o <= 1'b0;
    end else if (qr_start_i) begin
      qr_k_q <= qr_k_i;
      qr_size_q <= qr_k_i;
      qr_lo_q <= {POS_W{1'b0}};
      qr_p_q <= qr_k_i[POS_W-1:0] - 2'd2;
      qr_c_q <= {POS_W{1'b0}};
      qr_hess_q <= (qr_k_i >= 3'd3);
      qr_mark_q <= 1'b0;
      qr_steps_o <= {EJ_ESP_QR_W{1'b0}};
      qr_cap_o <= 1'b0;
      qr_fewer_o <= 1'b0;
    end else begin
      case (qr_state_q)
        ST_ANG_WAIT, ST_ROW_WAIT: begin
          if (!qr_hess_q && ((giv_done && giv_identity && qr_state_q == ST_ANG_WAIT) ||
                             qr_row_result)) begin
            qr_p_q <= qr_p_last ? qr_lo_q : qr_p_q + 1'b1;
          end
        end
        ST_COL, ST_COL_WAIT: begin
          if ((qr_state_q == ST_COL && !qr_stop_i && qr_col_skip) || qr_col_result) begin
            if (!qr_hess_q) begin
              qr_p_q <= qr_p_q + 1'b1;
            end else if (qr_p_q != qr_c_q + 1'b1) begin
              qr_p_q <= qr_p_q - 1'b1;
            end else if (qr_hess_next_col) begin
              qr_c_q <= qr_c_q + 1'b1;
              qr_p_q <= qr_k_top - 1'b1;
            end else begin
              qr_hess_q <= 1'b0;
            end
          end
        end
        ST_UNSHIFT: begin
          qr_steps_o <= qr_steps_o + 1'b1;
          qr_mark_q  <= {qr_last_sub, 1'b0} > {1'b0, qr_sb_q};
        end
        ST_DRIVE: begin
          qr_lo_q <= qr_lo;
          qr_p_q  <= {POS_W{1'b0}};
          if (qr_append) begin
            qr_size_q <= qr_size_q - 1'b1;
            qr_mark_q <= 1'b0;
          end
        end
        ST_PAIR_WAIT: begin
          if (qr_pair_result && qr_complex) begin
            qr_size_q  <= qr_size_q - 3'd2;
            qr_mark_q  <= 1'b0;
            qr_fewer_o <= 1'b1;
          end
        end
        ST_CAP: begin
          qr_p_q <= qr_p_q + 1'b1;
          if (qr_p_q == qr_hi) qr_cap_o <= 1'b1;
        end
        ST_SHIFT: begin
          qr_p_q <= qr_lo_q;
        end
        default: begin
        end
      endcase
    end
  end

  // shift, kept while the driver decides
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_mu_q <= {MAG_W{1'b0}};
      qr_sb_q <= {MAG_W{1'b0}};
    end else if (qr_state_q == ST_DRIVE || qr_state_q == ST_PAIR_WAIT) begin
      qr_mu_q <= qr_mu_d;
      qr_sb_q <= qr_last_sub;
    end
  end

  // rotations of the current step, replayed on the columns
  integer kept;
  integer replay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_ident_q <= {SLOTS{1'b1}};
    end else if (qr_state_q == ST_ANG_WAIT && giv_done) begin
      for (kept = 0; kept < SLOTS; kept = kept + 1) begin
        if (qr_p_q == kept[POS_W-1:0]) qr_ident_q[kept] <= giv_identity;
      end
    end
  end

  always @(posedge clk) begin
    if (qr_state_q == ST_ANG_WAIT && giv_done) begin
      for (replay = 0; replay < SLOTS; replay = replay + 1) begin
        if (qr_p_q == replay[POS_W-1:0]) begin
          qr_turn_q[replay*TURN_W+:TURN_W] <= giv_turn;
          qr_omc_q[replay*EJ_OMC_W+:EJ_OMC_W] <= giv_omc;
          qr_sin_q[replay*EJ_SIN_W+:EJ_SIN_W] <= giv_sin;
        end
      end
    end
  end

  // eigenvalues
  integer found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qr_nu_o <= {(EJ_K_MAX * EJ_A_W) {1'b0}};
      qr_count_o <= {EJ_K_W{1'b0}};
    end else if (qr_start_i) begin
      qr_nu_o <= {(EJ_K_MAX * EJ_A_W) {1'b0}};
      qr_count_o <= {EJ_K_W{1'b0}};
    end else begin
      if (qr_append) begin
        for (found = 0; found < EJ_K_MAX; found = found + 1) begin
          if (qr_count_o[POS_W-1:0] == found[POS_W-1:0]) begin
            qr_nu_o[found*EJ_A_W+:EJ_A_W] <= qr_append_value;
          end
        end
        qr_count_o <= qr_count_o + 1'b1;
      end
    end
  end

endmodule
