module ej_spec_peak (
    clk,
    rst_n,
    peak_clear_i,
    peak_own_i,
    peak_item_i,
    peak_rcp_i,
    peak_dlt_i,
    peak_step_i,
    min_d0_i,
    min_num_i,
    min_den_i,
    min_u_i,
    min_bin_i,
    cor_valid_i,
    cor_tag_i,
    cor_y_i,
    cor_shift_i,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    peak_cor_x_o,
    peak_cor_y_o,
    peak_cor_tag_o,
    peak_rot_tag_o,
    peak_rot_shift_o,
    peak_rot_a0_o,
    peak_rot_b0_o,
    peak_back_o,
    peak_used_o,
    peak_angle_o,
    peak_mant_o,
    peak_expo_o
);

  `include "ej_defs.vh"
  `include "ej_spec_defs.vh"

  localparam SPEC_DLT_W = EJ_LANE_B_W;
  localparam SPEC_SLOT_W = EJ_K_MAX;
  localparam [SPEC_DLT_W-1:0] SPEC_DLT_MAX = 18'h10000;
  localparam [EJ_ROT_SHIFT_W-1:0] SPEC_VTX_SHIFT = 6'd19;
  localparam [EJ_ROT_SHIFT_W-1:0] SPEC_DLT_BIAS = 6'd6;

  input wire clk;
  input wire rst_n;
  input wire peak_clear_i;
  input wire peak_own_i;
  input wire [SPEC_ITEM_W-1:0] peak_item_i;
  input wire peak_rcp_i;
  input wire peak_dlt_i;
  input wire [EJ_Q15_W-1:0] peak_step_i;
  input wire [EJ_K_MAX*SPEC_D_W-1:0] min_d0_i;
  input wire [EJ_K_MAX*EJ_LANE_A_W-1:0] min_num_i;
  input wire [EJ_K_MAX*EJ_LANE_A_W-1:0] min_den_i;
  input wire [EJ_K_MAX*EJ_Q15_W-1:0] min_u_i;
  input wire [EJ_K_MAX*EJ_BIN_W-1:0] min_bin_i;
  input wire cor_valid_i;
  // the element, first and last fields belong to the steering requests
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EJ_COR_W-1:0] cor_y_i;
  input wire [EJ_COR_SHIFT_W-1:0] cor_shift_i;
  input wire rot_valid_i;
  // the dot and square flags belong to the scan requests
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SPEC_DOT_LANES*EJ_A_W-1:0] rot_r0_i;
  output wire [EJ_COR_W-1:0] peak_cor_x_o;
  output wire [EJ_COR_W-1:0] peak_cor_y_o;
  output wire [EJ_COR_TAG_W-1:0] peak_cor_tag_o;
  output wire [EJ_ROT_TAG_W-1:0] peak_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] peak_rot_shift_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] peak_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] peak_rot_b0_o;
  output wire peak_back_o;
  output wire [SPEC_SLOT_W-1:0] peak_used_o;
  output wire [EJ_K_MAX*EJ_Q15_W-1:0] peak_angle_o;
  output wire [EJ_K_MAX*EJ_PEAK_W-1:0] peak_mant_o;
  output wire [EJ_K_MAX*EJ_PEAK_EXP_W-1:0] peak_expo_o;

  // loop indices
  integer item;
  integer item_2;
  integer item_3;
  integer item_4;

  // per-item refinement values
  reg [EJ_K_MAX*EJ_COR_W-1:0] spec_quot_q;
  reg [EJ_K_MAX*EJ_COR_SHIFT_W-1:0] spec_expo_q;
  reg [EJ_K_MAX*SPEC_DLT_W-1:0] spec_delta_q;
  reg [EJ_K_MAX*EJ_Q15_W-1:0] spec_angle_q;
  reg [EJ_K_MAX*EJ_COR_W-1:0] spec_vertex_q;

  reg [EJ_LANE_A_W-1:0] spec_item_num;
  reg [EJ_LANE_A_W-1:0] spec_item_den;
  reg [EJ_COR_W-1:0] spec_item_quot;
  reg [EJ_COR_SHIFT_W-1:0] spec_item_expo;
  reg [SPEC_DLT_W-1:0] spec_item_delta;
  reg [EJ_COR_W-1:0] spec_item_vertex;

  always @(*) begin
    spec_item_num = {EJ_LANE_A_W{1'b0}};
    spec_item_den = {EJ_LANE_A_W{1'b0}};
    spec_item_quot = {EJ_COR_W{1'b0}};
    spec_item_expo = {EJ_COR_SHIFT_W{1'b0}};
    spec_item_delta = {SPEC_DLT_W{1'b0}};
    spec_item_vertex = {EJ_COR_W{1'b0}};
    for (item = 0; item < EJ_K_MAX; item = item + 1) begin
      if (peak_item_i == item[SPEC_ITEM_W-1:0]) begin
        spec_item_num = min_num_i[item*EJ_LANE_A_W+:EJ_LANE_A_W];
        spec_item_den = min_den_i[item*EJ_LANE_A_W+:EJ_LANE_A_W];
        spec_item_quot = spec_quot_q[item*EJ_COR_W+:EJ_COR_W];
        spec_item_expo = spec_expo_q[item*EJ_COR_SHIFT_W+:EJ_COR_SHIFT_W];
        spec_item_delta = spec_delta_q[item*SPEC_DLT_W+:SPEC_DLT_W];
        spec_item_vertex = spec_vertex_q[item*EJ_COR_W+:EJ_COR_W];
      end
    end
  end

  // cordic request, parabola quotient or peak reciprocal
  reg [EJ_COR_W-1:0] spec_cor_x;
  reg [EJ_COR_W-1:0] spec_cor_y;
  reg [EJ_COR_TAG_W-1:0] spec_cor_tag;

  always @(*) begin
    spec_cor_tag = {EJ_COR_TAG_W{1'b0}};
    spec_cor_tag[SPEC_ITEM_W-1:0] = peak_item_i;
    if (peak_rcp_i) begin
      spec_cor_x = spec_item_den;
      spec_cor_y = spec_item_num;
      spec_cor_tag[COR_TAG_KIND+:2] = COR_KIND_RCP;
    end else begin
      spec_cor_x = spec_item_vertex;
      spec_cor_y = {{(EJ_COR_W - 1) {1'b0}}, 1'b1};
      spec_cor_tag[COR_TAG_KIND+:2] = COR_KIND_PEAK;
    end
  end

  // lane request, offset and vertex of the parabola on lanes 0 and 1
  reg [EJ_ROT_TAG_W-1:0] spec_lane_tag;
  reg [EJ_ROT_SHIFT_W-1:0] spec_lane_shift;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_lane_a0;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_lane_b0;
  wire [EJ_LANE_A_W-1:0] spec_step_four;

  assign spec_step_four = {{(EJ_LANE_A_W - EJ_Q15_W - 2) {1'b0}}, peak_step_i, 2'b00};

  always @(*) begin
    spec_lane_tag = {EJ_ROT_TAG_W{1'b0}};
    spec_lane_a0 = {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    spec_lane_b0 = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_lane_tag[ROT_TAG_ITEM+:2] = peak_item_i[1:0];
    if (peak_dlt_i) begin
      spec_lane_tag[ROT_TAG_OP+:2] = ROT_PEAK_DLT;
      spec_lane_shift = SPEC_DLT_BIAS - spec_item_expo;
      spec_lane_a0[0+:EJ_LANE_A_W] = spec_item_quot;
      spec_lane_b0[0+:EJ_LANE_B_W] = {{(EJ_LANE_B_W - 1) {1'b0}}, 1'b1};
    end else begin
      spec_lane_tag[ROT_TAG_OP+:2] = ROT_PEAK_VTX;
      spec_lane_shift = SPEC_VTX_SHIFT;
      spec_lane_a0[0+:EJ_LANE_A_W] = spec_step_four;
      spec_lane_b0[0+:EJ_LANE_B_W] = spec_item_delta;
      spec_lane_a0[EJ_LANE_A_W+:EJ_LANE_A_W] = spec_item_num;
      spec_lane_b0[EJ_LANE_B_W+:EJ_LANE_B_W] = spec_item_delta;
    end
  end

  // refinement results
  wire spec_cor_back;
  wire spec_rot_back;
  wire [1:0] spec_cor_kind;
  wire [1:0] spec_rot_kind;
  wire [SPEC_ITEM_W-1:0] spec_rot_item;
  wire spec_rcp_back;
  wire spec_peak_back;
  wire spec_dlt_back;
  wire spec_vtx_back;
  wire [EJ_A_W-1:0] spec_r0_lane0;
  wire [EJ_A_W-1:0] spec_r0_lane1;
  reg [SPEC_DLT_W-1:0] spec_delta_clamp;
  reg [SPEC_D_W-1:0] spec_back_d0;
  reg [EJ_Q15_W-1:0] spec_back_u;
  reg [EJ_BIN_W-1:0] spec_back_bin;
  reg [EJ_A_W+1:0] spec_vertex_diff;

  assign spec_cor_back  = cor_valid_i && peak_own_i;
  assign spec_rot_back  = rot_valid_i && peak_own_i;
  assign spec_cor_kind  = cor_tag_i[COR_TAG_KIND+:2];
  assign spec_rot_kind  = rot_tag_i[ROT_TAG_OP+:2];
  assign spec_rot_item  = {1'b0, rot_tag_i[ROT_TAG_ITEM+:2]};
  assign spec_rcp_back  = spec_cor_back && (spec_cor_kind == COR_KIND_RCP);
  assign spec_peak_back = spec_cor_back && (spec_cor_kind == COR_KIND_PEAK);
  assign spec_dlt_back  = spec_rot_back && (spec_rot_kind == ROT_PEAK_DLT);
  assign spec_vtx_back  = spec_rot_back && (spec_rot_kind == ROT_PEAK_VTX);
  assign spec_r0_lane0  = rot_r0_i[0+:EJ_A_W];
  assign spec_r0_lane1  = rot_r0_i[EJ_A_W+:EJ_A_W];

  always @(*) begin
    if ($signed(spec_r0_lane0) > $signed({{(EJ_A_W - SPEC_DLT_W) {1'b0}}, SPEC_DLT_MAX})) begin
      spec_delta_clamp = SPEC_DLT_MAX;
    end else if ($signed(
            spec_r0_lane0
        ) < -$signed(
            {{(EJ_A_W - SPEC_DLT_W) {1'b0}}, SPEC_DLT_MAX}
        )) begin
      spec_delta_clamp = {SPEC_DLT_W{1'b0}} - SPEC_DLT_MAX;
    end else begin
      spec_delta_clamp = spec_r0_lane0[SPEC_DLT_W-1:0];
    end
  end

  always @(*) begin
    spec_back_d0  = {SPEC_D_W{1'b0}};
    spec_back_u   = {EJ_Q15_W{1'b0}};
    spec_back_bin = {EJ_BIN_W{1'b0}};
    for (item_2 = 0; item_2 < EJ_K_MAX; item_2 = item_2 + 1) begin
      if (spec_rot_item == item_2[SPEC_ITEM_W-1:0]) begin
        spec_back_d0 = min_d0_i[item_2*SPEC_D_W+:SPEC_D_W];
        spec_back_u  = min_u_i[item_2*EJ_Q15_W+:EJ_Q15_W];
      end
      if (cor_tag_i[SPEC_ITEM_W-1:0] == item_2[SPEC_ITEM_W-1:0]) begin
        spec_back_bin = min_bin_i[item_2*EJ_BIN_W+:EJ_BIN_W];
      end
    end
    spec_vertex_diff = {{(EJ_A_W + 2 - SPEC_D_W) {1'b0}}, spec_back_d0} -
        {{2{spec_r0_lane1[EJ_A_W-1]}}, spec_r0_lane1};
  end

  always @(posedge clk) begin
    for (item_3 = 0; item_3 < EJ_K_MAX; item_3 = item_3 + 1) begin
      if (spec_rcp_back && (cor_tag_i[SPEC_ITEM_W-1:0] == item_3[SPEC_ITEM_W-1:0])) begin
        spec_quot_q[item_3*EJ_COR_W+:EJ_COR_W] <= cor_y_i;
        spec_expo_q[item_3*EJ_COR_SHIFT_W+:EJ_COR_SHIFT_W] <= cor_shift_i;
      end
      if (spec_dlt_back && (spec_rot_item == item_3[SPEC_ITEM_W-1:0])) begin
        spec_delta_q[item_3*SPEC_DLT_W+:SPEC_DLT_W] <= spec_delta_clamp;
      end
      if (spec_vtx_back && (spec_rot_item == item_3[SPEC_ITEM_W-1:0])) begin
        spec_angle_q[item_3*EJ_Q15_W+:EJ_Q15_W] <= spec_back_u + spec_r0_lane0[EJ_Q15_W-1:0];
        if (spec_vertex_diff[EJ_A_W+1]) begin
          spec_vertex_q[item_3*EJ_COR_W+:EJ_COR_W] <= {EJ_COR_W{1'b0}};
        end else if (spec_vertex_diff[EJ_A_W:EJ_A_W-1] != 2'b00) begin
          spec_vertex_q[item_3*EJ_COR_W+:EJ_COR_W] <= {1'b0, {(EJ_COR_W - 1) {1'b1}}};
        end else begin
          spec_vertex_q[item_3*EJ_COR_W+:EJ_COR_W] <= spec_vertex_diff[EJ_COR_W-1:0];
        end
      end
    end
  end

  // reported peaks
  reg [EJ_Q15_W-1:0] spec_back_angle;

  always @(*) begin
    spec_back_angle = {EJ_Q15_W{1'b0}};
    for (item_4 = 0; item_4 < EJ_K_MAX; item_4 = item_4 + 1) begin
      if (cor_tag_i[SPEC_ITEM_W-1:0] == item_4[SPEC_ITEM_W-1:0]) begin
        spec_back_angle = spec_angle_q[item_4*EJ_Q15_W+:EJ_Q15_W];
      end
    end
  end

  ej_spec_rank u_rank (
      .clk(clk),
      .rst_n(rst_n),
      .rank_clear_i(peak_clear_i),
      .rank_valid_i(spec_peak_back),
      .rank_quot_i(cor_y_i),
      .rank_expo_i(cor_shift_i),
      .rank_angle_i(spec_back_angle),
      .rank_bin_i(spec_back_bin),
      .rank_used_o(peak_used_o),
      .rank_angle_o(peak_angle_o),
      .rank_mant_o(peak_mant_o),
      .rank_expo_o(peak_expo_o)
  );

  assign peak_cor_x_o = spec_cor_x;
  assign peak_cor_y_o = spec_cor_y;
  assign peak_cor_tag_o = spec_cor_tag;
  assign peak_rot_tag_o = spec_lane_tag;
  assign peak_rot_shift_o = spec_lane_shift;
  assign peak_rot_a0_o = spec_lane_a0;
  assign peak_rot_b0_o = spec_lane_b0;
  assign peak_back_o = spec_rcp_back || spec_dlt_back || spec_vtx_back || spec_peak_back;

endmodule
