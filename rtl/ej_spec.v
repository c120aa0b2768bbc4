module ej_spec (
    clk,
    rst_n,
    mdl_ctx_valid_i,
    spec_ctx_ready_o,
    mdl_ctx_i,
    spec_ctx_valid_o,
    res_ctx_ready_i,
    spec_ctx_o,
    spec_ctx_hold_o,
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
    ms_perr_valid_i,
    spec_arm0_stop_o,
    spec_pair_next_o,
    spec_pair_snap_o,
    prep_snap_i,
    prep_snap_valid_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"
  `include "ej_spec_defs.vh"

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
  output wire spec_ctx_hold_o;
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
  output wire spec_arm0_stop_o;
  output wire spec_pair_next_o;
  output wire [EJ_SNAP_IDX_W-1:0] spec_pair_snap_o;
  input wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_i;
  input wire prep_snap_valid_i;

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
  localparam [STATE_W-1:0] SPEC_PAIR = 4'd9;

  // number widths
  localparam SPEC_SLOT_W = EJ_K_MAX;

  // loop indices
  integer order;
  integer slot;

  reg [STATE_W-1:0] spec_state_q;
  reg spec_own_q;
  reg [EJ_CTX_W-1:0] spec_ctx_q;
  reg [EJ_CODE_W-1:0] spec_code_q;
  reg spec_abort_q;
  reg spec_worked_q;
  reg spec_perr_q;
  reg spec_esprit_q;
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
  wire spec_in_esprit;
  wire [EJ_K_W-1:0] spec_esprit_found;

  assign spec_m = spec_ctx_q[EJ_X_M_LSB+:EJ_M_W];
  assign spec_k = spec_ctx_q[EJ_X_K_LSB+:EJ_K_W];
  assign spec_start = spec_ctx_q[EJ_X_START_LSB+:EJ_Q15_W];
  assign spec_step = spec_ctx_q[EJ_X_STEP_LSB+:EJ_Q15_W];
  assign spec_count = spec_ctx_q[EJ_X_COUNT_LSB+:EJ_BIN_W];
  assign spec_in_code = mdl_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W];
  assign spec_in_k = mdl_ctx_i[EJ_X_K_LSB+:EJ_K_W];
  assign spec_in_m = mdl_ctx_i[EJ_X_M_LSB+:SPEC_ELEM_W+1];
  assign spec_in_start = mdl_ctx_i[EJ_X_START_LSB+:EJ_Q15_W];
  assign spec_in_esprit = mdl_ctx_i[EJ_X_METHOD_LSB];

  // an ESPRIT context brings its angles, and pairing takes them as found ones
  assign spec_esprit_found = (spec_code_q == EJ_CODE_OK) ?
      spec_ctx_q[EJ_X_NANG_LSB+:EJ_K_W] : {EJ_K_W{1'b0}};

  // arm 1 of a 2-D job is paired with the angles kept from arm 0
  wire spec_in_pair;

  assign spec_in_pair = (spec_in_code == EJ_CODE_OK) && !jobq_abort_i &&
      (mdl_ctx_i[EJ_X_ALT_M_LSB+:EJ_M_W] != {EJ_M_W{1'b0}}) && mdl_ctx_i[EJ_X_ARM_LSB] &&
      !mdl_ctx_i[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL];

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

  // peak items
  reg [SPEC_ITEM_W-1:0] spec_item_q;
  reg [SPEC_ITEM_W-1:0] spec_back_q;
  wire [EJ_K_W-1:0] spec_found;
  wire spec_item_issue;

  assign spec_item_issue = (spec_item_q != spec_found) &&
      ((spec_state_q == SPEC_RCP) || (spec_state_q == SPEC_DLT) ||
       (spec_state_q == SPEC_VTX) || (spec_state_q == SPEC_PEAK));

  // signal eigenvector columns
  wire spec_loaded;
  wire [SPEC_ELEM_W-1:0] spec_steer_elem;
  wire [EJ_K_MAX*EJ_LANE_B_W-1:0] spec_w_cos;
  wire [EJ_K_MAX*EJ_LANE_B_W-1:0] spec_w_sin;
  wire [EJ_K_MAX*EJ_LANE_B_W-1:0] spec_w_mid;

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
      .vbuf_elem_i(spec_steer_elem),
      .vbuf_rd_en_o(spec_ms_v_rd_en_o),
      .vbuf_rd_line_o(spec_ms_v_rd_line_o),
      .vbuf_rd_half_o(spec_ms_v_rd_half_o),
      .vbuf_rd_keep_o(spec_ms_v_rd_keep_o),
      .ms_v_rd_data_i(ms_v_rd_data_i),
      .vbuf_loaded_o(spec_loaded),
      .vbuf_cos_o(spec_w_cos),
      .vbuf_sin_o(spec_w_sin),
      .vbuf_mid_o(spec_w_mid)
  );

  // scan
  wire spec_bin_end;
  wire spec_last_bin;
  wire [EJ_ANG_W-1:0] spec_scan_cor_z;
  wire [EJ_COR_TAG_W-1:0] spec_scan_cor_tag;
  wire spec_scan_rot_valid;
  wire [EJ_ROT_TAG_W-1:0] spec_scan_rot_tag;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_scan_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_scan_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_scan_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_scan_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_scan_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_scan_rot_b3;
  wire spec_sq_back;

  ej_spec_scan u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .scan_start_i(spec_accept),
      .scan_run_i(spec_state_q == SPEC_SCAN),
      .scan_in_m_i(spec_in_m),
      .scan_in_start_i(spec_in_start),
      .scan_step_i(spec_step),
      .scan_count_i(spec_count),
      .scan_half_i(spec_half_q),
      .scan_odd_i(spec_odd_q),
      .scan_own_i(spec_own_q),
      .cor_valid_i(cor_valid_i),
      .cor_tag_i(cor_tag_i),
      .cor_x_i(cor_x_i),
      .cor_y_i(cor_y_i),
      .rot_valid_i(rot_valid_i),
      .rot_tag_i(rot_tag_i),
      .rot_acc0_i(rot_acc0_i[0+:SPEC_DOT_LANES*EJ_ACC_W]),
      .rot_acc1_i(rot_acc1_i[0+:SPEC_DOT_LANES*EJ_ACC_W]),
      .vbuf_cos_i(spec_w_cos),
      .vbuf_sin_i(spec_w_sin),
      .vbuf_mid_i(spec_w_mid),
      .scan_bin_end_o(spec_bin_end),
      .scan_last_bin_o(spec_last_bin),
      .scan_elem_o(spec_steer_elem),
      .scan_cor_z_o(spec_scan_cor_z),
      .scan_cor_tag_o(spec_scan_cor_tag),
      .scan_rot_valid_o(spec_scan_rot_valid),
      .scan_rot_tag_o(spec_scan_rot_tag),
      .scan_rot_a0_o(spec_scan_rot_a0),
      .scan_rot_a1_o(spec_scan_rot_a1),
      .scan_rot_b0_o(spec_scan_rot_b0),
      .scan_rot_b1_o(spec_scan_rot_b1),
      .scan_rot_b2_o(spec_scan_rot_b2),
      .scan_rot_b3_o(spec_scan_rot_b3),
      .scan_sq_valid_o(spec_sq_back)
  );

  // kept minima
  wire spec_min_done;
  wire [EJ_K_MAX*SPEC_D_W-1:0] spec_min_d0;
  wire [EJ_K_MAX*EJ_LANE_A_W-1:0] spec_min_num;
  wire [EJ_K_MAX*EJ_LANE_A_W-1:0] spec_min_den;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] spec_min_u;
  wire [EJ_K_MAX*EJ_BIN_W-1:0] spec_min_bin;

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

  // refinement, reciprocal peaks and their ranking
  wire [EJ_COR_W-1:0] spec_peak_cor_x;
  wire [EJ_COR_W-1:0] spec_peak_cor_y;
  wire [EJ_COR_TAG_W-1:0] spec_peak_cor_tag;
  wire [EJ_ROT_TAG_W-1:0] spec_peak_rot_tag;
  wire [EJ_ROT_SHIFT_W-1:0] spec_peak_rot_shift;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_peak_rot_a0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_peak_rot_b0;
  wire spec_item_back;
  wire [SPEC_SLOT_W-1:0] spec_out_used;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] spec_out_angle;
  wire [EJ_K_MAX*EJ_PEAK_W-1:0] spec_out_mant;
  wire [EJ_K_MAX*EJ_PEAK_EXP_W-1:0] spec_out_expo;

  ej_spec_peak u_peak (
      .clk(clk),
      .rst_n(rst_n),
      .peak_clear_i(spec_accept),
      .peak_own_i(spec_own_q),
      .peak_item_i(spec_item_q),
      .peak_rcp_i(spec_state_q == SPEC_RCP),
      .peak_dlt_i(spec_state_q == SPEC_DLT),
      .peak_step_i(spec_step),
      .min_d0_i(spec_min_d0),
      .min_num_i(spec_min_num),
      .min_den_i(spec_min_den),
      .min_u_i(spec_min_u),
      .min_bin_i(spec_min_bin),
      .cor_valid_i(cor_valid_i),
      .cor_tag_i(cor_tag_i),
      .cor_y_i(cor_y_i),
      .cor_shift_i(cor_shift_i),
      .rot_valid_i(rot_valid_i),
      .rot_tag_i(rot_tag_i),
      .rot_r0_i(rot_r0_i[0+:SPEC_DOT_LANES*EJ_A_W]),
      .peak_cor_x_o(spec_peak_cor_x),
      .peak_cor_y_o(spec_peak_cor_y),
      .peak_cor_tag_o(spec_peak_cor_tag),
      .peak_rot_tag_o(spec_peak_rot_tag),
      .peak_rot_shift_o(spec_peak_rot_shift),
      .peak_rot_a0_o(spec_peak_rot_a0),
      .peak_rot_b0_o(spec_peak_rot_b0),
      .peak_back_o(spec_item_back),
      .peak_used_o(spec_out_used),
      .peak_angle_o(spec_out_angle),
      .peak_mant_o(spec_out_mant),
      .peak_expo_o(spec_out_expo)
  );

  // pairing
  reg spec_pair_job_q;
  reg spec_pair_go_q;
  wire spec_pair_done;
  wire spec_pair_stopped;
  wire spec_pair_cor_valid;
  wire [EJ_ANG_W-1:0] spec_pair_cor_z;
  wire [EJ_COR_TAG_W-1:0] spec_pair_cor_tag;
  wire spec_pair_rot_valid;
  wire [EJ_ROT_OP_W-1:0] spec_pair_rot_op;
  wire [EJ_ROT_TAG_W-1:0] spec_pair_rot_tag;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_pair_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] spec_pair_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_pair_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_pair_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_pair_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] spec_pair_rot_b3;
  reg [EJ_CTX_W-1:0] spec_ctx_out;
  wire spec_fields;
  wire spec_issue_busy;

  assign spec_fields = spec_worked_q && (spec_code_q == EJ_CODE_OK);

  ej_spec_pair u_pair (
      .clk(clk),
      .rst_n(rst_n),
      .pair_hand_off_i(spec_hand_off),
      .pair_found_i(spec_esprit_q ? spec_esprit_found : spec_fields ? spec_found : {EJ_K_W{1'b0}}),
      .pair_ctx_i(spec_ctx_out),
      .pair_start_i(spec_pair_go_q),
      .pair_stop_i(jobq_abort_i || spec_perr_q),
      .pair_own_i(spec_own_q),
      .issue_busy_i(spec_issue_busy),
      .prep_snap_i(prep_snap_i),
      .prep_snap_valid_i(prep_snap_valid_i),
      .cor_valid_i(cor_valid_i),
      .cor_tag_i(cor_tag_i),
      .cor_x_i(cor_x_i),
      .cor_y_i(cor_y_i),
      .rot_valid_i(rot_valid_i),
      .rot_tag_i(rot_tag_i),
      .rot_acc0_i(rot_acc0_i),
      .rot_acc1_i(rot_acc1_i),
      .pair_ctx_o(spec_ctx_o),
      .pair_arm0_stop_o(spec_arm0_stop_o),
      .pair_next_o(spec_pair_next_o),
      .pair_snap_o(spec_pair_snap_o),
      .pair_cor_valid_o(spec_pair_cor_valid),
      .pair_cor_z_o(spec_pair_cor_z),
      .pair_cor_tag_o(spec_pair_cor_tag),
      .pair_rot_valid_o(spec_pair_rot_valid),
      .pair_rot_op_o(spec_pair_rot_op),
      .pair_rot_tag_o(spec_pair_rot_tag),
      .pair_rot_a0_o(spec_pair_rot_a0),
      .pair_rot_a1_o(spec_pair_rot_a1),
      .pair_rot_b0_o(spec_pair_rot_b0),
      .pair_rot_b1_o(spec_pair_rot_b1),
      .pair_rot_b2_o(spec_pair_rot_b2),
      .pair_rot_b3_o(spec_pair_rot_b3),
      .pair_done_o(spec_pair_done),
      .pair_stopped_o(spec_pair_stopped)
  );

  // shared lane and cordic requests
  wire spec_steer_issue;
  wire spec_recip_issue;
  wire spec_lane_peak;

  assign spec_steer_issue = (spec_state_q == SPEC_SCAN);
  assign spec_recip_issue = spec_item_issue &&
      ((spec_state_q == SPEC_RCP) || (spec_state_q == SPEC_PEAK));
  assign spec_lane_peak = spec_item_issue &&
      ((spec_state_q == SPEC_DLT) || (spec_state_q == SPEC_VTX));

  ej_spec_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .issue_own_i(spec_own_q),
      .issue_steer_i(spec_steer_issue),
      .issue_recip_i(spec_recip_issue),
      .issue_peak_i(spec_lane_peak),
      .scan_cor_z_i(spec_scan_cor_z),
      .scan_cor_tag_i(spec_scan_cor_tag),
      .scan_rot_valid_i(spec_scan_rot_valid),
      .scan_rot_tag_i(spec_scan_rot_tag),
      .scan_rot_a0_i(spec_scan_rot_a0),
      .scan_rot_a1_i(spec_scan_rot_a1),
      .scan_rot_b0_i(spec_scan_rot_b0),
      .scan_rot_b1_i(spec_scan_rot_b1),
      .scan_rot_b2_i(spec_scan_rot_b2),
      .scan_rot_b3_i(spec_scan_rot_b3),
      .peak_cor_x_i(spec_peak_cor_x),
      .peak_cor_y_i(spec_peak_cor_y),
      .peak_cor_tag_i(spec_peak_cor_tag),
      .peak_rot_tag_i(spec_peak_rot_tag),
      .peak_rot_shift_i(spec_peak_rot_shift),
      .peak_rot_a0_i(spec_peak_rot_a0),
      .peak_rot_b0_i(spec_peak_rot_b0),
      .pair_cor_valid_i(spec_pair_cor_valid),
      .pair_cor_z_i(spec_pair_cor_z),
      .pair_cor_tag_i(spec_pair_cor_tag),
      .pair_rot_valid_i(spec_pair_rot_valid),
      .pair_rot_op_i(spec_pair_rot_op),
      .pair_rot_tag_i(spec_pair_rot_tag),
      .pair_rot_a0_i(spec_pair_rot_a0),
      .pair_rot_a1_i(spec_pair_rot_a1),
      .pair_rot_b0_i(spec_pair_rot_b0),
      .pair_rot_b1_i(spec_pair_rot_b1),
      .pair_rot_b2_i(spec_pair_rot_b2),
      .pair_rot_b3_i(spec_pair_rot_b3),
      .cor_valid_i(cor_valid_i),
      .rot_valid_i(rot_valid_i),
      .issue_cor_valid_o(spec_cor_valid_o),
      .issue_cor_op_o(spec_cor_op_o),
      .issue_cor_tag_o(spec_cor_tag_o),
      .issue_cor_gain_o(spec_cor_gain_o),
      .issue_cor_x_o(spec_cor_x_o),
      .issue_cor_y_o(spec_cor_y_o),
      .issue_cor_z_o(spec_cor_z_o),
      .issue_rot_valid_o(spec_rot_valid_o),
      .issue_rot_op_o(spec_rot_op_o),
      .issue_rot_tag_o(spec_rot_tag_o),
      .issue_rot_shift_o(spec_rot_shift_o),
      .issue_rot_a0_o(spec_rot_a0_o),
      .issue_rot_a1_o(spec_rot_a1_o),
      .issue_rot_b0_o(spec_rot_b0_o),
      .issue_rot_b1_o(spec_rot_b1_o),
      .issue_rot_b2_o(spec_rot_b2_o),
      .issue_rot_b3_o(spec_rot_b3_o),
      .issue_busy_o(spec_issue_busy)
  );

  // control
  wire spec_phase_done;
  wire [EJ_CODE_W-1:0] spec_stop_code;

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
      spec_pair_job_q <= 1'b0;
      spec_pair_go_q <= 1'b0;
      spec_esprit_q <= 1'b0;
    end else begin
      spec_pair_go_q <= 1'b0;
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
            spec_pair_job_q <= spec_in_pair;
            spec_esprit_q <= spec_in_esprit;
            if (spec_in_code == EJ_CODE_OK) begin
              if (jobq_abort_i) begin
                spec_state_q <= SPEC_OUT;
              end else if ((spec_in_k == {EJ_K_W{1'b0}}) || spec_in_esprit) begin
                spec_pair_go_q <= spec_in_pair;
                spec_state_q   <= spec_in_pair ? SPEC_PAIR : SPEC_OUT;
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
            if (!spec_issue_busy) begin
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
            if (spec_pair_job_q && !jobq_abort_i && !spec_perr_q) begin
              spec_pair_go_q <= 1'b1;
              spec_state_q   <= SPEC_PAIR;
            end else begin
              spec_state_q <= SPEC_OUT;
            end
          end
        end
        SPEC_PAIR: begin
          if (spec_pair_done) begin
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
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_code_q <= EJ_CODE_OK;
      spec_half_q <= {SPEC_ELEM_W{1'b0}};
      spec_odd_q  <= 1'b0;
      spec_wrap_q <= 1'b0;
    end else begin
      if (spec_accept) begin
        spec_code_q <= spec_in_code;
        spec_half_q <= spec_in_m[SPEC_ELEM_W:1];
        spec_odd_q  <= spec_in_m[0];
        spec_wrap_q <= spec_in_wrap;
        if ((spec_in_code == EJ_CODE_OK) && jobq_abort_i) begin
          spec_code_q <= EJ_CODE_ABORTED;
        end
      end
      if ((spec_state_q == SPEC_DRAIN) && spec_abort_q && !spec_issue_busy) begin
        spec_code_q <= spec_stop_code;
      end

      // an abort that arrives after the last bin ends the job at the peaks
      if ((spec_state_q == SPEC_PEAK) && spec_phase_done && (jobq_abort_i || spec_perr_q)) begin
        spec_code_q <= spec_stop_code;
      end
      // the map search takes no stop after its last candidate starts, so an abort
      // still pending when the pairing ends is taken here
      if ((spec_state_q == SPEC_PAIR) && spec_pair_done && (spec_pair_stopped || jobq_abort_i)) begin
        spec_code_q <= spec_stop_code;
      end
    end
  end

  always @(posedge clk) begin
    if (spec_accept) begin
      spec_ctx_q <= mdl_ctx_i;
    end
    if (((spec_state_q != SPEC_OUT) && (spec_state_q != SPEC_IDLE)) || spec_accept) begin
      spec_sat_q <= rot_sat_count_i;
    end
  end

  // outgoing context, completed by the pairing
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
      end else if (spec_esprit_q && (spec_code_q == EJ_CODE_OK)) begin
        spec_ctx_out[EJ_X_PEAKM_LSB+slot*EJ_PEAK_W+:EJ_PEAK_W] = {EJ_PEAK_W{1'b0}};
        spec_ctx_out[EJ_X_PEAKE_LSB+slot*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W] = {EJ_PEAK_EXP_W{1'b0}};
      end else begin
        spec_ctx_out[EJ_X_ANGLE_LSB+slot*EJ_Q15_W+:EJ_Q15_W] = {EJ_Q15_W{1'b0}};
        spec_ctx_out[EJ_X_PEAKM_LSB+slot*EJ_PEAK_W+:EJ_PEAK_W] = {EJ_PEAK_W{1'b0}};
        spec_ctx_out[EJ_X_PEAKE_LSB+slot*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W] = {EJ_PEAK_EXP_W{1'b0}};
      end
    end
  end

  assign spec_ctx_ready_o = (spec_state_q == SPEC_IDLE);
  assign spec_ctx_valid_o = (spec_state_q == SPEC_OUT);

  // arm 0 of a 2-D job that ends well, which ej_res holds for arm 1. The
  // pairing changes none of these fields.
  assign spec_ctx_hold_o = (spec_code_q == EJ_CODE_OK) &&
      (spec_ctx_q[EJ_X_ALT_M_LSB+:EJ_M_W] != {EJ_M_W{1'b0}}) && !spec_ctx_q[EJ_X_ARM_LSB] &&
      !spec_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL];
  assign spec_own_o = spec_own_q;

  assign spec_rot_vsat_o = 1'b0;
  assign spec_ms_v_rd_col_o = spec_ms_v_rd_en_o;

endmodule
