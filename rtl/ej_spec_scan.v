module ej_spec_scan (
    clk,
    rst_n,
    scan_start_i,
    scan_run_i,
    scan_in_m_i,
    scan_in_start_i,
    scan_step_i,
    scan_count_i,
    scan_half_i,
    scan_odd_i,
    scan_own_i,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    rot_valid_i,
    rot_tag_i,
    rot_acc0_i,
    rot_acc1_i,
    vbuf_cos_i,
    vbuf_sin_i,
    vbuf_mid_i,
    scan_bin_end_o,
    scan_last_bin_o,
    scan_elem_o,
    scan_cor_z_o,
    scan_cor_tag_o,
    scan_rot_valid_o,
    scan_rot_tag_o,
    scan_rot_a0_o,
    scan_rot_a1_o,
    scan_rot_b0_o,
    scan_rot_b1_o,
    scan_rot_b2_o,
    scan_rot_b3_o,
    scan_sq_valid_o
);

  `include "ej_defs.vh"
  `include "ej_spec_defs.vh"

  localparam SPEC_P_W = EJ_ACC_W + 2;

  input wire clk;
  input wire rst_n;
  input wire scan_start_i;
  input wire scan_run_i;
  input wire [SPEC_ELEM_W:0] scan_in_m_i;
  input wire [EJ_Q15_W-1:0] scan_in_start_i;
  input wire [EJ_Q15_W-1:0] scan_step_i;
  input wire [EJ_BIN_W-1:0] scan_count_i;
  input wire [SPEC_ELEM_W-1:0] scan_half_i;
  input wire scan_odd_i;
  input wire scan_own_i;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [SPEC_DOT_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [SPEC_DOT_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  input wire [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_cos_i;
  input wire [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_sin_i;
  input wire [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_mid_i;
  output wire scan_bin_end_o;
  output wire scan_last_bin_o;
  output wire [SPEC_ELEM_W-1:0] scan_elem_o;
  output wire [EJ_ANG_W-1:0] scan_cor_z_o;
  output wire [EJ_COR_TAG_W-1:0] scan_cor_tag_o;
  output wire scan_rot_valid_o;
  output wire [EJ_ROT_TAG_W-1:0] scan_rot_tag_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] scan_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] scan_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] scan_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] scan_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] scan_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] scan_rot_b3_o;
  output wire scan_sq_valid_o;

  // loop indices
  integer column;
  integer column_2;
  integer column_3;
  integer pair;

  // phase of the innermost element
  function automatic [EJ_ANG_W-1:0] first_phase;
    input [EJ_Q15_W-1:0] sine;
    input odd;
    begin
      if (odd) begin
        first_phase = {EJ_ANG_W{1'b0}} - {sine, 8'd0};
      end else begin
        first_phase = {EJ_ANG_W{1'b0}} - {sine[EJ_Q15_W-1], sine, 7'd0};
      end
    end
  endfunction

  // scan position
  reg [EJ_BIN_W-1:0] spec_bins_q;
  reg [SPEC_ELEM_W-1:0] spec_elem_q;
  reg [EJ_Q15_W-1:0] spec_u_q;
  reg [EJ_Q15_W-1:0] spec_u_next_q;
  reg [EJ_ANG_W-1:0] spec_phase_q;
  wire spec_bin_end;
  wire spec_last_bin;
  wire [SPEC_ELEM_W-1:0] spec_elem_top;

  assign spec_elem_top = scan_half_i - {{(SPEC_ELEM_W - 1) {1'b0}}, 1'b1};
  assign spec_bin_end  = scan_run_i && (spec_elem_q == {SPEC_ELEM_W{1'b0}});
  assign spec_last_bin = (spec_bins_q == scan_count_i - {{(EJ_BIN_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_bins_q <= {EJ_BIN_W{1'b0}};
      spec_elem_q <= {SPEC_ELEM_W{1'b0}};
    end else if (scan_start_i) begin
      spec_bins_q <= {EJ_BIN_W{1'b0}};
      spec_elem_q <= scan_in_m_i[SPEC_ELEM_W:1] - {{(SPEC_ELEM_W - 1) {1'b0}}, 1'b1};
    end else if (scan_run_i) begin
      if (spec_bin_end) begin
        spec_bins_q <= spec_bins_q + {{(EJ_BIN_W - 1) {1'b0}}, 1'b1};
        spec_elem_q <= spec_elem_top;
      end else begin
        spec_elem_q <= spec_elem_q - {{(SPEC_ELEM_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // phase accumulator
  always @(posedge clk) begin
    if (scan_start_i) begin
      spec_u_q <= scan_in_start_i;
      spec_phase_q <= first_phase(scan_in_start_i, scan_in_m_i[0]);
    end else if (scan_run_i) begin
      spec_u_next_q <= spec_u_q + scan_step_i;
      if (spec_bin_end) begin
        spec_u_q <= spec_u_next_q;
        spec_phase_q <= first_phase(spec_u_next_q, scan_odd_i);
      end else begin
        spec_phase_q <= spec_phase_q - {spec_u_q, 8'd0};
      end
    end
  end

  // steering request
  reg [EJ_COR_TAG_W-1:0] spec_steer_tag;

  always @(*) begin
    spec_steer_tag = {EJ_COR_TAG_W{1'b0}};
    spec_steer_tag[COR_TAG_KIND+:2] = COR_KIND_STEER;
    spec_steer_tag[COR_TAG_LAST] = (spec_elem_q == {SPEC_ELEM_W{1'b0}});
    spec_steer_tag[COR_TAG_FIRST] = (spec_elem_q == spec_elem_top);
    spec_steer_tag[SPEC_ELEM_W-1:0] = spec_elem_q;
  end

  // steering values back from the cordic
  wire spec_cor_back;
  reg spec_steer_q;
  reg spec_steer_first_q;
  reg spec_steer_last_q;
  reg [SPEC_ELEM_W-1:0] spec_steer_elem_q;
  reg [EJ_LANE_A_W-1:0] spec_cos_q;
  reg [EJ_LANE_A_W-1:0] spec_sin_q;

  assign spec_cor_back = cor_valid_i && scan_own_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_steer_q <= 1'b0;
      spec_steer_first_q <= 1'b0;
      spec_steer_last_q <= 1'b0;
      spec_steer_elem_q <= {SPEC_ELEM_W{1'b0}};
    end else begin
      spec_steer_q <= spec_cor_back && (cor_tag_i[COR_TAG_KIND+:2] == COR_KIND_STEER);
      spec_steer_first_q <= cor_tag_i[COR_TAG_FIRST];
      spec_steer_last_q <= cor_tag_i[COR_TAG_LAST];
      spec_steer_elem_q <= cor_tag_i[SPEC_ELEM_W-1:0];
    end
  end

  always @(posedge clk) begin
    spec_cos_q <= {cor_x_i[EJ_COR_W-1], cor_x_i[EJ_COR_W-1:1]};
    spec_sin_q <= {cor_y_i[EJ_COR_W-1], cor_y_i[EJ_COR_W-1:1]};
  end

  // projections e_j^T a(u), summed over the requests of a bin
  wire spec_rot_back;
  wire spec_dot_back;
  wire spec_sq_back;
  reg [EJ_K_MAX*SPEC_P_W-1:0] spec_proj_q;
  reg spec_complete_q;
  wire [EJ_K_MAX*EJ_ACC_W-1:0] spec_terms;

  assign spec_rot_back = rot_valid_i && scan_own_i;
  assign spec_dot_back = spec_rot_back && rot_tag_i[ROT_TAG_DOT];
  assign spec_sq_back = spec_rot_back && rot_tag_i[ROT_TAG_SQ];
  assign spec_terms = {
    rot_acc1_i[EJ_ACC_W+:EJ_ACC_W],
    rot_acc0_i[EJ_ACC_W+:EJ_ACC_W],
    rot_acc1_i[0+:EJ_ACC_W],
    rot_acc0_i[0+:EJ_ACC_W]
  };

  // the center element of odd M adds its own value exactly
  reg [EJ_K_MAX*SPEC_P_W-1:0] spec_proj_init_q;

  always @(posedge clk) begin
    for (column = 0; column < EJ_K_MAX; column = column + 1) begin
      spec_proj_init_q[column*SPEC_P_W+:SPEC_P_W] <= {
        {(SPEC_P_W - EJ_LANE_B_W - 21) {vbuf_mid_i[column*EJ_LANE_B_W+EJ_LANE_B_W-1]}},
        vbuf_mid_i[column*EJ_LANE_B_W+:EJ_LANE_B_W],
        21'd0
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_complete_q <= 1'b0;
    end else begin
      spec_complete_q <= spec_dot_back && rot_tag_i[ROT_TAG_LAST];
    end
  end

  // the first request of a bin starts from the center element
  // the sum has a reset although no bin reads the value left before it, because
  // synthesis selects on that old value inside the adder, and an unknown
  // power-up value would reach the lane operands in gate-level simulation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_proj_q <= {(EJ_K_MAX * SPEC_P_W) {1'b0}};
    end else if (spec_dot_back) begin
      for (column_2 = 0; column_2 < EJ_K_MAX; column_2 = column_2 + 1) begin
        spec_proj_q[column_2*SPEC_P_W+:SPEC_P_W] <=
              (rot_tag_i[ROT_TAG_FIRST] ? spec_proj_init_q[column_2*SPEC_P_W+:SPEC_P_W] :
                                          spec_proj_q[column_2*SPEC_P_W+:SPEC_P_W]) +
              {{(SPEC_P_W - EJ_ACC_W) {spec_terms[column_2*EJ_ACC_W+EJ_ACC_W-1]}},
               spec_terms[column_2*EJ_ACC_W+:EJ_ACC_W]};
      end
    end
  end

  // rounded projections, split for an exact square
  reg [EJ_K_MAX*EJ_LANE_A_W-1:0] spec_proj_round;

  always @(*) begin
    for (column_3 = 0; column_3 < EJ_K_MAX; column_3 = column_3 + 1) begin
      spec_proj_round[column_3*EJ_LANE_A_W+:EJ_LANE_A_W] =
          spec_proj_q[column_3*SPEC_P_W+18+:EJ_LANE_A_W] +
          {{(EJ_LANE_A_W - 1) {1'b0}}, spec_proj_q[column_3*SPEC_P_W+17]};
    end
  end

  // lane operands, dot products on lanes 0 and 1 and squares on lanes 2 and 3
  reg [EJ_ROT_TAG_W-1:0] spec_lane_tag;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_lane_a0;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_lane_a1;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_lane_b0;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_lane_b1;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_lane_b2;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_lane_b3;

  always @(*) begin
    spec_lane_tag = {EJ_ROT_TAG_W{1'b0}};
    spec_lane_a0 = {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    spec_lane_a1 = {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    spec_lane_b0 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_lane_b1 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_lane_b2 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_lane_b3 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_lane_tag[ROT_TAG_DOT] = spec_steer_q;
    spec_lane_tag[ROT_TAG_FIRST] = spec_steer_first_q;
    spec_lane_tag[ROT_TAG_LAST] = spec_steer_last_q;
    spec_lane_tag[ROT_TAG_SQ] = spec_complete_q;
    if (spec_steer_q) begin
      for (pair = 0; pair < 2; pair = pair + 1) begin
        spec_lane_a0[pair*EJ_LANE_A_W+:EJ_LANE_A_W] = spec_cos_q;
        spec_lane_a1[pair*EJ_LANE_A_W+:EJ_LANE_A_W] = spec_sin_q;
        spec_lane_b0[pair*EJ_LANE_B_W+:EJ_LANE_B_W] = vbuf_cos_i[(2*pair)*EJ_LANE_B_W+:EJ_LANE_B_W];
        spec_lane_b1[pair*EJ_LANE_B_W+:EJ_LANE_B_W] = vbuf_sin_i[(2*pair)*EJ_LANE_B_W+:EJ_LANE_B_W];
        spec_lane_b2[pair*EJ_LANE_B_W+:EJ_LANE_B_W] =
            vbuf_cos_i[(2*pair+1)*EJ_LANE_B_W+:EJ_LANE_B_W];
        spec_lane_b3[pair*EJ_LANE_B_W+:EJ_LANE_B_W] =
            vbuf_sin_i[(2*pair+1)*EJ_LANE_B_W+:EJ_LANE_B_W];
      end
    end
    if (spec_complete_q) begin
      for (pair = 0; pair < 2; pair = pair + 1) begin
        spec_lane_a0[(pair+2)*EJ_LANE_A_W+:EJ_LANE_A_W] =
            spec_proj_round[(2*pair)*EJ_LANE_A_W+:EJ_LANE_A_W];
        spec_lane_a1[(pair+2)*EJ_LANE_A_W+:EJ_LANE_A_W] =
            spec_proj_round[(2*pair+1)*EJ_LANE_A_W+:EJ_LANE_A_W];
        spec_lane_b0[(pair+2)*EJ_LANE_B_W+:EJ_LANE_B_W] =
            spec_proj_round[(2*pair)*EJ_LANE_A_W+6+:EJ_LANE_B_W];
        spec_lane_b1[(pair+2)*EJ_LANE_B_W+:EJ_LANE_B_W] =
            spec_proj_round[(2*pair+1)*EJ_LANE_A_W+6+:EJ_LANE_B_W];
        spec_lane_b2[(pair+2)*EJ_LANE_B_W+:EJ_LANE_B_W] = {
          12'd0, spec_proj_round[(2*pair)*EJ_LANE_A_W+:6]
        };
        spec_lane_b3[(pair+2)*EJ_LANE_B_W+:EJ_LANE_B_W] = {
          12'd0, spec_proj_round[(2*pair+1)*EJ_LANE_A_W+:6]
        };
      end
    end
  end

  assign scan_bin_end_o = spec_bin_end;
  assign scan_last_bin_o = spec_last_bin;
  assign scan_elem_o = spec_steer_elem_q;
  assign scan_cor_z_o = spec_phase_q;
  assign scan_cor_tag_o = spec_steer_tag;
  assign scan_rot_valid_o = spec_steer_q || spec_complete_q;
  assign scan_rot_tag_o = spec_lane_tag;
  assign scan_rot_a0_o = spec_lane_a0;
  assign scan_rot_a1_o = spec_lane_a1;
  assign scan_rot_b0_o = spec_lane_b0;
  assign scan_rot_b1_o = spec_lane_b1;
  assign scan_rot_b2_o = spec_lane_b2;
  assign scan_rot_b3_o = spec_lane_b3;
  assign scan_sq_valid_o = spec_sq_back;

endmodule
