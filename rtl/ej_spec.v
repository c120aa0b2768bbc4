module ej_spec (
    clk,
    rst_n,
    mdl_ctx_valid_i,
    spec_ctx_ready_o,
    mdl_ctx_i,
    spec_ctx_valid_o,
    res_ctx_ready_i,
    spec_ctx_o,
    spec_own_o,
    jobq_abort_i,
    rot_sat_count_i,
    spec_rot_valid_o,
    spec_rot_op_o,
    spec_rot_tag_o,
    spec_rot_shift_o,
    spec_rot_vsat_o,
    spec_rot_a0_o,
    spec_rot_a1_o,
    spec_rot_b0_o,
    spec_rot_b1_o,
    spec_rot_b2_o,
    spec_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    spec_cor_valid_o,
    spec_cor_op_o,
    spec_cor_tag_o,
    spec_cor_gain_o,
    spec_cor_x_o,
    spec_cor_y_o,
    spec_cor_z_o,
    cor_valid_i,
    cor_tag_i,
    cor_x_i,
    cor_y_i,
    cor_z_i,
    cor_shift_i,
    spec_ms_v_rd_en_o,
    spec_ms_v_rd_col_o,
    spec_ms_v_rd_line_o,
    spec_ms_v_rd_half_o,
    ms_v_rd_data_i,
    spec_ms_v_rd_keep_o,
    ms_perr_valid_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  output wire [EJ_BANKS-1:0] spec_ms_v_rd_keep_o;
  input wire ms_perr_valid_i;
  input wire mdl_ctx_valid_i;
  output wire spec_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] mdl_ctx_i;
  output wire spec_ctx_valid_o;
  input wire res_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] spec_ctx_o;
  output wire spec_own_o;
  input wire jobq_abort_i;
  input wire [EJ_SAT_W-1:0] rot_sat_count_i;
  output wire spec_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] spec_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] spec_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] spec_rot_shift_o;
  output wire spec_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  // r1 is not used by any request of this unit, and r0 only on lanes 0 and 1
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire spec_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] spec_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] spec_cor_tag_o;
  output wire spec_cor_gain_o;
  output wire [EJ_COR_W-1:0] spec_cor_x_o;
  output wire [EJ_COR_W-1:0] spec_cor_y_o;
  output wire [EJ_ANG_W-1:0] spec_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_COR_TAG_W-1:0] cor_tag_i;
  input wire [EJ_COR_W-1:0] cor_x_i;
  input wire [EJ_COR_W-1:0] cor_y_i;
  // ROTATE and RECIP leave z at zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_ANG_W-1:0] cor_z_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EJ_COR_SHIFT_W-1:0] cor_shift_i;
  output wire spec_ms_v_rd_en_o;
  output wire spec_ms_v_rd_col_o;
  output wire [EJ_IDX_W-1:0] spec_ms_v_rd_line_o;
  output wire spec_ms_v_rd_half_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;

  // states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] SPEC_IDLE = 4'd0;
  localparam [STATE_W-1:0] SPEC_LOAD = 4'd1;
  localparam [STATE_W-1:0] SPEC_SCAN = 4'd2;
  localparam [STATE_W-1:0] SPEC_DRAIN = 4'd3;
  localparam [STATE_W-1:0] SPEC_RCP = 4'd4;
  localparam [STATE_W-1:0] SPEC_DLT = 4'd5;
  localparam [STATE_W-1:0] SPEC_VTX = 4'd6;
  localparam [STATE_W-1:0] SPEC_PEAK = 4'd7;
  localparam [STATE_W-1:0] SPEC_OUT = 4'd8;

  // number widths
  localparam SPEC_D_W = 22;
  localparam SPEC_P_W = EJ_ACC_W + 2;
  localparam SPEC_DLT_W = EJ_LANE_B_W;
  localparam SPEC_ELEM_W = 3;
  localparam SPEC_ITEM_W = EJ_K_W;
  localparam SPEC_PEND_W = 6;
  localparam SPEC_SLOT_W = EJ_K_MAX;
  localparam [SPEC_DLT_W-1:0] SPEC_DLT_MAX = 18'h10000;
  localparam [EJ_ROT_SHIFT_W-1:0] SPEC_VTX_SHIFT = 6'd19;
  localparam [EJ_ROT_SHIFT_W-1:0] SPEC_DLT_BIAS = 6'd6;

  // cordic tag
  localparam COR_TAG_FIRST = 3;
  localparam COR_TAG_LAST = 4;
  localparam COR_TAG_KIND = 5;
  localparam [1:0] COR_KIND_STEER = 2'd0;
  localparam [1:0] COR_KIND_RCP = 2'd1;
  localparam [1:0] COR_KIND_PEAK = 2'd2;

  // lane tag
  localparam ROT_TAG_DOT = 0;
  localparam ROT_TAG_FIRST = 1;
  localparam ROT_TAG_LAST = 2;
  localparam ROT_TAG_SQ = 3;
  localparam ROT_TAG_OP = 4;
  localparam ROT_TAG_ITEM = 6;
  localparam [1:0] ROT_PEAK_DLT = 2'd1;
  localparam [1:0] ROT_PEAK_VTX = 2'd2;

  // loop indices
  integer column;
  integer column_2;
  integer column_3;
  integer item;
  integer item_2;
  integer item_3;
  integer item_4;
  integer order;
  integer pair;
  integer slot;

  reg [STATE_W-1:0] spec_state_q;
  reg spec_own_q;
  reg [EJ_CTX_W-1:0] spec_ctx_q;
  reg [EJ_CODE_W-1:0] spec_code_q;
  reg spec_abort_q;
  reg spec_worked_q;
  reg spec_perr_q;
  reg [EJ_SAT_W-1:0] spec_sat_q;

  // job fields
  wire [EJ_M_W-1:0] spec_m;
  wire [EJ_K_W-1:0] spec_k;
  wire [EJ_Q15_W-1:0] spec_start;
  wire [EJ_Q15_W-1:0] spec_step;
  wire [EJ_BIN_W-1:0] spec_count;
  wire [EJ_CODE_W-1:0] spec_in_code;
  wire [EJ_K_W-1:0] spec_in_k;
  wire [SPEC_ELEM_W:0] spec_in_m;
  wire [EJ_Q15_W-1:0] spec_in_start;

  assign spec_m = spec_ctx_q[EJ_X_M_LSB+:EJ_M_W];
  assign spec_k = spec_ctx_q[EJ_X_K_LSB+:EJ_K_W];
  assign spec_start = spec_ctx_q[EJ_X_START_LSB+:EJ_Q15_W];
  assign spec_step = spec_ctx_q[EJ_X_STEP_LSB+:EJ_Q15_W];
  assign spec_count = spec_ctx_q[EJ_X_COUNT_LSB+:EJ_BIN_W];
  assign spec_in_code = mdl_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W];
  assign spec_in_k = mdl_ctx_i[EJ_X_K_LSB+:EJ_K_W];
  assign spec_in_m = mdl_ctx_i[EJ_X_M_LSB+:SPEC_ELEM_W+1];
  assign spec_in_start = mdl_ctx_i[EJ_X_START_LSB+:EJ_Q15_W];

  wire spec_accept;
  wire spec_hand_off;

  assign spec_accept   = mdl_ctx_valid_i && (spec_state_q == SPEC_IDLE);
  assign spec_hand_off = (spec_state_q == SPEC_OUT) && res_ctx_ready_i;

  // array halves
  reg [SPEC_ELEM_W-1:0] spec_half_q;
  reg spec_odd_q;
  reg spec_wrap_q;

  // a full circle has count = 2^c and step = 2^(16 - c)
  reg spec_in_wrap;

  always @(*) begin
    spec_in_wrap = 1'b0;
    for (order = 1; order < EJ_BIN_W; order = order + 1) begin
      if ((mdl_ctx_i[EJ_X_COUNT_LSB+:EJ_BIN_W] == (1 << order)) &&
          (mdl_ctx_i[EJ_X_STEP_LSB+:EJ_Q15_W] == (1 << (EJ_Q15_W - order)))) begin
        spec_in_wrap = 1'b1;
      end
    end
  end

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

  // scan issue
  reg [EJ_BIN_W-1:0] spec_bins_q;
  reg [SPEC_ELEM_W-1:0] spec_elem_q;
  reg [EJ_Q15_W-1:0] spec_u_q;
  reg [EJ_Q15_W-1:0] spec_u_next_q;
  reg [EJ_ANG_W-1:0] spec_phase_q;
  wire spec_bin_end;
  wire spec_last_bin;
  wire [SPEC_ELEM_W-1:0] spec_elem_top;

  assign spec_elem_top = spec_half_q - {{(SPEC_ELEM_W - 1) {1'b0}}, 1'b1};
  assign spec_bin_end  = (spec_state_q == SPEC_SCAN) && (spec_elem_q == {SPEC_ELEM_W{1'b0}});
  assign spec_last_bin = (spec_bins_q == spec_count - {{(EJ_BIN_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_bins_q <= {EJ_BIN_W{1'b0}};
      spec_elem_q <= {SPEC_ELEM_W{1'b0}};
    end else if (spec_accept) begin
      spec_bins_q <= {EJ_BIN_W{1'b0}};
      spec_elem_q <= spec_in_m[SPEC_ELEM_W:1] - {{(SPEC_ELEM_W - 1) {1'b0}}, 1'b1};
    end else if (spec_state_q == SPEC_SCAN) begin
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
    if (spec_accept) begin
      spec_u_q <= spec_in_start;
      spec_phase_q <= first_phase(spec_in_start, spec_in_m[0]);
    end else if (spec_state_q == SPEC_SCAN) begin
      spec_u_next_q <= spec_u_q + spec_step;
      if (spec_bin_end) begin
        spec_u_q <= spec_u_next_q;
        spec_phase_q <= first_phase(spec_u_next_q, spec_odd_q);
      end else begin
        spec_phase_q <= spec_phase_q - {spec_u_q, 8'd0};
      end
    end
  end

  // peak items
  reg [SPEC_ITEM_W-1:0] spec_item_q;
  reg [SPEC_ITEM_W-1:0] spec_back_q;
  wire [EJ_K_W-1:0] spec_found;
  wire spec_item_issue;

  assign spec_item_issue = (spec_item_q != spec_found) &&
      ((spec_state_q == SPEC_RCP) || (spec_state_q == SPEC_DLT) ||
       (spec_state_q == SPEC_VTX) || (spec_state_q == SPEC_PEAK));

  // kept minima
  wire spec_min_done;
  wire [EJ_K_MAX*SPEC_D_W-1:0] spec_min_d0;
  wire [EJ_K_MAX*EJ_LANE_A_W-1:0] spec_min_num;
  wire [EJ_K_MAX*EJ_LANE_A_W-1:0] spec_min_den;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] spec_min_u;
  wire [EJ_K_MAX*EJ_BIN_W-1:0] spec_min_bin;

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
      if (spec_item_q == item[SPEC_ITEM_W-1:0]) begin
        spec_item_num = spec_min_num[item*EJ_LANE_A_W+:EJ_LANE_A_W];
        spec_item_den = spec_min_den[item*EJ_LANE_A_W+:EJ_LANE_A_W];
        spec_item_quot = spec_quot_q[item*EJ_COR_W+:EJ_COR_W];
        spec_item_expo = spec_expo_q[item*EJ_COR_SHIFT_W+:EJ_COR_SHIFT_W];
        spec_item_delta = spec_delta_q[item*SPEC_DLT_W+:SPEC_DLT_W];
        spec_item_vertex = spec_vertex_q[item*EJ_COR_W+:EJ_COR_W];
      end
    end
  end

  // cordic requests
  reg spec_cor_valid_q;
  reg [EJ_COR_OP_W-1:0] spec_cor_op_q;
  reg [EJ_COR_TAG_W-1:0] spec_cor_tag_q;
  reg spec_cor_gain_q;
  reg [EJ_COR_W-1:0] spec_cor_x_q;
  reg [EJ_COR_W-1:0] spec_cor_y_q;
  reg [EJ_ANG_W-1:0] spec_cor_z_q;
  wire spec_steer_issue;

  assign spec_steer_issue = (spec_state_q == SPEC_SCAN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_cor_valid_q <= 1'b0;
    end else begin
      spec_cor_valid_q <= spec_steer_issue ||
          (spec_item_issue && ((spec_state_q == SPEC_RCP) || (spec_state_q == SPEC_PEAK)));
    end
  end

  // operands are rewritten every cycle and reach the cordic only while spec owns it
  always @(posedge clk) begin
    spec_cor_op_q <= spec_steer_issue ? EJ_COR_OP_ROTATE : EJ_COR_OP_RECIP;
    spec_cor_gain_q <= spec_steer_issue;
    spec_cor_x_q <= {EJ_COR_W{1'b0}};
    spec_cor_y_q <= {EJ_COR_W{1'b0}};
    spec_cor_z_q <= {EJ_ANG_W{1'b0}};
    spec_cor_tag_q <= {EJ_COR_TAG_W{1'b0}};
    if (spec_steer_issue) begin
      spec_cor_z_q <= spec_phase_q;
      spec_cor_tag_q[COR_TAG_KIND+:2] <= COR_KIND_STEER;
      spec_cor_tag_q[COR_TAG_LAST] <= (spec_elem_q == {SPEC_ELEM_W{1'b0}});
      spec_cor_tag_q[COR_TAG_FIRST] <= (spec_elem_q == spec_elem_top);
      spec_cor_tag_q[SPEC_ELEM_W-1:0] <= spec_elem_q;
    end else if (spec_item_issue && (spec_state_q == SPEC_RCP)) begin
      spec_cor_x_q <= spec_item_den;
      spec_cor_y_q <= spec_item_num;
      spec_cor_tag_q[COR_TAG_KIND+:2] <= COR_KIND_RCP;
      spec_cor_tag_q[SPEC_ITEM_W-1:0] <= spec_item_q;
    end else if (spec_item_issue && (spec_state_q == SPEC_PEAK)) begin
      spec_cor_x_q <= spec_item_vertex;
      spec_cor_y_q <= {{(EJ_COR_W - 1) {1'b0}}, 1'b1};
      spec_cor_tag_q[COR_TAG_KIND+:2] <= COR_KIND_PEAK;
      spec_cor_tag_q[SPEC_ITEM_W-1:0] <= spec_item_q;
    end
  end

  // steering values back from the cordic
  wire spec_cor_back;
  wire [1:0] spec_cor_kind;
  reg spec_steer_q;
  reg spec_steer_first_q;
  reg spec_steer_last_q;
  reg [SPEC_ELEM_W-1:0] spec_steer_elem_q;
  reg [EJ_LANE_A_W-1:0] spec_cos_q;
  reg [EJ_LANE_A_W-1:0] spec_sin_q;

  assign spec_cor_back = cor_valid_i && spec_own_q;
  assign spec_cor_kind = cor_tag_i[COR_TAG_KIND+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_steer_q <= 1'b0;
    end else begin
      spec_steer_q <= spec_cor_back && (spec_cor_kind == COR_KIND_STEER);
    end
  end

  always @(posedge clk) begin
    spec_steer_first_q <= cor_tag_i[COR_TAG_FIRST];
    spec_steer_last_q <= cor_tag_i[COR_TAG_LAST];
    spec_steer_elem_q <= cor_tag_i[SPEC_ELEM_W-1:0];
    spec_cos_q <= {cor_x_i[EJ_COR_W-1], cor_x_i[EJ_COR_W-1:1]};
    spec_sin_q <= {cor_y_i[EJ_COR_W-1], cor_y_i[EJ_COR_W-1:1]};
  end

  // signal eigenvector columns
  wire spec_loaded;
  wire [EJ_K_MAX*EJ_LANE_B_W-1:0] spec_w_cos;
  wire [EJ_K_MAX*EJ_LANE_B_W-1:0] spec_w_sin;
  wire [EJ_K_MAX*EJ_LANE_B_W-1:0] spec_w_mid;
  wire spec_rd_en;
  wire [EJ_IDX_W-1:0] spec_rd_line;
  wire spec_rd_half;
  wire [EJ_BANKS-1:0] spec_rd_keep;

  ej_spec_vbuf u_vbuf (
      .clk(clk),
      .rst_n(rst_n),
      .vbuf_clear_i(spec_accept),
      .vbuf_load_i(spec_state_q == SPEC_LOAD),
      .vbuf_k_i(spec_k),
      .vbuf_m_i(spec_m),
      .vbuf_eigidx_i(spec_ctx_q[EJ_X_EIGIDX_LSB+:EJ_K_MAX*EJ_IDX_W]),
      .vbuf_half_i(spec_half_q),
      .vbuf_odd_i(spec_odd_q),
      .vbuf_elem_i(spec_steer_elem_q),
      .vbuf_rd_en_o(spec_rd_en),
      .vbuf_rd_line_o(spec_rd_line),
      .vbuf_rd_half_o(spec_rd_half),
      .vbuf_rd_keep_o(spec_rd_keep),
      .ms_v_rd_data_i(ms_v_rd_data_i),
      .vbuf_loaded_o(spec_loaded),
      .vbuf_cos_o(spec_w_cos),
      .vbuf_sin_o(spec_w_sin),
      .vbuf_mid_o(spec_w_mid)
  );

  // projections e_j^T a(u), summed over the requests of a bin
  wire spec_rot_back;
  wire spec_dot_back;
  wire spec_sq_back;
  wire [1:0] spec_rot_kind;
  wire [SPEC_ITEM_W-1:0] spec_rot_item;
  reg [EJ_K_MAX*SPEC_P_W-1:0] spec_proj_q;
  reg spec_complete_q;
  wire [EJ_K_MAX*EJ_ACC_W-1:0] spec_terms;

  assign spec_rot_back = rot_valid_i && spec_own_q;
  assign spec_dot_back = spec_rot_back && rot_tag_i[ROT_TAG_DOT];
  assign spec_sq_back = spec_rot_back && rot_tag_i[ROT_TAG_SQ];
  assign spec_rot_kind = rot_tag_i[ROT_TAG_OP+:2];
  assign spec_rot_item = {1'b0, rot_tag_i[ROT_TAG_ITEM+:2]};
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
        {(SPEC_P_W - EJ_LANE_B_W - 21) {spec_w_mid[column*EJ_LANE_B_W+EJ_LANE_B_W-1]}},
        spec_w_mid[column*EJ_LANE_B_W+:EJ_LANE_B_W],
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

  // lane requests
  reg spec_req_valid_q;
  reg [EJ_ROT_OP_W-1:0] spec_req_op_q;
  reg [EJ_ROT_TAG_W-1:0] spec_req_tag_q;
  reg [EJ_ROT_SHIFT_W-1:0] spec_req_shift_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_req_a0_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] spec_req_a1_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_req_b0_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_req_b1_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_req_b2_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] spec_req_b3_q;
  wire spec_lane_peak;
  wire [EJ_LANE_A_W-1:0] spec_step_four;

  assign spec_lane_peak = spec_item_issue &&
      ((spec_state_q == SPEC_DLT) || (spec_state_q == SPEC_VTX));
  assign spec_step_four = {{(EJ_LANE_A_W - EJ_Q15_W - 2) {1'b0}}, spec_step, 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_req_valid_q <= 1'b0;
    end else begin
      spec_req_valid_q <= spec_steer_q || spec_complete_q || spec_lane_peak;
    end
  end

  always @(posedge clk) begin
    spec_req_op_q <= spec_lane_peak ? EJ_ROT_OP_CMUL : EJ_ROT_OP_DOT;
    spec_req_shift_q <= {EJ_ROT_SHIFT_W{1'b0}};
    spec_req_tag_q <= {EJ_ROT_TAG_W{1'b0}};
    spec_req_a0_q <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    spec_req_a1_q <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    spec_req_b0_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_req_b1_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_req_b2_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    spec_req_b3_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    if (spec_lane_peak) begin
      spec_req_tag_q[ROT_TAG_ITEM+:2] <= spec_item_q[1:0];
      if (spec_state_q == SPEC_DLT) begin
        spec_req_tag_q[ROT_TAG_OP+:2] <= ROT_PEAK_DLT;
        spec_req_shift_q <= SPEC_DLT_BIAS - spec_item_expo;
        spec_req_a0_q[0+:EJ_LANE_A_W] <= spec_item_quot;
        spec_req_b0_q[0+:EJ_LANE_B_W] <= {{(EJ_LANE_B_W - 1) {1'b0}}, 1'b1};
      end else begin
        spec_req_tag_q[ROT_TAG_OP+:2] <= ROT_PEAK_VTX;
        spec_req_shift_q <= SPEC_VTX_SHIFT;
        spec_req_a0_q[0+:EJ_LANE_A_W] <= spec_step_four;
        spec_req_b0_q[0+:EJ_LANE_B_W] <= spec_item_delta;
        spec_req_a0_q[EJ_LANE_A_W+:EJ_LANE_A_W] <= spec_item_num;
        spec_req_b0_q[EJ_LANE_B_W+:EJ_LANE_B_W] <= spec_item_delta;
      end
    end else begin
      spec_req_tag_q[ROT_TAG_DOT] <= spec_steer_q;
      spec_req_tag_q[ROT_TAG_FIRST] <= spec_steer_first_q;
      spec_req_tag_q[ROT_TAG_LAST] <= spec_steer_last_q;
      spec_req_tag_q[ROT_TAG_SQ] <= spec_complete_q;
      if (spec_steer_q) begin
        for (pair = 0; pair < 2; pair = pair + 1) begin
          spec_req_a0_q[pair*EJ_LANE_A_W+:EJ_LANE_A_W] <= spec_cos_q;
          spec_req_a1_q[pair*EJ_LANE_A_W+:EJ_LANE_A_W] <= spec_sin_q;
          spec_req_b0_q[pair*EJ_LANE_B_W+:EJ_LANE_B_W] <=
                spec_w_cos[(2*pair)*EJ_LANE_B_W+:EJ_LANE_B_W];
          spec_req_b1_q[pair*EJ_LANE_B_W+:EJ_LANE_B_W] <=
                spec_w_sin[(2*pair)*EJ_LANE_B_W+:EJ_LANE_B_W];
          spec_req_b2_q[pair*EJ_LANE_B_W+:EJ_LANE_B_W] <=
                spec_w_cos[(2*pair+1)*EJ_LANE_B_W+:EJ_LANE_B_W];
          spec_req_b3_q[pair*EJ_LANE_B_W+:EJ_LANE_B_W] <=
                spec_w_sin[(2*pair+1)*EJ_LANE_B_W+:EJ_LANE_B_W];
        end
      end
      if (spec_complete_q) begin
        for (pair = 0; pair < 2; pair = pair + 1) begin
          spec_req_a0_q[(pair+2)*EJ_LANE_A_W+:EJ_LANE_A_W] <=
                spec_proj_round[(2*pair)*EJ_LANE_A_W+:EJ_LANE_A_W];
          spec_req_a1_q[(pair+2)*EJ_LANE_A_W+:EJ_LANE_A_W] <=
                spec_proj_round[(2*pair+1)*EJ_LANE_A_W+:EJ_LANE_A_W];
          spec_req_b0_q[(pair+2)*EJ_LANE_B_W+:EJ_LANE_B_W] <=
                spec_proj_round[(2*pair)*EJ_LANE_A_W+6+:EJ_LANE_B_W];
          spec_req_b1_q[(pair+2)*EJ_LANE_B_W+:EJ_LANE_B_W] <=
                spec_proj_round[(2*pair+1)*EJ_LANE_A_W+6+:EJ_LANE_B_W];
          spec_req_b2_q[(pair+2)*EJ_LANE_B_W+:EJ_LANE_B_W] <= {
            12'd0, spec_proj_round[(2*pair)*EJ_LANE_A_W+:6]
          };
          spec_req_b3_q[(pair+2)*EJ_LANE_B_W+:EJ_LANE_B_W] <= {
            12'd0, spec_proj_round[(2*pair+1)*EJ_LANE_A_W+:6]
          };
        end
      end
    end
  end

  // outstanding results
  reg [SPEC_PEND_W-1:0] spec_cor_pend_q;
  reg [SPEC_PEND_W-1:0] spec_rot_pend_q;
  wire spec_scan_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_cor_pend_q <= {SPEC_PEND_W{1'b0}};
      spec_rot_pend_q <= {SPEC_PEND_W{1'b0}};
    end else begin
      spec_cor_pend_q <= spec_cor_pend_q + {{(SPEC_PEND_W - 1) {1'b0}}, spec_cor_valid_q} -
          {{(SPEC_PEND_W - 1) {1'b0}}, spec_cor_back};
      spec_rot_pend_q <= spec_rot_pend_q + {{(SPEC_PEND_W - 1) {1'b0}}, spec_req_valid_q} -
          {{(SPEC_PEND_W - 1) {1'b0}}, spec_rot_back};
    end
  end

  assign spec_scan_busy = (spec_cor_pend_q != {SPEC_PEND_W{1'b0}}) ||
      (spec_rot_pend_q != {SPEC_PEND_W{1'b0}}) || spec_cor_valid_q || spec_req_valid_q ||
      spec_steer_q || spec_complete_q;

  ej_spec_min u_min (
      .clk(clk),
      .rst_n(rst_n),
      .min_clear_i(spec_accept),
      .min_m_i(spec_m),
      .min_count_i(spec_count),
      .min_start_i(spec_start),
      .min_step_i(spec_step),
      .min_wrap_i(spec_wrap_q),
      .min_k_i(spec_k),
      .min_sq_valid_i(spec_sq_back),
      .min_sq_acc0_i(rot_acc0_i[2*EJ_ACC_W+:2*EJ_ACC_W]),
      .min_sq_acc1_i(rot_acc1_i[2*EJ_ACC_W+:2*EJ_ACC_W]),
      .min_done_o(spec_min_done),
      .min_found_o(spec_found),
      .min_d0_o(spec_min_d0),
      .min_num_o(spec_min_num),
      .min_den_o(spec_min_den),
      .min_u_o(spec_min_u),
      .min_bin_o(spec_min_bin)
  );

  // refinement results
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
        spec_back_d0 = spec_min_d0[item_2*SPEC_D_W+:SPEC_D_W];
        spec_back_u  = spec_min_u[item_2*EJ_Q15_W+:EJ_Q15_W];
      end
      if (cor_tag_i[SPEC_ITEM_W-1:0] == item_2[SPEC_ITEM_W-1:0]) begin
        spec_back_bin = spec_min_bin[item_2*EJ_BIN_W+:EJ_BIN_W];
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
  wire [SPEC_SLOT_W-1:0] spec_out_used;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] spec_out_angle;
  wire [EJ_K_MAX*EJ_PEAK_W-1:0] spec_out_mant;
  wire [EJ_K_MAX*EJ_PEAK_EXP_W-1:0] spec_out_expo;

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
      .rank_clear_i(spec_accept),
      .rank_valid_i(spec_peak_back),
      .rank_quot_i(cor_y_i),
      .rank_expo_i(cor_shift_i),
      .rank_angle_i(spec_back_angle),
      .rank_bin_i(spec_back_bin),
      .rank_used_o(spec_out_used),
      .rank_angle_o(spec_out_angle),
      .rank_mant_o(spec_out_mant),
      .rank_expo_o(spec_out_expo)
  );

  // control
  wire spec_item_back;
  wire spec_phase_done;
  wire [EJ_CODE_W-1:0] spec_stop_code;

  assign spec_item_back  = spec_rcp_back || spec_dlt_back || spec_vtx_back || spec_peak_back;
  assign spec_phase_done = (spec_item_q == spec_found) && (spec_back_q == spec_found);
  assign spec_stop_code  = spec_perr_q ? EJ_CODE_STORE_ERROR : EJ_CODE_ABORTED;

  // A parity error of a column read marks the job, and the next boundary ends
  // it as an abort would. The report of the last read arrives in the cycle in
  // which the load ends, so that read is caught at the end of the first bin.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_perr_q <= 1'b0;
    end else if (spec_accept) begin
      spec_perr_q <= 1'b0;
    end else if (ms_perr_valid_i && spec_own_q) begin
      spec_perr_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_state_q <= SPEC_IDLE;
      spec_own_q <= 1'b0;
      spec_abort_q <= 1'b0;
      spec_worked_q <= 1'b0;
      spec_item_q <= {SPEC_ITEM_W{1'b0}};
      spec_back_q <= {SPEC_ITEM_W{1'b0}};
    end else begin
      if (spec_item_issue) begin
        spec_item_q <= spec_item_q + {{(SPEC_ITEM_W - 1) {1'b0}}, 1'b1};
      end
      if (spec_item_back) begin
        spec_back_q <= spec_back_q + {{(SPEC_ITEM_W - 1) {1'b0}}, 1'b1};
      end
      case (spec_state_q)
        SPEC_IDLE: begin
          if (spec_accept) begin
            spec_own_q <= 1'b1;
            spec_abort_q <= 1'b0;
            spec_worked_q <= 1'b0;
            if (spec_in_code == EJ_CODE_OK) begin
              if (jobq_abort_i) begin
                spec_state_q <= SPEC_OUT;
              end else if (spec_in_k == {EJ_K_W{1'b0}}) begin
                spec_state_q <= SPEC_OUT;
              end else begin
                spec_worked_q <= 1'b1;
                spec_state_q  <= SPEC_LOAD;
              end
            end else begin
              spec_state_q <= SPEC_OUT;
            end
          end
        end
        SPEC_LOAD: begin
          if (spec_loaded && spec_perr_q) begin
            spec_abort_q <= 1'b1;
            spec_state_q <= SPEC_DRAIN;
          end else if (spec_loaded) begin
            spec_state_q <= SPEC_SCAN;
          end
        end
        SPEC_SCAN: begin
          if (spec_bin_end && (spec_last_bin || jobq_abort_i || spec_perr_q)) begin
            spec_abort_q <= !spec_last_bin || spec_perr_q;
            spec_state_q <= SPEC_DRAIN;
          end
        end
        SPEC_DRAIN: begin
          if (spec_abort_q) begin
            if (!spec_scan_busy) begin
              spec_state_q <= SPEC_OUT;
            end
          end else if (spec_min_done) begin
            spec_item_q  <= {SPEC_ITEM_W{1'b0}};
            spec_back_q  <= {SPEC_ITEM_W{1'b0}};
            spec_state_q <= SPEC_RCP;
          end
        end
        SPEC_RCP, SPEC_DLT, SPEC_VTX: begin
          if (spec_phase_done) begin
            spec_item_q  <= {SPEC_ITEM_W{1'b0}};
            spec_back_q  <= {SPEC_ITEM_W{1'b0}};
            spec_state_q <= spec_state_q + {{(STATE_W - 1) {1'b0}}, 1'b1};
          end
        end
        SPEC_PEAK: begin
          if (spec_phase_done) begin
            spec_state_q <= SPEC_OUT;
          end
        end
        SPEC_OUT: begin
          if (spec_hand_off) begin
            spec_own_q   <= 1'b0;
            spec_state_q <= SPEC_IDLE;
          end
        end
        default: begin
          spec_state_q <= SPEC_IDLE;
        end
      endcase
    end
  end

  // job context and code
  always @(posedge clk) begin
    if (spec_accept) begin
      spec_ctx_q  <= mdl_ctx_i;
      spec_code_q <= spec_in_code;
      spec_half_q <= spec_in_m[SPEC_ELEM_W:1];
      spec_odd_q  <= spec_in_m[0];
      spec_wrap_q <= spec_in_wrap;
      if ((spec_in_code == EJ_CODE_OK) && jobq_abort_i) begin
        spec_code_q <= EJ_CODE_ABORTED;
      end
    end
    if ((spec_state_q == SPEC_DRAIN) && spec_abort_q && !spec_scan_busy) begin
      spec_code_q <= spec_stop_code;
    end

    // an abort that arrives after the last bin ends the job at the peaks
    if ((spec_state_q == SPEC_PEAK) && spec_phase_done && (jobq_abort_i || spec_perr_q)) begin
      spec_code_q <= spec_stop_code;
    end
    if (((spec_state_q != SPEC_OUT) && (spec_state_q != SPEC_IDLE)) || spec_accept) begin
      spec_sat_q <= rot_sat_count_i;
    end
  end

  // outgoing context
  reg [EJ_CTX_W-1:0] spec_ctx_out;
  wire spec_fields;

  assign spec_fields = spec_worked_q && (spec_code_q == EJ_CODE_OK);

  always @(*) begin
    spec_ctx_out = spec_ctx_q;
    spec_ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W] = spec_code_q;
    if (spec_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK) begin
      spec_ctx_out[EJ_X_SAT_LSB+:EJ_SAT_W] = spec_sat_q;
    end
    if (spec_fields && (spec_found < spec_k)) begin
      spec_ctx_out[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS] = 1'b1;
    end
    for (slot = 0; slot < EJ_K_MAX; slot = slot + 1) begin
      if (spec_fields && spec_out_used[slot]) begin
        spec_ctx_out[EJ_X_ANGLE_LSB+slot*EJ_Q15_W+:EJ_Q15_W] =
            spec_out_angle[slot*EJ_Q15_W+:EJ_Q15_W];
        spec_ctx_out[EJ_X_PEAKM_LSB+slot*EJ_PEAK_W+:EJ_PEAK_W] =
            spec_out_mant[slot*EJ_PEAK_W+:EJ_PEAK_W];
        spec_ctx_out[EJ_X_PEAKE_LSB+slot*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W] =
            spec_out_expo[slot*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W];
      end else begin
        spec_ctx_out[EJ_X_ANGLE_LSB+slot*EJ_Q15_W+:EJ_Q15_W] = {EJ_Q15_W{1'b0}};
        spec_ctx_out[EJ_X_PEAKM_LSB+slot*EJ_PEAK_W+:EJ_PEAK_W] = {EJ_PEAK_W{1'b0}};
        spec_ctx_out[EJ_X_PEAKE_LSB+slot*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W] = {EJ_PEAK_EXP_W{1'b0}};
      end
    end
  end

  assign spec_ctx_ready_o = (spec_state_q == SPEC_IDLE);
  assign spec_ctx_valid_o = (spec_state_q == SPEC_OUT);
  assign spec_ctx_o = spec_ctx_out;
  assign spec_own_o = spec_own_q;

  assign spec_rot_valid_o = spec_req_valid_q;
  assign spec_rot_op_o = spec_req_op_q;
  assign spec_rot_tag_o = spec_req_tag_q;
  assign spec_rot_shift_o = spec_req_shift_q;
  assign spec_rot_vsat_o = 1'b0;
  assign spec_rot_a0_o = spec_req_a0_q;
  assign spec_rot_a1_o = spec_req_a1_q;
  assign spec_rot_b0_o = spec_req_b0_q;
  assign spec_rot_b1_o = spec_req_b1_q;
  assign spec_rot_b2_o = spec_req_b2_q;
  assign spec_rot_b3_o = spec_req_b3_q;

  assign spec_cor_valid_o = spec_cor_valid_q;
  assign spec_cor_op_o = spec_cor_op_q;
  assign spec_cor_tag_o = spec_cor_tag_q;
  assign spec_cor_gain_o = spec_cor_gain_q;
  assign spec_cor_x_o = spec_cor_x_q;
  assign spec_cor_y_o = spec_cor_y_q;
  assign spec_cor_z_o = spec_cor_z_q;

  assign spec_ms_v_rd_en_o = spec_rd_en;
  assign spec_ms_v_rd_col_o = spec_rd_en;
  assign spec_ms_v_rd_line_o = spec_rd_line;
  assign spec_ms_v_rd_half_o = spec_rd_half;
  assign spec_ms_v_rd_keep_o = spec_rd_keep;

endmodule
