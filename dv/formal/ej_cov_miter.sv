module ej_cov_miter (
    clk,
    rst_n,
    prep_ctx_valid_i,
    prep_ctx_i,
    jac_ctx_ready_i,
    jobq_abort_i,
    prep_snap_i,
    prep_snap_valid_i,
    reg_load_i,
    reg_inject_i,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire prep_ctx_valid_i;
  input wire [EJ_CTX_W-1:0] prep_ctx_i;
  input wire jac_ctx_ready_i;
  input wire jobq_abort_i;
  input wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_i;
  input wire prep_snap_valid_i;
  input wire [EJ_INJ_W-1:0] reg_inject_i;
  input wire [EJ_LOAD_W-1:0] reg_load_i;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;

  wire gold_cov_ctx_ready_o;
  wire mutant_cov_ctx_ready_o;
  wire gold_cov_ctx_valid_o;
  wire mutant_cov_ctx_valid_o;
  wire [EJ_CTX_W-1:0] gold_cov_ctx_o;
  wire [EJ_CTX_W-1:0] mutant_cov_ctx_o;
  wire gold_cov_own_o;
  wire mutant_cov_own_o;
  wire gold_cov_snap_next_o;
  wire mutant_cov_snap_next_o;
  wire gold_cov_ms_a_wr_inject_o;
  wire mutant_cov_ms_a_wr_inject_o;
  wire gold_cov_ms_v_wr_inject_o;
  wire mutant_cov_ms_v_wr_inject_o;
  wire gold_cov_inject_done_o;
  wire mutant_cov_inject_done_o;
  wire gold_cov_rot_valid_o;
  wire mutant_cov_rot_valid_o;
  wire [EJ_ROT_OP_W-1:0] gold_cov_rot_op_o;
  wire [EJ_ROT_OP_W-1:0] mutant_cov_rot_op_o;
  wire [EJ_ROT_TAG_W-1:0] gold_cov_rot_tag_o;
  wire [EJ_ROT_TAG_W-1:0] mutant_cov_rot_tag_o;
  wire [EJ_ROT_SHIFT_W-1:0] gold_cov_rot_shift_o;
  wire [EJ_ROT_SHIFT_W-1:0] mutant_cov_rot_shift_o;
  wire gold_cov_rot_vsat_o;
  wire mutant_cov_rot_vsat_o;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] gold_cov_rot_a0_o;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] mutant_cov_rot_a0_o;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] gold_cov_rot_a1_o;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] mutant_cov_rot_a1_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] gold_cov_rot_b0_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mutant_cov_rot_b0_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] gold_cov_rot_b1_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mutant_cov_rot_b1_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] gold_cov_rot_b2_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mutant_cov_rot_b2_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] gold_cov_rot_b3_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mutant_cov_rot_b3_o;
  wire gold_cov_ms_a_wr_en_o;
  wire mutant_cov_ms_a_wr_en_o;
  wire gold_cov_ms_a_wr_col_o;
  wire mutant_cov_ms_a_wr_col_o;
  wire [EJ_IDX_W-1:0] gold_cov_ms_a_wr_line_o;
  wire [EJ_IDX_W-1:0] mutant_cov_ms_a_wr_line_o;
  wire gold_cov_ms_a_wr_half_o;
  wire mutant_cov_ms_a_wr_half_o;
  wire [EJ_BANKS-1:0] gold_cov_ms_a_wr_mask_o;
  wire [EJ_BANKS-1:0] mutant_cov_ms_a_wr_mask_o;
  wire [EJ_BANKS*EJ_A_W-1:0] gold_cov_ms_a_wr_data_o;
  wire [EJ_BANKS*EJ_A_W-1:0] mutant_cov_ms_a_wr_data_o;
  wire gold_cov_ms_v_wr_en_o;
  wire mutant_cov_ms_v_wr_en_o;
  wire gold_cov_ms_v_wr_col_o;
  wire mutant_cov_ms_v_wr_col_o;
  wire [EJ_IDX_W-1:0] gold_cov_ms_v_wr_line_o;
  wire [EJ_IDX_W-1:0] mutant_cov_ms_v_wr_line_o;
  wire gold_cov_ms_v_wr_half_o;
  wire mutant_cov_ms_v_wr_half_o;
  wire [EJ_BANKS-1:0] gold_cov_ms_v_wr_mask_o;
  wire [EJ_BANKS-1:0] mutant_cov_ms_v_wr_mask_o;
  wire [EJ_BANKS*EJ_V_W-1:0] gold_cov_ms_v_wr_data_o;
  wire [EJ_BANKS*EJ_V_W-1:0] mutant_cov_ms_v_wr_data_o;

  ej_cov u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .prep_ctx_valid_i(prep_ctx_valid_i),
      .cov_ctx_ready_o(gold_cov_ctx_ready_o),
      .prep_ctx_i(prep_ctx_i),
      .cov_ctx_valid_o(gold_cov_ctx_valid_o),
      .jac_ctx_ready_i(jac_ctx_ready_i),
      .cov_ctx_o(gold_cov_ctx_o),
      .cov_own_o(gold_cov_own_o),
      .jobq_abort_i(jobq_abort_i),
      .prep_snap_i(prep_snap_i),
      .prep_snap_valid_i(prep_snap_valid_i),
      .cov_snap_next_o(gold_cov_snap_next_o),
      .reg_load_i(reg_load_i),
      .reg_inject_i(reg_inject_i),
      .cov_ms_a_wr_inject_o(gold_cov_ms_a_wr_inject_o),
      .cov_ms_v_wr_inject_o(gold_cov_ms_v_wr_inject_o),
      .cov_inject_done_o(gold_cov_inject_done_o),
      .cov_rot_valid_o(gold_cov_rot_valid_o),
      .cov_rot_op_o(gold_cov_rot_op_o),
      .cov_rot_tag_o(gold_cov_rot_tag_o),
      .cov_rot_shift_o(gold_cov_rot_shift_o),
      .cov_rot_vsat_o(gold_cov_rot_vsat_o),
      .cov_rot_a0_o(gold_cov_rot_a0_o),
      .cov_rot_a1_o(gold_cov_rot_a1_o),
      .cov_rot_b0_o(gold_cov_rot_b0_o),
      .cov_rot_b1_o(gold_cov_rot_b1_o),
      .cov_rot_b2_o(gold_cov_rot_b2_o),
      .cov_rot_b3_o(gold_cov_rot_b3_o),
      .rot_valid_i(rot_valid_i),
      .rot_tag_i(rot_tag_i),
      .rot_r0_i(rot_r0_i),
      .rot_r1_i(rot_r1_i),
      .rot_acc0_i(rot_acc0_i),
      .rot_acc1_i(rot_acc1_i),
      .cov_ms_a_wr_en_o(gold_cov_ms_a_wr_en_o),
      .cov_ms_a_wr_col_o(gold_cov_ms_a_wr_col_o),
      .cov_ms_a_wr_line_o(gold_cov_ms_a_wr_line_o),
      .cov_ms_a_wr_half_o(gold_cov_ms_a_wr_half_o),
      .cov_ms_a_wr_mask_o(gold_cov_ms_a_wr_mask_o),
      .cov_ms_a_wr_data_o(gold_cov_ms_a_wr_data_o),
      .cov_ms_v_wr_en_o(gold_cov_ms_v_wr_en_o),
      .cov_ms_v_wr_col_o(gold_cov_ms_v_wr_col_o),
      .cov_ms_v_wr_line_o(gold_cov_ms_v_wr_line_o),
      .cov_ms_v_wr_half_o(gold_cov_ms_v_wr_half_o),
      .cov_ms_v_wr_mask_o(gold_cov_ms_v_wr_mask_o),
      .cov_ms_v_wr_data_o(gold_cov_ms_v_wr_data_o)
  );

  ej_cov_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .prep_ctx_valid_i(prep_ctx_valid_i),
      .cov_ctx_ready_o(mutant_cov_ctx_ready_o),
      .prep_ctx_i(prep_ctx_i),
      .cov_ctx_valid_o(mutant_cov_ctx_valid_o),
      .jac_ctx_ready_i(jac_ctx_ready_i),
      .cov_ctx_o(mutant_cov_ctx_o),
      .cov_own_o(mutant_cov_own_o),
      .jobq_abort_i(jobq_abort_i),
      .prep_snap_i(prep_snap_i),
      .prep_snap_valid_i(prep_snap_valid_i),
      .cov_snap_next_o(mutant_cov_snap_next_o),
      .reg_load_i(reg_load_i),
      .reg_inject_i(reg_inject_i),
      .cov_ms_a_wr_inject_o(mutant_cov_ms_a_wr_inject_o),
      .cov_ms_v_wr_inject_o(mutant_cov_ms_v_wr_inject_o),
      .cov_inject_done_o(mutant_cov_inject_done_o),
      .cov_rot_valid_o(mutant_cov_rot_valid_o),
      .cov_rot_op_o(mutant_cov_rot_op_o),
      .cov_rot_tag_o(mutant_cov_rot_tag_o),
      .cov_rot_shift_o(mutant_cov_rot_shift_o),
      .cov_rot_vsat_o(mutant_cov_rot_vsat_o),
      .cov_rot_a0_o(mutant_cov_rot_a0_o),
      .cov_rot_a1_o(mutant_cov_rot_a1_o),
      .cov_rot_b0_o(mutant_cov_rot_b0_o),
      .cov_rot_b1_o(mutant_cov_rot_b1_o),
      .cov_rot_b2_o(mutant_cov_rot_b2_o),
      .cov_rot_b3_o(mutant_cov_rot_b3_o),
      .rot_valid_i(rot_valid_i),
      .rot_tag_i(rot_tag_i),
      .rot_r0_i(rot_r0_i),
      .rot_r1_i(rot_r1_i),
      .rot_acc0_i(rot_acc0_i),
      .rot_acc1_i(rot_acc1_i),
      .cov_ms_a_wr_en_o(mutant_cov_ms_a_wr_en_o),
      .cov_ms_a_wr_col_o(mutant_cov_ms_a_wr_col_o),
      .cov_ms_a_wr_line_o(mutant_cov_ms_a_wr_line_o),
      .cov_ms_a_wr_half_o(mutant_cov_ms_a_wr_half_o),
      .cov_ms_a_wr_mask_o(mutant_cov_ms_a_wr_mask_o),
      .cov_ms_a_wr_data_o(mutant_cov_ms_a_wr_data_o),
      .cov_ms_v_wr_en_o(mutant_cov_ms_v_wr_en_o),
      .cov_ms_v_wr_col_o(mutant_cov_ms_v_wr_col_o),
      .cov_ms_v_wr_line_o(mutant_cov_ms_v_wr_line_o),
      .cov_ms_v_wr_half_o(mutant_cov_ms_v_wr_half_o),
      .cov_ms_v_wr_mask_o(mutant_cov_ms_v_wr_mask_o),
      .cov_ms_v_wr_data_o(mutant_cov_ms_v_wr_data_o)
  );

  // reset in the first cycle, free afterwards
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // registers without reset and the group buffer power up with any contents,
  // the same in both copies
  always @* begin
    if (!started) begin
      assume (!rst_n);
      assume (u_gold.cov_ctx_q == u_mutant.cov_ctx_q);
      assume (u_gold.cov_load_q == u_mutant.cov_load_q);
      assume (u_gold.u_ops.ops_cen_x_q1 == u_mutant.u_ops.ops_cen_x_q1);
      assume (u_gold.u_ops.ops_cen_q2 == u_mutant.u_ops.ops_cen_q2);
      assume (u_gold.u_ops.ops_win_q2 == u_mutant.u_ops.ops_win_q2);
      assume (u_gold.u_ops.ops_a0_q == u_mutant.u_ops.ops_a0_q);
      assume (u_gold.u_ops.ops_a1_q == u_mutant.u_ops.ops_a1_q);
      assume (u_gold.u_ops.ops_b0_q == u_mutant.u_ops.ops_b0_q);
      assume (u_gold.u_ops.ops_b1_q == u_mutant.u_ops.ops_b1_q);
      assume (u_gold.u_ops.ops_b2_q == u_mutant.u_ops.ops_b2_q);
      assume (u_gold.u_ops.ops_b3_q == u_mutant.u_ops.ops_b3_q);
      assume (u_gold.u_group.u_group_buf.g_flop.rd_data_q ==
              u_mutant.u_group.u_group_buf.g_flop.rd_data_q);
      assume (u_gold.u_scale.scale_low_s1 == u_mutant.u_scale.scale_low_s1);
      assume (u_gold.u_scale.scale_high_s1 == u_mutant.u_scale.scale_high_s1);
      assume (u_gold.u_scale.scale_sum_s2 == u_mutant.u_scale.scale_sum_s2);
      assume (u_gold.u_scale.scale_trace_q == u_mutant.u_scale.scale_trace_q);
      assume (u_gold.u_scale.scale_delta_q == u_mutant.u_scale.scale_delta_q);
      assume (u_gold.u_scale.scale_loaded_q == u_mutant.u_scale.scale_loaded_q);
      assume (u_gold.u_scale.scale_sh_q == u_mutant.u_scale.scale_sh_q);
      assume (u_gold.u_scale.scale_wb_val_q == u_mutant.u_scale.scale_wb_val_q);
      assume (u_gold.u_scale.scale_wc_val_q == u_mutant.u_scale.scale_wc_val_q);
      assume (u_gold.u_scale.scale_wd_code_q == u_mutant.u_scale.scale_wd_code_q);
      assume (u_gold.u_scale.scale_even_code_q == u_mutant.u_scale.scale_even_code_q);
      assume (u_gold.u_scale.scale_a_trace_q == u_mutant.u_scale.scale_a_trace_q);
      assume (u_gold.u_scale.scale_wr_codes_q == u_mutant.u_scale.scale_wr_codes_q);
      for (int word = 0; word < u_gold.u_group.BUF_DEPTH; word++) begin
        assume (u_gold.u_group.u_group_buf.g_flop.mem[word] ==
                u_mutant.u_group.u_group_buf.g_flop.mem[word]);
      end
    end
  end

  // every output equal
  always @* begin
    assert (gold_cov_ctx_ready_o == mutant_cov_ctx_ready_o);
    assert (gold_cov_ctx_valid_o == mutant_cov_ctx_valid_o);
    assert (gold_cov_ctx_o == mutant_cov_ctx_o);
    assert (gold_cov_own_o == mutant_cov_own_o);
    assert (gold_cov_snap_next_o == mutant_cov_snap_next_o);
    assert (gold_cov_ms_a_wr_inject_o == mutant_cov_ms_a_wr_inject_o);
    assert (gold_cov_ms_v_wr_inject_o == mutant_cov_ms_v_wr_inject_o);
    assert (gold_cov_inject_done_o == mutant_cov_inject_done_o);
    assert (gold_cov_rot_valid_o == mutant_cov_rot_valid_o);
    assert (gold_cov_rot_op_o == mutant_cov_rot_op_o);
    assert (gold_cov_rot_tag_o == mutant_cov_rot_tag_o);
    assert (gold_cov_rot_shift_o == mutant_cov_rot_shift_o);
    assert (gold_cov_rot_vsat_o == mutant_cov_rot_vsat_o);
    assert (gold_cov_rot_a0_o == mutant_cov_rot_a0_o);
    assert (gold_cov_rot_a1_o == mutant_cov_rot_a1_o);
    assert (gold_cov_rot_b0_o == mutant_cov_rot_b0_o);
    assert (gold_cov_rot_b1_o == mutant_cov_rot_b1_o);
    assert (gold_cov_rot_b2_o == mutant_cov_rot_b2_o);
    assert (gold_cov_rot_b3_o == mutant_cov_rot_b3_o);
    assert (gold_cov_ms_a_wr_en_o == mutant_cov_ms_a_wr_en_o);
    assert (gold_cov_ms_a_wr_col_o == mutant_cov_ms_a_wr_col_o);
    assert (gold_cov_ms_a_wr_line_o == mutant_cov_ms_a_wr_line_o);
    assert (gold_cov_ms_a_wr_half_o == mutant_cov_ms_a_wr_half_o);
    assert (gold_cov_ms_a_wr_mask_o == mutant_cov_ms_a_wr_mask_o);
    assert (gold_cov_ms_a_wr_data_o == mutant_cov_ms_a_wr_data_o);
    assert (gold_cov_ms_v_wr_en_o == mutant_cov_ms_v_wr_en_o);
    assert (gold_cov_ms_v_wr_col_o == mutant_cov_ms_v_wr_col_o);
    assert (gold_cov_ms_v_wr_line_o == mutant_cov_ms_v_wr_line_o);
    assert (gold_cov_ms_v_wr_half_o == mutant_cov_ms_v_wr_half_o);
    assert (gold_cov_ms_v_wr_mask_o == mutant_cov_ms_v_wr_mask_o);
    assert (gold_cov_ms_v_wr_data_o == mutant_cov_ms_v_wr_data_o);
  end

  // every register is equal in both copies, which makes the proof one induction
  // step. The mutated flag may differ only while the request valid is low.
  always @* begin
    assert (u_gold.cov_req_first_q == u_mutant.cov_req_first_q || !u_gold.cov_req_valid_q);
    assert (u_gold.cov_state_q == u_mutant.cov_state_q);
    assert (u_gold.cov_start_q == u_mutant.cov_start_q);
    assert (u_gold.cov_abort_q == u_mutant.cov_abort_q);
    assert (u_gold.cov_live_q == u_mutant.cov_live_q);
    assert (u_gold.cov_next_lane_q == u_mutant.cov_next_lane_q);
    assert (u_gold.cov_next_ready_q == u_mutant.cov_next_ready_q);
    assert (u_gold.cov_issue_slot_q == u_mutant.cov_issue_slot_q);
    assert (u_gold.cov_seq_active_q == u_mutant.cov_seq_active_q);
    assert (u_gold.cov_seq_sub_q == u_mutant.cov_seq_sub_q);
    assert (u_gold.cov_issue_snap_q == u_mutant.cov_issue_snap_q);
    assert (u_gold.cov_snap_wait_q == u_mutant.cov_snap_wait_q);
    assert (u_gold.cov_snap_next_q == u_mutant.cov_snap_next_q);
    assert (u_gold.cov_valid_q1 == u_mutant.cov_valid_q1);
    assert (u_gold.cov_first_q1 == u_mutant.cov_first_q1);
    assert (u_gold.cov_last_q1 == u_mutant.cov_last_q1);
    assert (u_gold.cov_valid_q2 == u_mutant.cov_valid_q2);
    assert (u_gold.cov_first_q2 == u_mutant.cov_first_q2);
    assert (u_gold.cov_last_q2 == u_mutant.cov_last_q2);
    assert (u_gold.cov_req_valid_q == u_mutant.cov_req_valid_q);
    assert (u_gold.cov_req_last_q == u_mutant.cov_req_last_q);
    assert (u_gold.cov_req_end_q == u_mutant.cov_req_end_q);
    assert (u_gold.u_group.group_pend_last_q == u_mutant.u_group.group_pend_last_q);
    assert (u_gold.u_group.group_pend_end_q == u_mutant.u_group.group_pend_end_q);
    assert (u_gold.u_group.group_pre_word_q == u_mutant.u_group.group_pre_word_q);
    assert (u_gold.u_group.group_pre_snap_q == u_mutant.u_group.group_pre_snap_q);
    assert (u_gold.u_group.group_final_q == u_mutant.u_group.group_final_q);
    assert (u_gold.u_group.group_pop_word_q == u_mutant.u_group.group_pop_word_q);
    assert (u_gold.u_group.group_wr_read_q == u_mutant.u_group.group_wr_read_q);
    assert (u_gold.cov_flight_q == u_mutant.cov_flight_q);
    assert (u_gold.cov_inject_job_q == u_mutant.cov_inject_job_q);
    assert (u_gold.cov_inject_q == u_mutant.cov_inject_q);
    assert (u_gold.cov_inject_done_q == u_mutant.cov_inject_done_q);
    assert (u_gold.cov_write_slot_q == u_mutant.cov_write_slot_q);
    assert (u_gold.u_group.group_wr_active_q == u_mutant.u_group.group_wr_active_q);
    assert (u_gold.u_group.group_wr_idx_q == u_mutant.u_group.group_wr_idx_q);
    assert (u_gold.u_group.group_written_q == u_mutant.u_group.group_written_q);
    assert (u_gold.cov_v_active_q == u_mutant.cov_v_active_q);
    assert (u_gold.cov_v_done_q == u_mutant.cov_v_done_q);
    assert (u_gold.cov_v_row_q == u_mutant.cov_v_row_q);
    assert (u_gold.cov_v_half_q == u_mutant.cov_v_half_q);
    assert (u_gold.cov_v_wr_en_q == u_mutant.cov_v_wr_en_q);
    assert (u_gold.cov_ctx_q == u_mutant.cov_ctx_q);
    assert (u_gold.cov_load_q == u_mutant.cov_load_q);
    assert (u_gold.cov_next_desc_q == u_mutant.cov_next_desc_q);
    assert (u_gold.cov_seq_desc_q == u_mutant.cov_seq_desc_q);
    assert (u_gold.cov_seq_end_q == u_mutant.cov_seq_end_q);
    assert (u_gold.cov_seq_next_q == u_mutant.cov_seq_next_q);
    assert (u_gold.cov_end_q1 == u_mutant.cov_end_q1);
    assert (u_gold.cov_next_q1 == u_mutant.cov_next_q1);
    assert (u_gold.cov_end_q2 == u_mutant.cov_end_q2);
    assert (u_gold.u_group.group_cap_word_q == u_mutant.u_group.group_cap_word_q);
    assert (u_gold.u_group.group_cap_first_q == u_mutant.u_group.group_cap_first_q);
    assert (u_gold.u_group.group_cap_final_q == u_mutant.u_group.group_cap_final_q);
    assert (u_gold.u_group.group_wr_word_q == u_mutant.u_group.group_wr_word_q);
    assert (u_gold.cov_sub_q1 == u_mutant.cov_sub_q1);
    assert (u_gold.cov_desc_q1 == u_mutant.cov_desc_q1);
    assert (u_gold.u_ops.ops_cen_x_q1 == u_mutant.u_ops.ops_cen_x_q1);
    assert (u_gold.cov_desc_q2 == u_mutant.cov_desc_q2);
    assert (u_gold.u_ops.ops_cen_q2 == u_mutant.u_ops.ops_cen_q2);
    assert (u_gold.u_ops.ops_win_q2 == u_mutant.u_ops.ops_win_q2);
    assert (u_gold.u_ops.ops_a0_q == u_mutant.u_ops.ops_a0_q);
    assert (u_gold.u_ops.ops_a1_q == u_mutant.u_ops.ops_a1_q);
    assert (u_gold.u_ops.ops_b0_q == u_mutant.u_ops.ops_b0_q);
    assert (u_gold.u_ops.ops_b1_q == u_mutant.u_ops.ops_b1_q);
    assert (u_gold.u_ops.ops_b2_q == u_mutant.u_ops.ops_b2_q);
    assert (u_gold.u_ops.ops_b3_q == u_mutant.u_ops.ops_b3_q);
    assert (u_gold.cov_v_wr_line_q == u_mutant.cov_v_wr_line_q);
    assert (u_gold.cov_v_wr_half_q == u_mutant.cov_v_wr_half_q);
    assert (u_gold.u_group.u_group_buf.g_flop.rd_data_q ==
            u_mutant.u_group.u_group_buf.g_flop.rd_data_q);
    assert (u_gold.u_scale.scale_valid_s1 == u_mutant.u_scale.scale_valid_s1);
    assert (u_gold.u_scale.scale_last_s1 == u_mutant.u_scale.scale_last_s1);
    assert (u_gold.u_scale.scale_valid_s2 == u_mutant.u_scale.scale_valid_s2);
    assert (u_gold.u_scale.scale_last_s2 == u_mutant.u_scale.scale_last_s2);
    assert (u_gold.u_scale.scale_trace_done_q == u_mutant.u_scale.scale_trace_done_q);
    assert (u_gold.u_scale.scale_stage_q == u_mutant.u_scale.scale_stage_q);
    assert (u_gold.u_scale.scale_exp_valid_q == u_mutant.u_scale.scale_exp_valid_q);
    assert (u_gold.u_scale.scale_wb_valid_q == u_mutant.u_scale.scale_wb_valid_q);
    assert (u_gold.u_scale.scale_wc_valid_q == u_mutant.u_scale.scale_wc_valid_q);
    assert (u_gold.u_scale.scale_wd_valid_q == u_mutant.u_scale.scale_wd_valid_q);
    assert (u_gold.u_scale.scale_col_pending_q == u_mutant.u_scale.scale_col_pending_q);
    assert (u_gold.u_scale.scale_wr_en_q == u_mutant.u_scale.scale_wr_en_q);
    assert (u_gold.u_scale.scale_wr_col_q == u_mutant.u_scale.scale_wr_col_q);
    assert (u_gold.u_scale.scale_low_s1 == u_mutant.u_scale.scale_low_s1);
    assert (u_gold.u_scale.scale_high_s1 == u_mutant.u_scale.scale_high_s1);
    assert (u_gold.u_scale.scale_sum_s2 == u_mutant.u_scale.scale_sum_s2);
    assert (u_gold.u_scale.scale_trace_q == u_mutant.u_scale.scale_trace_q);
    assert (u_gold.u_scale.scale_delta_q == u_mutant.u_scale.scale_delta_q);
    assert (u_gold.u_scale.scale_loaded_q == u_mutant.u_scale.scale_loaded_q);
    assert (u_gold.u_scale.scale_sh_q == u_mutant.u_scale.scale_sh_q);
    assert (u_gold.u_scale.scale_zero_q == u_mutant.u_scale.scale_zero_q);
    assert (u_gold.u_scale.scale_wb_odd_q == u_mutant.u_scale.scale_wb_odd_q);
    assert (u_gold.u_scale.scale_wb_diag_q == u_mutant.u_scale.scale_wb_diag_q);
    assert (u_gold.u_scale.scale_wb_live_q == u_mutant.u_scale.scale_wb_live_q);
    assert (u_gold.u_scale.scale_wb_slot_q == u_mutant.u_scale.scale_wb_slot_q);
    assert (u_gold.u_scale.scale_wb_row_q == u_mutant.u_scale.scale_wb_row_q);
    assert (u_gold.u_scale.scale_wb_pair_q == u_mutant.u_scale.scale_wb_pair_q);
    assert (u_gold.u_scale.scale_wb_val_q == u_mutant.u_scale.scale_wb_val_q);
    assert (u_gold.u_scale.scale_wc_odd_q == u_mutant.u_scale.scale_wc_odd_q);
    assert (u_gold.u_scale.scale_wc_diag_q == u_mutant.u_scale.scale_wc_diag_q);
    assert (u_gold.u_scale.scale_wc_live_q == u_mutant.u_scale.scale_wc_live_q);
    assert (u_gold.u_scale.scale_wc_slot_q == u_mutant.u_scale.scale_wc_slot_q);
    assert (u_gold.u_scale.scale_wc_row_q == u_mutant.u_scale.scale_wc_row_q);
    assert (u_gold.u_scale.scale_wc_pair_q == u_mutant.u_scale.scale_wc_pair_q);
    assert (u_gold.u_scale.scale_wc_val_q == u_mutant.u_scale.scale_wc_val_q);
    assert (u_gold.u_scale.scale_wd_odd_q == u_mutant.u_scale.scale_wd_odd_q);
    assert (u_gold.u_scale.scale_wd_diag_q == u_mutant.u_scale.scale_wd_diag_q);
    assert (u_gold.u_scale.scale_wd_live_q == u_mutant.u_scale.scale_wd_live_q);
    assert (u_gold.u_scale.scale_wd_slot_q == u_mutant.u_scale.scale_wd_slot_q);
    assert (u_gold.u_scale.scale_wd_row_q == u_mutant.u_scale.scale_wd_row_q);
    assert (u_gold.u_scale.scale_wd_pair_q == u_mutant.u_scale.scale_wd_pair_q);
    assert (u_gold.u_scale.scale_wd_code_q == u_mutant.u_scale.scale_wd_code_q);
    assert (u_gold.u_scale.scale_even_code_q == u_mutant.u_scale.scale_even_code_q);
    assert (u_gold.u_scale.scale_even_live_q == u_mutant.u_scale.scale_even_live_q);
    assert (u_gold.u_scale.scale_a_trace_q == u_mutant.u_scale.scale_a_trace_q);
    assert (u_gold.u_scale.scale_wr_line_q == u_mutant.u_scale.scale_wr_line_q);
    assert (u_gold.u_scale.scale_wr_half_q == u_mutant.u_scale.scale_wr_half_q);
    assert (u_gold.u_scale.scale_wr_mask_q == u_mutant.u_scale.scale_wr_mask_q);
    assert (u_gold.u_scale.scale_wr_codes_q == u_mutant.u_scale.scale_wr_codes_q);
    for (int word = 0; word < u_gold.u_group.BUF_DEPTH; word++) begin
      assert (u_gold.u_group.u_group_buf.g_flop.mem[word] ==
              u_mutant.u_group.u_group_buf.g_flop.mem[word]);
    end
  end

endmodule
