module ej_prep_miter (
    clk,
    rst_n,
    jobq_ctx_valid_i,
    jobq_ctx_i,
    cov_ctx_ready_i,
    jobq_abort_i,
    own_i,
    cov_snap_next_i,
    dma_snap_rd_data_i,
    reg_chmap_i,
    reg_cal_rd_data_i,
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
  input wire jobq_ctx_valid_i;
  input wire [EJ_CTX_W-1:0] jobq_ctx_i;
  input wire cov_ctx_ready_i;
  input wire jobq_abort_i;
  input wire [EJ_OWN_W-1:0] own_i;
  input wire cov_snap_next_i;
  input wire [EJ_AXI_DATA_W-1:0] dma_snap_rd_data_i;
  input wire [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap_i;
  input wire [2*EJ_CAL_W-1:0] reg_cal_rd_data_i;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;

  wire gold_prep_ctx_ready_o;
  wire mutant_prep_ctx_ready_o;
  wire gold_prep_ctx_valid_o;
  wire mutant_prep_ctx_valid_o;
  wire [EJ_CTX_W-1:0] gold_prep_ctx_o;
  wire [EJ_CTX_W-1:0] mutant_prep_ctx_o;
  wire gold_prep_own_o;
  wire mutant_prep_own_o;
  wire gold_prep_snap_rd_en_o;
  wire mutant_prep_snap_rd_en_o;
  wire [EJ_SNAP_BUF_ADDR_W-1:0] gold_prep_snap_rd_addr_o;
  wire [EJ_SNAP_BUF_ADDR_W-1:0] mutant_prep_snap_rd_addr_o;
  wire gold_prep_snap_valid_o;
  wire mutant_prep_snap_valid_o;
  wire gold_prep_buf_release_o;
  wire mutant_prep_buf_release_o;
  wire gold_prep_buf_release_id_o;
  wire mutant_prep_buf_release_id_o;
  wire gold_prep_cal_rd_en_o;
  wire mutant_prep_cal_rd_en_o;
  wire [EJ_CALSET_W+EJ_CH_W-1:0] gold_prep_cal_rd_addr_o;
  wire [EJ_CALSET_W+EJ_CH_W-1:0] mutant_prep_cal_rd_addr_o;
  wire gold_prep_sat_clear_o;
  wire mutant_prep_sat_clear_o;
  wire [EJ_CH_MAX*EJ_CPLX_W-1:0] gold_prep_snap_o;
  wire [EJ_CH_MAX*EJ_CPLX_W-1:0] mutant_prep_snap_o;
  wire gold_prep_rot_valid_o;
  wire mutant_prep_rot_valid_o;
  wire [EJ_ROT_OP_W-1:0] gold_prep_rot_op_o;
  wire [EJ_ROT_OP_W-1:0] mutant_prep_rot_op_o;
  wire [EJ_ROT_TAG_W-1:0] gold_prep_rot_tag_o;
  wire [EJ_ROT_TAG_W-1:0] mutant_prep_rot_tag_o;
  wire [EJ_ROT_SHIFT_W-1:0] gold_prep_rot_shift_o;
  wire [EJ_ROT_SHIFT_W-1:0] mutant_prep_rot_shift_o;
  wire gold_prep_rot_vsat_o;
  wire mutant_prep_rot_vsat_o;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] gold_prep_rot_a0_o;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] mutant_prep_rot_a0_o;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] gold_prep_rot_a1_o;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] mutant_prep_rot_a1_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] gold_prep_rot_b0_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mutant_prep_rot_b0_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] gold_prep_rot_b1_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mutant_prep_rot_b1_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] gold_prep_rot_b2_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mutant_prep_rot_b2_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] gold_prep_rot_b3_o;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] mutant_prep_rot_b3_o;

  ej_prep u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .jobq_ctx_valid_i(jobq_ctx_valid_i),
      .prep_ctx_ready_o(gold_prep_ctx_ready_o),
      .jobq_ctx_i(jobq_ctx_i),
      .prep_ctx_valid_o(gold_prep_ctx_valid_o),
      .cov_ctx_ready_i(cov_ctx_ready_i),
      .prep_ctx_o(gold_prep_ctx_o),
      .prep_own_o(gold_prep_own_o),
      .jobq_abort_i(jobq_abort_i),
      .own_i(own_i),
      .prep_snap_rd_en_o(gold_prep_snap_rd_en_o),
      .prep_snap_rd_addr_o(gold_prep_snap_rd_addr_o),
      .dma_snap_rd_data_i(dma_snap_rd_data_i),
      .prep_buf_release_o(gold_prep_buf_release_o),
      .prep_buf_release_id_o(gold_prep_buf_release_id_o),
      .reg_chmap_i(reg_chmap_i),
      .prep_cal_rd_en_o(gold_prep_cal_rd_en_o),
      .prep_cal_rd_addr_o(gold_prep_cal_rd_addr_o),
      .reg_cal_rd_data_i(reg_cal_rd_data_i),
      .prep_sat_clear_o(gold_prep_sat_clear_o),
      .prep_snap_o(gold_prep_snap_o),
      .prep_snap_valid_o(gold_prep_snap_valid_o),
      .cov_snap_next_i(cov_snap_next_i),
      .prep_rot_valid_o(gold_prep_rot_valid_o),
      .prep_rot_op_o(gold_prep_rot_op_o),
      .prep_rot_tag_o(gold_prep_rot_tag_o),
      .prep_rot_shift_o(gold_prep_rot_shift_o),
      .prep_rot_vsat_o(gold_prep_rot_vsat_o),
      .prep_rot_a0_o(gold_prep_rot_a0_o),
      .prep_rot_a1_o(gold_prep_rot_a1_o),
      .prep_rot_b0_o(gold_prep_rot_b0_o),
      .prep_rot_b1_o(gold_prep_rot_b1_o),
      .prep_rot_b2_o(gold_prep_rot_b2_o),
      .prep_rot_b3_o(gold_prep_rot_b3_o),
      .rot_valid_i(rot_valid_i),
      .rot_tag_i(rot_tag_i),
      .rot_r0_i(rot_r0_i),
      .rot_r1_i(rot_r1_i),
      .rot_acc0_i(rot_acc0_i),
      .rot_acc1_i(rot_acc1_i)
  );

  ej_prep_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .jobq_ctx_valid_i(jobq_ctx_valid_i),
      .prep_ctx_ready_o(mutant_prep_ctx_ready_o),
      .jobq_ctx_i(jobq_ctx_i),
      .prep_ctx_valid_o(mutant_prep_ctx_valid_o),
      .cov_ctx_ready_i(cov_ctx_ready_i),
      .prep_ctx_o(mutant_prep_ctx_o),
      .prep_own_o(mutant_prep_own_o),
      .jobq_abort_i(jobq_abort_i),
      .own_i(own_i),
      .prep_snap_rd_en_o(mutant_prep_snap_rd_en_o),
      .prep_snap_rd_addr_o(mutant_prep_snap_rd_addr_o),
      .dma_snap_rd_data_i(dma_snap_rd_data_i),
      .prep_buf_release_o(mutant_prep_buf_release_o),
      .prep_buf_release_id_o(mutant_prep_buf_release_id_o),
      .reg_chmap_i(reg_chmap_i),
      .prep_cal_rd_en_o(mutant_prep_cal_rd_en_o),
      .prep_cal_rd_addr_o(mutant_prep_cal_rd_addr_o),
      .reg_cal_rd_data_i(reg_cal_rd_data_i),
      .prep_sat_clear_o(mutant_prep_sat_clear_o),
      .prep_snap_o(mutant_prep_snap_o),
      .prep_snap_valid_o(mutant_prep_snap_valid_o),
      .cov_snap_next_i(cov_snap_next_i),
      .prep_rot_valid_o(mutant_prep_rot_valid_o),
      .prep_rot_op_o(mutant_prep_rot_op_o),
      .prep_rot_tag_o(mutant_prep_rot_tag_o),
      .prep_rot_shift_o(mutant_prep_rot_shift_o),
      .prep_rot_vsat_o(mutant_prep_rot_vsat_o),
      .prep_rot_a0_o(mutant_prep_rot_a0_o),
      .prep_rot_a1_o(mutant_prep_rot_a1_o),
      .prep_rot_b0_o(mutant_prep_rot_b0_o),
      .prep_rot_b1_o(mutant_prep_rot_b1_o),
      .prep_rot_b2_o(mutant_prep_rot_b2_o),
      .prep_rot_b3_o(mutant_prep_rot_b3_o),
      .rot_valid_i(rot_valid_i),
      .rot_tag_i(rot_tag_i),
      .rot_r0_i(rot_r0_i),
      .rot_r1_i(rot_r1_i),
      .rot_acc0_i(rot_acc0_i),
      .rot_acc1_i(rot_acc1_i)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);

    assert (gold_prep_ctx_ready_o == mutant_prep_ctx_ready_o);
    assert (gold_prep_ctx_valid_o == mutant_prep_ctx_valid_o);
    assert (gold_prep_ctx_o == mutant_prep_ctx_o);
    assert (gold_prep_own_o == mutant_prep_own_o);
    assert (gold_prep_snap_rd_en_o == mutant_prep_snap_rd_en_o);
    assert (gold_prep_snap_rd_addr_o == mutant_prep_snap_rd_addr_o);
    assert (gold_prep_buf_release_o == mutant_prep_buf_release_o);
    assert (gold_prep_buf_release_id_o == mutant_prep_buf_release_id_o);
    assert (gold_prep_cal_rd_en_o == mutant_prep_cal_rd_en_o);
    assert (gold_prep_cal_rd_addr_o == mutant_prep_cal_rd_addr_o);
    assert (gold_prep_sat_clear_o == mutant_prep_sat_clear_o);
    assert (gold_prep_snap_o == mutant_prep_snap_o);
    assert (gold_prep_snap_valid_o == mutant_prep_snap_valid_o);
    assert (gold_prep_rot_valid_o == mutant_prep_rot_valid_o);
    assert (gold_prep_rot_op_o == mutant_prep_rot_op_o);
    assert (gold_prep_rot_tag_o == mutant_prep_rot_tag_o);
    assert (gold_prep_rot_shift_o == mutant_prep_rot_shift_o);
    assert (gold_prep_rot_vsat_o == mutant_prep_rot_vsat_o);
    assert (gold_prep_rot_a0_o == mutant_prep_rot_a0_o);
    assert (gold_prep_rot_a1_o == mutant_prep_rot_a1_o);
    assert (gold_prep_rot_b0_o == mutant_prep_rot_b0_o);
    assert (gold_prep_rot_b1_o == mutant_prep_rot_b1_o);
    assert (gold_prep_rot_b2_o == mutant_prep_rot_b2_o);
    assert (gold_prep_rot_b3_o == mutant_prep_rot_b3_o);
  end

  // both copies hold the same state, which makes the proof one induction step
  always @* begin
    assert (u_gold.prep_ctx_q == u_mutant.prep_ctx_q);
    assert (u_gold.prep_state_q == u_mutant.prep_state_q);
    assert (u_gold.prep_release_q == u_mutant.prep_release_q);
    assert (u_gold.prep_sat_clear_q == u_mutant.prep_sat_clear_q);
    assert (u_gold.prep_live_q == u_mutant.prep_live_q);
    assert (u_gold.prep_norm_rd_q == u_mutant.prep_norm_rd_q);
    assert (u_gold.prep_chan_q == u_mutant.prep_chan_q);
    assert (u_gold.prep_cal_snap_q == u_mutant.prep_cal_snap_q);
    assert (u_gold.prep_rd_en_q == u_mutant.prep_rd_en_q);
    assert (u_gold.prep_rd_valid_s2 == u_mutant.prep_rd_valid_s2);
    assert (u_gold.prep_snap_addr_q == u_mutant.prep_snap_addr_q);
    assert (u_gold.prep_cal_addr_q == u_mutant.prep_cal_addr_q);
    assert (u_gold.prep_rd_sel_s1 == u_mutant.prep_rd_sel_s1);
    assert (u_gold.prep_rd_lane_s1 == u_mutant.prep_rd_lane_s1);
    assert (u_gold.prep_rd_live_s1 == u_mutant.prep_rd_live_s1);
    assert (u_gold.prep_rd_word_s1 == u_mutant.prep_rd_word_s1);
    assert (u_gold.prep_rd_last_s1 == u_mutant.prep_rd_last_s1);
    assert (u_gold.prep_rd_sel_s2 == u_mutant.prep_rd_sel_s2);
    assert (u_gold.prep_rd_lane_s2 == u_mutant.prep_rd_lane_s2);
    assert (u_gold.prep_rd_live_s2 == u_mutant.prep_rd_live_s2);
    assert (u_gold.prep_rd_word_s2 == u_mutant.prep_rd_word_s2);
    assert (u_gold.prep_rd_last_s2 == u_mutant.prep_rd_last_s2);
    assert (u_gold.prep_req_valid_q == u_mutant.prep_req_valid_q);
    assert (u_gold.prep_req_a0_q == u_mutant.prep_req_a0_q);
    assert (u_gold.prep_req_a1_q == u_mutant.prep_req_a1_q);
    assert (u_gold.prep_req_b0_q == u_mutant.prep_req_b0_q);
    assert (u_gold.prep_req_b1_q == u_mutant.prep_req_b1_q);
    assert (u_gold.prep_req_word_q == u_mutant.prep_req_word_q);
    assert (u_gold.prep_umax_q == u_mutant.prep_umax_q);
    assert (u_gold.prep_scale_q == u_mutant.prep_scale_q);
    assert (u_gold.prep_nbits_q == u_mutant.prep_nbits_q);
    assert (u_gold.prep_bias_q == u_mutant.prep_bias_q);
    assert (u_gold.prep_bias_neg_q == u_mutant.prep_bias_neg_q);
    assert (u_gold.prep_norm_cnt_q == u_mutant.prep_norm_cnt_q);
    assert (u_gold.prep_norm_snap_q == u_mutant.prep_norm_snap_q);
    assert (u_gold.prep_norm_v1_q == u_mutant.prep_norm_v1_q);
    assert (u_gold.prep_norm_last_v1_q == u_mutant.prep_norm_last_v1_q);
    assert (u_gold.prep_norm_word_v1_q == u_mutant.prep_norm_word_v1_q);
    assert (u_gold.prep_norm_v2_q == u_mutant.prep_norm_v2_q);
    assert (u_gold.prep_norm_last_v2_q == u_mutant.prep_norm_last_v2_q);
    assert (u_gold.prep_norm_word_v2_q == u_mutant.prep_norm_word_v2_q);
    assert (u_gold.prep_norm_sum_v2_q == u_mutant.prep_norm_sum_v2_q);
    assert (u_gold.prep_snap_valid_q == u_mutant.prep_snap_valid_q);
    assert (u_gold.prep_snap_q == u_mutant.prep_snap_q);
    assert (u_gold.u_zram.g_flop.rd_data_q == u_mutant.u_zram.g_flop.rd_data_q);
    for (int word = 0; word < u_gold.ZWORDS; word++)
      assert (u_gold.u_zram.g_flop.mem[word] == u_mutant.u_zram.g_flop.mem[word]);
  end

endmodule
