module ej_spec_pair (
    clk,
    rst_n,
    pair_hand_off_i,
    pair_found_i,
    pair_ctx_i,
    pair_start_i,
    pair_stop_i,
    pair_own_i,
    issue_busy_i,
    prep_snap_i,
    prep_snap_valid_i,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    rot_valid_i,
    rot_tag_i,
    rot_acc0_i,
    rot_acc1_i,
    pair_ctx_o,
    pair_arm0_stop_o,
    pair_next_o,
    pair_snap_o,
    pair_cor_valid_o,
    pair_cor_z_o,
    pair_cor_tag_o,
    pair_rot_valid_o,
    pair_rot_op_o,
    pair_rot_tag_o,
    pair_rot_a0_o,
    pair_rot_a1_o,
    pair_rot_b0_o,
    pair_rot_b1_o,
    pair_rot_b2_o,
    pair_rot_b3_o,
    pair_done_o,
    pair_stopped_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"
  `include "ej_spec_defs.vh"

  localparam LANE_W = 2;
  localparam FIELD_W = 22;
  localparam BEAMS = 2 * EJ_LANES;
  localparam PRODUCT_W = 5;
  localparam [PRODUCT_W-1:0] PRODUCTS = 5'd22;

  input wire clk;
  input wire rst_n;
  input wire pair_hand_off_i;
  input wire [EJ_K_W-1:0] pair_found_i;
  input wire [EJ_CTX_W-1:0] pair_ctx_i;
  input wire pair_start_i;
  input wire pair_stop_i;
  input wire pair_own_i;
  input wire issue_busy_i;
  input wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_i;
  input wire prep_snap_valid_i;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire [EJ_CTX_W-1:0] pair_ctx_o;
  output wire pair_arm0_stop_o;
  output wire pair_next_o;
  output wire [EJ_SNAP_IDX_W-1:0] pair_snap_o;
  output wire pair_cor_valid_o;
  output wire [EJ_ANG_W-1:0] pair_cor_z_o;
  output wire [EJ_COR_TAG_W-1:0] pair_cor_tag_o;
  output wire pair_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] pair_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] pair_rot_tag_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] pair_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] pair_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] pair_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] pair_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] pair_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] pair_rot_b3_o;
  output wire pair_done_o;
  output wire pair_stopped_o;

  // states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] PAIR_IDLE = 4'd0;
  localparam [STATE_W-1:0] PAIR_REQ = 4'd1;
  localparam [STATE_W-1:0] PAIR_WAIT = 4'd2;
  localparam [STATE_W-1:0] PAIR_BEAM = 4'd3;
  localparam [STATE_W-1:0] PAIR_SETTLE = 4'd4;
  localparam [STATE_W-1:0] PAIR_PROD = 4'd5;
  localparam [STATE_W-1:0] PAIR_NEXT = 4'd6;
  localparam [STATE_W-1:0] PAIR_MAP = 4'd7;
  localparam [STATE_W-1:0] PAIR_DRAIN = 4'd8;
  localparam [STATE_W-1:0] PAIR_DONE = 4'd9;

  // loop indices
  integer lane;
  integer channel;

  reg [STATE_W-1:0] spec_state_q;
  reg spec_stopped_q;
  reg spec_fewer_q;
  reg [EJ_SNAP_IDX_W-1:0] spec_snap_q;
  reg spec_next_q;
  reg spec_sum_first_q;

  // job fields, arm 1 holds the x arm in ALT_L
  wire [EJ_L_W-1:0] spec_l;
  wire [EJ_L_W-1:0] spec_ly;
  wire [EJ_SNAP_IDX_W-1:0] spec_nx;
  wire [EJ_EXP_W-1:0] spec_job_exp;
  wire [EJ_K_W-1:0] spec_fy;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] spec_angles;
  wire spec_two_d;
  wire spec_code_ok;

  assign spec_l = pair_ctx_i[EJ_X_ALT_L_LSB+:EJ_L_W];
  assign spec_ly = pair_ctx_i[EJ_X_L_LSB+:EJ_L_W];
  assign spec_nx = pair_ctx_i[EJ_X_NX_LSB+:EJ_SNAP_IDX_W];
  assign spec_job_exp = pair_ctx_i[EJ_X_JOB_EXP_LSB+:EJ_EXP_W];
  assign spec_fy = pair_found_i;
  assign spec_angles = pair_ctx_i[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W];
  assign spec_two_d = pair_ctx_i[EJ_X_ALT_M_LSB+:EJ_M_W] != {EJ_M_W{1'b0}};
  assign spec_code_ok = pair_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK;

  // x-arm angles kept from arm 0, which ends the job when it is not OK or has no signal
  wire spec_keep;
  reg [EJ_K_W-1:0] spec_fx_q;
  reg [EJ_K_MAX*EJ_Q15_W-1:0] spec_u_q;
  reg spec_arm0_stop_q;

  assign spec_keep = pair_hand_off_i && spec_two_d && !pair_ctx_i[EJ_X_ARM_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_fx_q <= {EJ_K_W{1'b0}};
      spec_arm0_stop_q <= 1'b0;
    end else if (spec_keep) begin
      spec_fx_q <= pair_found_i;
      spec_arm0_stop_q <= !spec_code_ok || pair_ctx_i[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL];
    end
  end

  always @(posedge clk) begin
    if (spec_keep) begin
      spec_u_q <= spec_angles;
    end
  end

  // beam shift t = 17 + spec_tsel from the longer arm
  wire [EJ_L_W-1:0] spec_lmax;
  reg [1:0] spec_tsel;

  assign spec_lmax = (spec_l > spec_ly) ? spec_l : spec_ly;

  always @(*) begin
    if (spec_lmax <= 6'd4) begin
      spec_tsel = 2'd0;
    end else if (spec_lmax <= 6'd8) begin
      spec_tsel = 2'd1;
    end else if (spec_lmax <= 6'd16) begin
      spec_tsel = 2'd2;
    end else begin
      spec_tsel = 2'd3;
    end
  end

  // steering issue: arm 0 (x) then arm 1 (y), the arm's angles on lanes 0 up
  reg spec_arm_q;
  reg [LANE_W-1:0] spec_lane_q;
  reg [PAIR_POS_W-1:0] spec_pos_q;
  reg [EJ_LANES*EJ_ANG_W-1:0] spec_phase_q;
  wire [EJ_K_W-1:0] spec_arm_count;
  wire [EJ_L_W-1:0] spec_arm_len;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] spec_arm_angle;
  wire spec_lane_last;
  wire spec_pos_last;
  wire spec_steer;
  reg [EJ_Q15_W-1:0] spec_steer_u;
  reg [EJ_ANG_W-1:0] spec_steer_z;

  assign spec_arm_count = spec_arm_q ? spec_fy : spec_fx_q;
  assign spec_arm_len = spec_arm_q ? spec_ly : spec_l;
  assign spec_arm_angle = spec_arm_q ? spec_angles : spec_u_q;
  assign spec_lane_last = {1'b0, spec_lane_q} == spec_arm_count - 1'b1;
  assign spec_pos_last = {1'b0, spec_pos_q} == spec_arm_len - 1'b1;
  assign spec_steer = spec_state_q == PAIR_BEAM;

  always @(*) begin
    spec_steer_u = {EJ_Q15_W{1'b0}};
    spec_steer_z = {EJ_ANG_W{1'b0}};
    for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
      if (spec_lane_q == lane[LANE_W-1:0]) begin
        spec_steer_u = spec_arm_angle[lane*EJ_Q15_W+:EJ_Q15_W];
        spec_steer_z = spec_phase_q[lane*EJ_ANG_W+:EJ_ANG_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_arm_q  <= 1'b0;
      spec_lane_q <= {LANE_W{1'b0}};
      spec_pos_q  <= {PAIR_POS_W{1'b0}};
    end else if (spec_state_q == PAIR_WAIT) begin
      spec_arm_q  <= 1'b0;
      spec_lane_q <= {LANE_W{1'b0}};
      spec_pos_q  <= {PAIR_POS_W{1'b0}};
    end else if (spec_steer) begin
      if (!spec_lane_last) begin
        spec_lane_q <= spec_lane_q + 1'b1;
      end else begin
        spec_lane_q <= {LANE_W{1'b0}};
        if (!spec_pos_last) begin
          spec_pos_q <= spec_pos_q + 1'b1;
        end else begin
          spec_pos_q <= {PAIR_POS_W{1'b0}};
          spec_arm_q <= 1'b1;
        end
      end
    end
  end

  // the phase of element e is e u 2^8, so each lane adds its own angle once per element
  always @(posedge clk) begin
    if ((spec_state_q == PAIR_WAIT) || (spec_steer && spec_lane_last && spec_pos_last)) begin
      spec_phase_q <= {(EJ_LANES * EJ_ANG_W) {1'b0}};
    end else if (spec_steer) begin
      for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
        if (spec_lane_q == lane[LANE_W-1:0]) begin
          spec_phase_q[lane*EJ_ANG_W+:EJ_ANG_W] <= spec_steer_z + {spec_steer_u, 8'd0};
        end
      end
    end
  end

  reg [EJ_COR_TAG_W-1:0] spec_steer_tag;

  always @(*) begin
    spec_steer_tag = {EJ_COR_TAG_W{1'b0}};
    spec_steer_tag[COR_TAG_KIND+:2] = COR_KIND_PAIR;
    spec_steer_tag[LANE_W-1:0] = spec_lane_q;
    spec_steer_tag[COR_TAG_PAIR_ARM] = spec_arm_q;
    spec_steer_tag[COR_TAG_FIRST] = spec_pos_q == {PAIR_POS_W{1'b0}};
    spec_steer_tag[COR_TAG_LAST] = spec_pos_last;
    spec_steer_tag[COR_TAG_PAIR_LANE_LAST] = spec_lane_last;
  end

  // steering values back, rounded to Q2.16
  wire spec_cor_back;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_cos_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_sin_q;
  // the rounding keeps bits 23 to 6, and no carry reaches bit 24 because |cos| <= 2^22 + 2
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EJ_COR_W:0] spec_cos_round;
  wire [EJ_COR_W:0] spec_sin_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANE_W-1:0] spec_back_lane;

  assign spec_cor_back = cor_valid_i && pair_own_i && (cor_tag_i[COR_TAG_KIND+:2] == COR_KIND_PAIR);
  assign spec_cos_round = {cor_x_i[EJ_COR_W-1], cor_x_i} + 25'd32;
  assign spec_sin_round = {cor_y_i[EJ_COR_W-1], cor_y_i} + 25'd32;
  assign spec_back_lane = cor_tag_i[LANE_W-1:0];

  always @(posedge clk) begin
    for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
      if (spec_cor_back && (spec_back_lane == lane[LANE_W-1:0])) begin
        spec_cos_q[lane*EJ_LANE_B_W+:EJ_LANE_B_W] <= spec_cos_round[6+:EJ_LANE_B_W];
        spec_sin_q[lane*EJ_LANE_B_W+:EJ_LANE_B_W] <= spec_sin_round[6+:EJ_LANE_B_W];
      end
    end
  end

  // one lane request per element once its last lane is back
  reg spec_fire_q;
  reg spec_fire_first_q;
  reg spec_fire_last_q;
  reg spec_fire_arm_q;
  reg [PAIR_POS_W-1:0] spec_fire_pos_q;
  reg [LANE_W-1:0] spec_fire_lanes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_fire_q <= 1'b0;
      spec_fire_first_q <= 1'b0;
      spec_fire_last_q <= 1'b0;
      spec_fire_arm_q <= 1'b0;
      spec_fire_pos_q <= {PAIR_POS_W{1'b0}};
      spec_fire_lanes_q <= {LANE_W{1'b0}};
    end else begin
      spec_fire_q <= spec_cor_back && cor_tag_i[COR_TAG_PAIR_LANE_LAST];
      if (spec_cor_back && cor_tag_i[COR_TAG_PAIR_LANE_LAST]) begin
        spec_fire_first_q <= cor_tag_i[COR_TAG_FIRST];
        spec_fire_last_q  <= cor_tag_i[COR_TAG_LAST];
        spec_fire_arm_q   <= cor_tag_i[COR_TAG_PAIR_ARM];
        spec_fire_lanes_q <= spec_back_lane;
        spec_fire_pos_q   <= cor_tag_i[COR_TAG_FIRST] ? {PAIR_POS_W{1'b0}} : spec_fire_pos_q + 1'b1;
      end
    end
  end

  // window channel of the element: the corner, then the arm's own channels
  reg [  EJ_CH_W-1:0] spec_channel;
  reg [EJ_CPLX_W-1:0] spec_sample;

  always @(*) begin
    spec_channel = spec_fire_pos_q;
    if (spec_fire_arm_q && (spec_fire_pos_q != {PAIR_POS_W{1'b0}})) begin
      spec_channel = spec_l[EJ_CH_W-1:0] - 1'b1 + spec_fire_pos_q;
    end
    spec_sample = {EJ_CPLX_W{1'b0}};
    for (channel = 0; channel < EJ_CH_MAX; channel = channel + 1) begin
      if (spec_channel == channel[EJ_CH_W-1:0]) begin
        spec_sample = prep_snap_i[channel*EJ_CPLX_W+:EJ_CPLX_W];
      end
    end
  end

  // beams, x arm in slots 0 to 3 and y arm in slots 4 to 7
  reg [BEAMS*PAIR_BEAM_W-1:0] spec_beam_re_q;
  reg [BEAMS*PAIR_BEAM_W-1:0] spec_beam_im_q;
  reg [1:0] spec_captured_q;
  wire spec_rot_back;
  wire [1:0] spec_rot_kind;
  wire spec_beam_back;
  wire spec_prod_back;

  assign spec_rot_back = rot_valid_i && pair_own_i && (rot_tag_i[ROT_TAG_OP+:2] == ROT_PAIR);
  assign spec_rot_kind = rot_tag_i[ROT_TAG_PAIR_KIND+:2];
  assign spec_beam_back = spec_rot_back && (spec_rot_kind == ROT_PAIR_BEAM) &&
      rot_tag_i[ROT_TAG_PAIR_LAST];
  assign spec_prod_back = spec_rot_back && (spec_rot_kind != ROT_PAIR_BEAM);

  // the accumulator from bit 16 up, shifted by t - 17 and rounded by the last bit
  function automatic [PAIR_BEAM_W-1:0] beam_round;
    input [EJ_ACC_W-17:0] high;
    input [1:0] tsel;
    reg [FIELD_W-1:0] field;
    begin
      case (tsel)
        2'd0: field = high[0+:FIELD_W];
        2'd1: field = high[1+:FIELD_W];
        2'd2: field = high[2+:FIELD_W];
        default: field = {high[EJ_ACC_W-17], high[3+:FIELD_W-1]};
      endcase
      field = field + 1'b1;
      beam_round = field[1+:PAIR_BEAM_W];
    end
  endfunction

  always @(posedge clk) begin
    if (spec_beam_back) begin
      for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
        if (rot_tag_i[ROT_TAG_PAIR_ARM]) begin
          spec_beam_re_q[(EJ_LANES+lane)*PAIR_BEAM_W+:PAIR_BEAM_W] <= beam_round(
              rot_acc0_i[lane*EJ_ACC_W+16+:EJ_ACC_W-16], spec_tsel
          );
          spec_beam_im_q[(EJ_LANES+lane)*PAIR_BEAM_W+:PAIR_BEAM_W] <= beam_round(
              rot_acc1_i[lane*EJ_ACC_W+16+:EJ_ACC_W-16], spec_tsel
          );
        end else begin
          spec_beam_re_q[lane*PAIR_BEAM_W+:PAIR_BEAM_W] <= beam_round(
              rot_acc0_i[lane*EJ_ACC_W+16+:EJ_ACC_W-16], spec_tsel
          );
          spec_beam_im_q[lane*PAIR_BEAM_W+:PAIR_BEAM_W] <= beam_round(
              rot_acc1_i[lane*EJ_ACC_W+16+:EJ_ACC_W-16], spec_tsel
          );
        end
      end
    end
  end

  // products: P of y beams 0 and 1, P of y beams 2 and 3, then G of the long arm
  // Each product request is issued once for every result it returns (eight for P, six
  // for G), and the map adds only the result named by the count of products back.
  reg [PRODUCT_W-1:0] spec_prod_q;
  reg [PRODUCT_W-1:0] spec_prod_back_q;
  reg [1:0] spec_prod_kind;
  wire spec_long_y;
  wire spec_prod;

  assign spec_long_y = spec_fy > spec_fx_q;
  assign spec_prod   = spec_state_q == PAIR_PROD;

  always @(*) begin
    if (spec_prod_q[PRODUCT_W-1]) begin
      spec_prod_kind = ROT_PAIR_G;
    end else if (spec_prod_q[3]) begin
      spec_prod_kind = ROT_PAIR_P23;
    end else begin
      spec_prod_kind = ROT_PAIR_P01;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_captured_q <= 2'd0;
      spec_prod_q <= {PRODUCT_W{1'b0}};
      spec_prod_back_q <= {PRODUCT_W{1'b0}};
    end else begin
      if (spec_state_q == PAIR_WAIT) begin
        spec_captured_q <= 2'd0;
      end else if (spec_beam_back) begin
        spec_captured_q <= spec_captured_q + 1'b1;
      end
      if (spec_state_q == PAIR_SETTLE) begin
        spec_prod_q <= {PRODUCT_W{1'b0}};
        spec_prod_back_q <= {PRODUCT_W{1'b0}};
      end else begin
        if (spec_prod) begin
          spec_prod_q <= spec_prod_q + 1'b1;
        end
        if (spec_prod_back) begin
          spec_prod_back_q <= spec_prod_back_q + 1'b1;
        end
      end
    end
  end

  // lane operands
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_a0;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_a1;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_b0;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_b1;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_b2;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_b3;
  reg [EJ_ROT_TAG_W-1:0] spec_lane_tag;
  reg [EJ_ROT_OP_W-1:0] spec_lane_op;
  reg [PAIR_BEAM_W-1:0] spec_a_re;
  reg [PAIR_BEAM_W-1:0] spec_a_im;
  reg [PAIR_BEAM_W-1:0] spec_b_re;
  reg [PAIR_BEAM_W-1:0] spec_b_im;
  reg [PAIR_BEAM_W-1:0] spec_c_re;
  reg [PAIR_BEAM_W-1:0] spec_c_im;

  // lane beams for G: (0; 1, 2), (0; 3), (1; 2, 3), (2; 3)
  localparam [EJ_LANES*32-1:0] G_SLOT_A = {32'd2, 32'd1, 32'd0, 32'd0};
  localparam [EJ_LANES*32-1:0] G_SLOT_B = {32'd3, 32'd2, 32'd3, 32'd1};
  localparam [EJ_LANES*32-1:0] G_SLOT_C = {32'd3, 32'd3, 32'd3, 32'd2};

  function automatic [EJ_LANE_A_W-1:0] a_word;
    input [PAIR_BEAM_W-1:0] part;
    begin
      a_word = {{(EJ_LANE_A_W - PAIR_BEAM_W) {part[PAIR_BEAM_W-1]}}, part};
    end
  endfunction

  always @(*) begin
    spec_a0 = {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    spec_a1 = {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    spec_b0 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_b1 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_b2 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_b3 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_lane_tag = {EJ_ROT_TAG_W{1'b0}};
    spec_lane_tag[ROT_TAG_OP+:2] = ROT_PAIR;
    spec_lane_op = EJ_ROT_OP_DOT;
    spec_a_re = {PAIR_BEAM_W{1'b0}};
    spec_a_im = {PAIR_BEAM_W{1'b0}};
    spec_b_re = {PAIR_BEAM_W{1'b0}};
    spec_b_im = {PAIR_BEAM_W{1'b0}};
    spec_c_re = {PAIR_BEAM_W{1'b0}};
    spec_c_im = {PAIR_BEAM_W{1'b0}};
    if (spec_fire_q) begin
      // beam element: conj(steering) times the window sample
      spec_lane_op = spec_fire_first_q ? EJ_ROT_OP_DOT : EJ_ROT_OP_DOTACC;
      spec_lane_tag[ROT_TAG_PAIR_KIND+:2] = ROT_PAIR_BEAM;
      spec_lane_tag[ROT_TAG_PAIR_LAST] = spec_fire_last_q;
      spec_lane_tag[ROT_TAG_PAIR_ARM] = spec_fire_arm_q;
      for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
        if (lane <= spec_fire_lanes_q) begin
          spec_a0[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = {
            {(EJ_LANE_A_W - EJ_SNAP_W) {spec_sample[EJ_SNAP_W-1]}}, spec_sample[0+:EJ_SNAP_W]
          };
          spec_a1[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = {
            {(EJ_LANE_A_W - EJ_SNAP_W) {spec_sample[EJ_CPLX_W-1]}},
            spec_sample[EJ_SNAP_W+:EJ_SNAP_W]
          };
          spec_b0[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = spec_cos_q[lane*EJ_LANE_B_W+:EJ_LANE_B_W];
          spec_b1[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = spec_sin_q[lane*EJ_LANE_B_W+:EJ_LANE_B_W];
          spec_b2[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = -spec_sin_q[lane*EJ_LANE_B_W+:EJ_LANE_B_W];
          spec_b3[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = spec_cos_q[lane*EJ_LANE_B_W+:EJ_LANE_B_W];
        end
      end
    end else if (spec_prod) begin
      spec_lane_tag[ROT_TAG_PAIR_KIND+:2] = spec_prod_kind;
      for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
        if (spec_prod_kind != ROT_PAIR_G) begin
          spec_a_re = spec_beam_re_q[lane*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_a_im = spec_beam_im_q[lane*PAIR_BEAM_W+:PAIR_BEAM_W];
          if (spec_prod_kind == ROT_PAIR_P01) begin
            spec_b_re = spec_beam_re_q[EJ_LANES*PAIR_BEAM_W+:PAIR_BEAM_W];
            spec_b_im = spec_beam_im_q[EJ_LANES*PAIR_BEAM_W+:PAIR_BEAM_W];
            spec_c_re = spec_beam_re_q[(EJ_LANES+1)*PAIR_BEAM_W+:PAIR_BEAM_W];
            spec_c_im = spec_beam_im_q[(EJ_LANES+1)*PAIR_BEAM_W+:PAIR_BEAM_W];
          end else begin
            spec_b_re = spec_beam_re_q[(EJ_LANES+2)*PAIR_BEAM_W+:PAIR_BEAM_W];
            spec_b_im = spec_beam_im_q[(EJ_LANES+2)*PAIR_BEAM_W+:PAIR_BEAM_W];
            spec_c_re = spec_beam_re_q[(EJ_LANES+3)*PAIR_BEAM_W+:PAIR_BEAM_W];
            spec_c_im = spec_beam_im_q[(EJ_LANES+3)*PAIR_BEAM_W+:PAIR_BEAM_W];
          end
        end else if (spec_long_y) begin
          spec_a_re = spec_beam_re_q[(EJ_LANES+G_SLOT_A[lane*32+:32])*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_a_im = spec_beam_im_q[(EJ_LANES+G_SLOT_A[lane*32+:32])*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_b_re = spec_beam_re_q[(EJ_LANES+G_SLOT_B[lane*32+:32])*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_b_im = spec_beam_im_q[(EJ_LANES+G_SLOT_B[lane*32+:32])*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_c_re = spec_beam_re_q[(EJ_LANES+G_SLOT_C[lane*32+:32])*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_c_im = spec_beam_im_q[(EJ_LANES+G_SLOT_C[lane*32+:32])*PAIR_BEAM_W+:PAIR_BEAM_W];
        end else begin
          spec_a_re = spec_beam_re_q[G_SLOT_A[lane*32+:32]*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_a_im = spec_beam_im_q[G_SLOT_A[lane*32+:32]*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_b_re = spec_beam_re_q[G_SLOT_B[lane*32+:32]*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_b_im = spec_beam_im_q[G_SLOT_B[lane*32+:32]*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_c_re = spec_beam_re_q[G_SLOT_C[lane*32+:32]*PAIR_BEAM_W+:PAIR_BEAM_W];
          spec_c_im = spec_beam_im_q[G_SLOT_C[lane*32+:32]*PAIR_BEAM_W+:PAIR_BEAM_W];
        end
        spec_a0[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = a_word(spec_a_re);
        spec_a1[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = a_word(spec_a_im);
        spec_b0[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = spec_b_re;
        spec_b1[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = spec_b_im;
        if ((spec_prod_kind != ROT_PAIR_G) || (lane == 0) || (lane == 2)) begin
          spec_b2[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = spec_c_re;
          spec_b3[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = spec_c_im;
        end
      end
    end
  end

  // map search, pair order and powers
  wire spec_map_start;
  wire spec_map_done;
  wire spec_map_stopped;
  wire spec_weak;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] spec_angle;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] spec_angle_y;
  wire [EJ_K_MAX*EJ_PEAK_W-1:0] spec_mant;
  wire [EJ_K_MAX*EJ_PEAK_EXP_W-1:0] spec_expo;

  assign spec_map_start = (spec_state_q == PAIR_NEXT) && !pair_stop_i &&
      (spec_snap_q == spec_nx) && (spec_prod_back_q == PRODUCTS);

  ej_spec_pair_map u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_start_i(spec_map_start),
      .map_stop_i(pair_stop_i),
      .map_sum_first_i(spec_sum_first_q),
      .map_back_i(spec_prod_back),
      .map_index_i(spec_prod_back_q),
      .rot_acc0_i(rot_acc0_i),
      .rot_acc1_i(rot_acc1_i),
      .map_fx_i(spec_fx_q),
      .map_fy_i(spec_fy),
      .map_l_i(spec_l),
      .map_ly_i(spec_ly),
      .map_tsel_i(spec_tsel),
      .map_job_exp_i(spec_job_exp),
      .map_u_i(spec_u_q),
      .map_v_i(spec_angles),
      .map_done_o(spec_map_done),
      .map_stopped_o(spec_map_stopped),
      .map_weak_o(spec_weak),
      .map_angle_o(spec_angle),
      .map_angle_y_o(spec_angle_y),
      .map_mant_o(spec_mant),
      .map_expo_o(spec_expo)
  );

  // control
  wire spec_empty;

  assign spec_empty = (spec_fx_q == {EJ_K_W{1'b0}}) || (spec_fy == {EJ_K_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_state_q <= PAIR_IDLE;
      spec_stopped_q <= 1'b0;
      spec_fewer_q <= 1'b0;
      spec_snap_q <= {EJ_SNAP_IDX_W{1'b0}};
      spec_next_q <= 1'b0;
      spec_sum_first_q <= 1'b1;
    end else begin
      spec_next_q <= 1'b0;
      case (spec_state_q)
        PAIR_IDLE: begin
          if (pair_start_i) begin
            spec_stopped_q <= 1'b0;
            spec_fewer_q <= spec_empty;
            spec_snap_q <= {EJ_SNAP_IDX_W{1'b0}};
            spec_sum_first_q <= 1'b1;
            spec_state_q <= spec_empty ? PAIR_DONE : PAIR_REQ;
          end
        end
        PAIR_REQ: begin
          if (pair_stop_i) begin
            spec_stopped_q <= 1'b1;
            spec_state_q   <= PAIR_DRAIN;
          end else if (prep_snap_valid_i) begin
            spec_next_q  <= 1'b1;
            spec_state_q <= PAIR_WAIT;
          end
        end
        PAIR_WAIT: begin
          if (prep_snap_valid_i && !spec_next_q) begin
            spec_state_q <= PAIR_BEAM;
          end
        end
        PAIR_BEAM: begin
          if (spec_arm_q && spec_lane_last && spec_pos_last) begin
            spec_state_q <= PAIR_SETTLE;
          end
        end
        PAIR_SETTLE: begin
          if (spec_captured_q == 2'd2) begin
            spec_state_q <= PAIR_PROD;
          end
        end
        PAIR_PROD: begin
          if (spec_prod_q == PRODUCTS - 1'b1) begin
            spec_state_q <= PAIR_NEXT;
          end
        end
        PAIR_NEXT: begin
          // a step boundary: the next window is asked for only without a stop
          if (pair_stop_i) begin
            spec_stopped_q <= 1'b1;
            spec_state_q   <= PAIR_DRAIN;
          end else if (spec_snap_q == spec_nx) begin
            if (spec_map_start) begin
              spec_state_q <= PAIR_MAP;
            end
          end else if (prep_snap_valid_i && (spec_prod_back_q == PRODUCTS)) begin
            spec_next_q <= 1'b1;
            spec_snap_q <= spec_snap_q + 1'b1;
            spec_sum_first_q <= 1'b0;
            spec_state_q <= PAIR_WAIT;
          end
        end
        PAIR_MAP: begin
          if (spec_map_done) begin
            spec_stopped_q <= spec_map_stopped;
            spec_state_q   <= PAIR_DONE;
          end
        end
        PAIR_DRAIN: begin
          if (!issue_busy_i) begin
            spec_state_q <= PAIR_DONE;
          end
        end
        PAIR_DONE: begin
          spec_state_q <= PAIR_IDLE;
        end
        default: begin
          spec_state_q <= PAIR_IDLE;
        end
      endcase
    end
  end

  assign pair_next_o = spec_next_q;
  assign pair_snap_o = spec_snap_q;
  assign pair_cor_valid_o = spec_steer;
  assign pair_cor_z_o = spec_steer_z;
  assign pair_cor_tag_o = spec_steer_tag;
  assign pair_rot_valid_o = spec_fire_q || spec_prod;
  assign pair_rot_op_o = spec_lane_op;
  assign pair_rot_tag_o = spec_lane_tag;
  assign pair_rot_a0_o = spec_a0;
  assign pair_rot_a1_o = spec_a1;
  assign pair_rot_b0_o = spec_b0;
  assign pair_rot_b1_o = spec_b1;
  assign pair_rot_b2_o = spec_b2;
  assign pair_rot_b3_o = spec_b3;
  assign pair_done_o = spec_state_q == PAIR_DONE;
  assign pair_stopped_o = spec_stopped_q;

  // arm 1 of a 2-D job leaves with the pairs in place of its own peaks
  reg [EJ_CTX_W-1:0] spec_ctx_out;
  wire spec_paired;

  assign spec_paired = spec_code_ok && spec_two_d && pair_ctx_i[EJ_X_ARM_LSB] &&
      !pair_ctx_i[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL];

  always @(*) begin
    spec_ctx_out = pair_ctx_i;
    spec_ctx_out[EJ_X_ANGLE_Y_LSB+:EJ_K_MAX*EJ_Q15_W] = {(EJ_K_MAX * EJ_Q15_W) {1'b0}};
    spec_ctx_out[EJ_X_WEAK_PAIR_LSB] = 1'b0;
    if (spec_paired) begin
      spec_ctx_out[EJ_X_K_LSB+:EJ_K_W] = spec_fewer_q ? {EJ_K_W{1'b0}} :
          (spec_long_y ? spec_fy : spec_fx_q);
      spec_ctx_out[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W] = {(EJ_K_MAX * EJ_Q15_W) {1'b0}};
      spec_ctx_out[EJ_X_PEAKM_LSB+:EJ_K_MAX*EJ_PEAK_W] = {(EJ_K_MAX * EJ_PEAK_W) {1'b0}};
      spec_ctx_out[EJ_X_PEAKE_LSB+:EJ_K_MAX*EJ_PEAK_EXP_W] = {(EJ_K_MAX * EJ_PEAK_EXP_W) {1'b0}};
      if (spec_fewer_q) begin
        spec_ctx_out[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS] = 1'b1;
      end else begin
        spec_ctx_out[EJ_X_ANGLE_LSB+:EJ_K_MAX*EJ_Q15_W] = spec_angle;
        spec_ctx_out[EJ_X_ANGLE_Y_LSB+:EJ_K_MAX*EJ_Q15_W] = spec_angle_y;
        spec_ctx_out[EJ_X_PEAKM_LSB+:EJ_K_MAX*EJ_PEAK_W] = spec_mant;
        spec_ctx_out[EJ_X_PEAKE_LSB+:EJ_K_MAX*EJ_PEAK_EXP_W] = spec_expo;
        spec_ctx_out[EJ_X_WEAK_PAIR_LSB] = spec_weak;
      end
    end
  end

  assign pair_ctx_o = spec_ctx_out;
  assign pair_arm0_stop_o = spec_arm0_stop_q;

endmodule
