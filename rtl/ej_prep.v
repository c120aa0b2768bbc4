module ej_prep (
    clk,
    rst_n,
    jobq_ctx_valid_i,
    prep_ctx_ready_o,
    jobq_ctx_i,
    prep_ctx_valid_o,
    cov_ctx_ready_i,
    prep_ctx_o,
    prep_own_o,
    jobq_abort_i,
    own_i,
    prep_snap_rd_en_o,
    prep_snap_rd_addr_o,
    dma_snap_rd_data_i,
    prep_buf_release_o,
    prep_buf_release_id_o,
    reg_chmap_i,
    prep_cal_rd_en_o,
    prep_cal_rd_addr_o,
    reg_cal_rd_data_i,
    prep_sat_clear_o,
    prep_snap_o,
    prep_snap_valid_o,
    cov_snap_next_i,
    spec_arm0_stop_i,
    spec_pair_next_i,
    spec_pair_snap_i,
    prep_rot_valid_o,
    prep_rot_op_o,
    prep_rot_tag_o,
    prep_rot_shift_o,
    prep_rot_vsat_o,
    prep_rot_a0_o,
    prep_rot_a1_o,
    prep_rot_b0_o,
    prep_rot_b1_o,
    prep_rot_b2_o,
    prep_rot_b3_o,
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
  output wire prep_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] jobq_ctx_i;
  output wire prep_ctx_valid_o;
  input wire cov_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] prep_ctx_o;
  output wire prep_own_o;
  input wire jobq_abort_i;
  input wire [EJ_OWN_W-1:0] own_i;
  output wire prep_snap_rd_en_o;
  output wire [EJ_SNAP_BUF_ADDR_W-1:0] prep_snap_rd_addr_o;
  input wire [EJ_AXI_DATA_W-1:0] dma_snap_rd_data_i;
  output wire prep_buf_release_o;
  output wire prep_buf_release_id_o;
  input wire [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap_i;
  output wire prep_cal_rd_en_o;
  output wire [EJ_CALSET_W+EJ_CH_W-1:0] prep_cal_rd_addr_o;
  input wire [2*EJ_CAL_W-1:0] reg_cal_rd_data_i;
  output wire prep_sat_clear_o;
  output wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_o;
  output wire prep_snap_valid_o;
  input wire cov_snap_next_i;
  input wire spec_arm0_stop_i;
  input wire spec_pair_next_i;
  input wire [EJ_SNAP_IDX_W-1:0] spec_pair_snap_i;
  output wire prep_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] prep_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] prep_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] prep_rot_shift_o;
  output wire prep_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_CAL = 3'd1;
  localparam [ST_W-1:0] ST_CAL_WAIT = 3'd2;
  localparam [ST_W-1:0] ST_SCALE = 3'd3;
  localparam [ST_W-1:0] ST_NORM = 3'd4;
  localparam [ST_W-1:0] ST_ARM = 3'd5;
  localparam [ST_W-1:0] ST_OUT = 3'd6;
  localparam [ST_W-1:0] ST_PAIR = 3'd7;

  // calibrated part: 24-bit, at most 2^22 in magnitude
  localparam Z_W = EJ_LANE_A_W;
  localparam Z_MAG_W = 23;
  localparam ZWORD_W = EJ_LANES * 2 * Z_W;
  localparam WORD_W = EJ_SNAP_WORD_W;
  localparam WORD_CNT_W = WORD_W + 1;
  localparam ZADDR_W = EJ_SNAP_IDX_W + WORD_W;
  localparam CHAN_CNT_W = EJ_L_W;
  localparam NBITS_W = 5;
  localparam SHIFT_W = 6;
  localparam [EJ_ROT_SHIFT_W-1:0] CAL_SHIFT = 6'd9;
  localparam signed [SHIFT_W-1:0] NORM_TARGET = 6'sd15;
  localparam signed [EJ_EXP_W-1:0] EXP_BIAS = 8'sd12;

  integer i;

  reg [ST_W-1:0] prep_state_q;
  reg [EJ_CTX_W-1:0] prep_ctx_q;
  reg prep_release_q;
  reg prep_sat_clear_q;
  reg prep_live_q;

  wire prep_accept = jobq_ctx_valid_i & prep_ctx_ready_o;
  wire prep_handoff = prep_ctx_valid_o & cov_ctx_ready_i;
  wire prep_in_ok = jobq_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK;

  wire [EJ_L_W-1:0] prep_l = prep_ctx_q[EJ_X_L_LSB+:EJ_L_W];
  wire [EJ_L_W-1:0] prep_alt_l = prep_ctx_q[EJ_X_ALT_L_LSB+:EJ_L_W];
  wire prep_two_d = prep_ctx_q[EJ_X_ALT_M_LSB+:EJ_M_W] != {EJ_M_W{1'b0}};
  wire prep_arm = prep_ctx_q[EJ_X_ARM_LSB];
  wire prep_ok = prep_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK;
  wire [EJ_CALSET_W-1:0] prep_calset = prep_ctx_q[EJ_X_CALSET_LSB+:EJ_CALSET_W];
  wire [EJ_SNAP_IDX_W-1:0] prep_nx = prep_ctx_q[EJ_X_NX_LSB+:EJ_SNAP_IDX_W];
  wire prep_buf = prep_ctx_q[EJ_X_BUF_LSB];

  // arm lengths whichever arm the context carries, and the channels of the snapshot
  wire [EJ_L_W-1:0] prep_x_l = prep_arm ? prep_alt_l : prep_l;
  wire [EJ_L_W-1:0] prep_y_l = prep_arm ? prep_l : prep_alt_l;
  wire [EJ_L_W-1:0] prep_chans = prep_two_d ? prep_l + prep_alt_l - 1'b1 : prep_l;
  wire [WORD_CNT_W-1:0] prep_words = prep_chans[EJ_L_W-1:2] +
      {{(WORD_CNT_W - 1) {1'b0}}, |prep_chans[1:0]};
  wire [WORD_W-1:0] prep_word_last = prep_words[WORD_W-1:0] - 1'b1;

  // calibration pass: one virtual channel read per cycle, snapshot after snapshot
  reg [CHAN_CNT_W-1:0] prep_chan_q;
  reg [EJ_SNAP_IDX_W-1:0] prep_cal_snap_q;
  reg prep_rd_en_q;
  reg [EJ_SNAP_BUF_ADDR_W-1:0] prep_snap_addr_q;
  reg [EJ_CALSET_W+EJ_CH_W-1:0] prep_cal_addr_q;
  reg [1:0] prep_rd_sel_s1;
  reg [1:0] prep_rd_lane_s1;
  reg prep_rd_live_s1;
  reg [ZADDR_W-1:0] prep_rd_word_s1;
  reg prep_rd_valid_s2;
  reg [1:0] prep_rd_sel_s2;
  reg [1:0] prep_rd_lane_s2;
  reg prep_rd_live_s2;
  reg [ZADDR_W-1:0] prep_rd_word_s2;
  reg prep_rd_last_s1;
  reg prep_rd_last_s2;

  wire [CHAN_CNT_W-1:0] prep_chan_end = {prep_words, 2'b00};
  wire prep_chan_last = prep_chan_q == prep_chan_end - 1'b1;
  wire prep_chan_live = prep_chan_q < prep_chans;
  wire prep_cal_last = prep_chan_last && prep_cal_snap_q == prep_nx;
  reg [EJ_CH_W-1:0] prep_map_entry;

  // lane request
  reg prep_req_valid_q;
  reg [ZADDR_W-1:0] prep_req_word_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] prep_req_a0_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] prep_req_a1_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] prep_req_b0_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] prep_req_b1_q;

  // block exponents of the x arm, the y arm and the job
  reg [Z_MAG_W-1:0] prep_umax_x_q;
  reg [Z_MAG_W-1:0] prep_umax_y_q;
  reg [NBITS_W-1:0] prep_nbits_q;
  reg [NBITS_W-1:0] prep_nbits_y_q;
  reg [NBITS_W-1:0] prep_nbits_job_q;

  // window fills
  reg [EJ_SNAP_IDX_W-1:0] prep_norm_snap_q;
  wire prep_fill_busy;
  wire prep_fill_done;
  wire prep_snap_valid;

  wire prep_res = rot_valid_i & prep_own_o;
  wire [ZADDR_W-1:0] prep_res_word = rot_tag_i[ZADDR_W-1:0];
  wire prep_res_end = prep_res && prep_res_word == {prep_nx, prep_word_last};

  reg [Z_MAG_W-1:0] prep_res_umax_x;
  reg [Z_MAG_W-1:0] prep_res_umax_y;
  reg [Z_MAG_W-1:0] prep_res_part;
  reg [ZWORD_W-1:0] prep_res_zword;
  reg prep_res_in_x;

  wire [NBITS_W-1:0] prep_nbits_x = lead_bits(prep_umax_x_q);

  function [Z_MAG_W-1:0] redundant_sign;
    input [Z_W-1:0] part;
    begin
      redundant_sign = part[Z_MAG_W-1:0] ^ {Z_MAG_W{part[Z_W-1]}};
    end
  endfunction

  // leading one of a sign-folded maximum
  function [NBITS_W-1:0] lead_bits;
    input [Z_MAG_W-1:0] umax;
    integer bit_index;
    begin
      lead_bits = {NBITS_W{1'b0}};
      for (bit_index = 0; bit_index < Z_MAG_W; bit_index = bit_index + 1) begin
        if (umax[bit_index]) begin
          lead_bits = bit_index[NBITS_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function [EJ_EXP_W-1:0] block_exp;
    input [NBITS_W-1:0] nbits;
    reg signed [SHIFT_W-1:0] scale;
    begin
      scale = $signed({1'b0, nbits}) - NORM_TARGET;
      block_exp = {scale[SHIFT_W-1], scale, 1'b0} + EXP_BIAS;
    end
  endfunction

  // lane results of one word; the corner counts for both arms
  always @* begin
    prep_res_umax_x = {Z_MAG_W{1'b0}};
    prep_res_umax_y = {Z_MAG_W{1'b0}};
    prep_res_zword  = {ZWORD_W{1'b0}};
    for (i = 0; i < EJ_LANES; i = i + 1) begin
      prep_res_part = redundant_sign(rot_r0_i[i*EJ_A_W+:Z_W]) |
          redundant_sign(rot_r1_i[i*EJ_A_W+:Z_W]);
      prep_res_in_x = {1'b0, prep_res_word[WORD_W-1:0], i[1:0]} < prep_l;
      if (prep_res_in_x) begin
        prep_res_umax_x = prep_res_umax_x | prep_res_part;
      end
      if (!prep_res_in_x || {prep_res_word[WORD_W-1:0], i[1:0]} == {EJ_CH_W{1'b0}}) begin
        prep_res_umax_y = prep_res_umax_y | prep_res_part;
      end
      prep_res_zword[i*2*Z_W+:2*Z_W] = {rot_r1_i[i*EJ_A_W+:Z_W], rot_r0_i[i*EJ_A_W+:Z_W]};
    end
  end

  // channel map lookup
  always @* begin
    prep_map_entry = {EJ_CH_W{1'b0}};
    for (i = 0; i < EJ_CH_MAX; i = i + 1) begin
      if (prep_chan_q[EJ_CH_W-1:0] == i[EJ_CH_W-1:0]) begin
        prep_map_entry = reg_chmap_i[i*EJ_CH_W+:EJ_CH_W];
      end
    end
  end

  // arm 1 goes once arm 0 has left the chain, unless spec ended the job with it
  wire prep_arm_go = prep_state_q == ST_ARM && own_i == {EJ_OWN_W{1'b0}} && !prep_fill_busy;
  wire prep_arm1_start = prep_arm_go && !spec_arm0_stop_i;

  // context, read only while the job is held
  always @(posedge clk) begin
    if (prep_accept) begin
      prep_ctx_q <= jobq_ctx_i;
      prep_ctx_q[EJ_X_ARM_LSB] <= 1'b0;
      if (prep_in_ok && jobq_abort_i) begin
        prep_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_ABORTED;
      end
    end else if (prep_state_q == ST_SCALE && jobq_abort_i) begin
      prep_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_ABORTED;
    end else if (prep_state_q == ST_NORM) begin
      prep_ctx_q[EJ_X_EXP_LSB+:EJ_EXP_W] <= block_exp(prep_nbits_q);
      if (prep_two_d) begin
        prep_ctx_q[EJ_X_JOB_EXP_LSB+:EJ_EXP_W] <= block_exp(prep_nbits_job_q);
      end
    end else if (prep_arm1_start) begin
      prep_ctx_q[EJ_X_ARM_LSB] <= 1'b1;
      prep_ctx_q[EJ_X_L_LSB+:EJ_L_W] <= prep_alt_l;
      prep_ctx_q[EJ_X_ALT_L_LSB+:EJ_L_W] <= prep_l;
      prep_ctx_q[EJ_X_M_LSB+:EJ_M_W] <= prep_ctx_q[EJ_X_ALT_M_LSB+:EJ_M_W];
      prep_ctx_q[EJ_X_ALT_M_LSB+:EJ_M_W] <= prep_ctx_q[EJ_X_M_LSB+:EJ_M_W];
      prep_ctx_q[EJ_X_START_LSB+:EJ_Q15_W] <= prep_ctx_q[EJ_X_ALT_START_LSB+:EJ_Q15_W];
      prep_ctx_q[EJ_X_ALT_START_LSB+:EJ_Q15_W] <= prep_ctx_q[EJ_X_START_LSB+:EJ_Q15_W];
      prep_ctx_q[EJ_X_STEP_LSB+:EJ_Q15_W] <= prep_ctx_q[EJ_X_ALT_STEP_LSB+:EJ_Q15_W];
      prep_ctx_q[EJ_X_ALT_STEP_LSB+:EJ_Q15_W] <= prep_ctx_q[EJ_X_STEP_LSB+:EJ_Q15_W];
      if (jobq_abort_i) begin
        prep_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_ABORTED;
      end
    end
  end

  // job control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_state_q <= ST_IDLE;
      prep_release_q <= 1'b0;
      prep_sat_clear_q <= 1'b0;
      prep_live_q <= 1'b0;
    end else begin
      prep_live_q <= 1'b1;
      prep_release_q <= prep_rd_valid_s2 & prep_rd_last_s2;
      prep_sat_clear_q <= 1'b0;
      case (prep_state_q)
        ST_IDLE, ST_PAIR: begin
          if (prep_accept) begin
            if (prep_in_ok && !jobq_abort_i) begin
              prep_state_q <= ST_CAL;
              prep_sat_clear_q <= 1'b1;
            end else begin
              prep_state_q   <= ST_OUT;
              prep_release_q <= prep_in_ok;
            end
          end else if (own_i == {EJ_OWN_W{1'b0}} && !prep_fill_busy) begin
            prep_state_q <= ST_IDLE;
          end
        end
        ST_CAL: begin
          if (prep_cal_last) begin
            prep_state_q <= ST_CAL_WAIT;
          end
        end
        ST_CAL_WAIT: begin
          if (prep_res_end) begin
            prep_state_q <= ST_SCALE;
          end
        end
        ST_SCALE: begin
          if (jobq_abort_i) begin
            prep_state_q <= ST_OUT;
          end else begin
            prep_state_q <= ST_NORM;
          end
        end
        ST_NORM: begin
          if (prep_fill_done) begin
            prep_state_q <= ST_OUT;
          end
        end
        ST_ARM: begin
          if (prep_arm_go) begin
            if (spec_arm0_stop_i) begin
              prep_state_q <= ST_IDLE;
            end else if (jobq_abort_i) begin
              prep_state_q <= ST_OUT;
            end else begin
              prep_state_q <= ST_NORM;
            end
          end
        end
        ST_OUT: begin
          if (prep_handoff) begin
            if (prep_arm) begin
              prep_state_q <= ST_PAIR;
            end else if (prep_two_d && prep_ok) begin
              prep_state_q <= ST_ARM;
            end else begin
              prep_state_q <= ST_IDLE;
            end
          end
        end
        default: begin
          prep_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // snapshot and calibration reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_chan_q <= {CHAN_CNT_W{1'b0}};
      prep_cal_snap_q <= {EJ_SNAP_IDX_W{1'b0}};
      prep_rd_en_q <= 1'b0;
      prep_rd_valid_s2 <= 1'b0;
    end else begin
      prep_rd_en_q <= prep_state_q == ST_CAL;
      prep_rd_valid_s2 <= prep_rd_en_q;
      if (prep_state_q != ST_CAL) begin
        prep_chan_q <= {CHAN_CNT_W{1'b0}};
        prep_cal_snap_q <= {EJ_SNAP_IDX_W{1'b0}};
      end else if (prep_chan_last) begin
        prep_chan_q <= {CHAN_CNT_W{1'b0}};
        prep_cal_snap_q <= prep_cal_snap_q + 1'b1;
      end else begin
        prep_chan_q <= prep_chan_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (prep_state_q == ST_CAL) begin
      prep_snap_addr_q <= {prep_buf, prep_cal_snap_q, prep_map_entry[EJ_CH_W-1:2]};
      prep_cal_addr_q  <= {prep_calset, prep_chan_q[EJ_CH_W-1:0]};
    end
  end

  // read tags beside the read valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_rd_sel_s1  <= 2'd0;
      prep_rd_lane_s1 <= 2'd0;
      prep_rd_live_s1 <= 1'b0;
      prep_rd_word_s1 <= {ZADDR_W{1'b0}};
      prep_rd_last_s1 <= 1'b0;
      prep_rd_sel_s2  <= 2'd0;
      prep_rd_lane_s2 <= 2'd0;
      prep_rd_live_s2 <= 1'b0;
      prep_rd_word_s2 <= {ZADDR_W{1'b0}};
      prep_rd_last_s2 <= 1'b0;
    end else begin
      if (prep_state_q == ST_CAL) begin
        prep_rd_sel_s1  <= prep_map_entry[1:0];
        prep_rd_lane_s1 <= prep_chan_q[1:0];
        prep_rd_live_s1 <= prep_chan_live;
        prep_rd_word_s1 <= {prep_cal_snap_q, prep_chan_q[WORD_W+1:2]};
        prep_rd_last_s1 <= prep_cal_last;
      end
      prep_rd_sel_s2  <= prep_rd_sel_s1;
      prep_rd_lane_s2 <= prep_rd_lane_s1;
      prep_rd_live_s2 <= prep_rd_live_s1;
      prep_rd_word_s2 <= prep_rd_word_s1;
      prep_rd_last_s2 <= prep_rd_last_s1;
    end
  end

  assign prep_snap_rd_en_o   = prep_rd_en_q;
  assign prep_snap_rd_addr_o = prep_snap_addr_q;
  assign prep_cal_rd_en_o    = prep_rd_en_q;
  assign prep_cal_rd_addr_o  = prep_cal_addr_q;

  // selected channel and gain
  reg [EJ_CPLX_W-1:0] prep_rd_chan;
  wire [EJ_CPLX_W-1:0] prep_rd_x = prep_rd_live_s2 ? prep_rd_chan : {EJ_CPLX_W{1'b0}};
  wire [2*EJ_CAL_W-1:0] prep_rd_g = prep_rd_live_s2 ? reg_cal_rd_data_i : {2 * EJ_CAL_W{1'b0}};
  wire [EJ_LANE_A_W-1:0] prep_rd_xr = {
    {(EJ_LANE_A_W - EJ_SNAP_W) {prep_rd_x[EJ_SNAP_W-1]}}, prep_rd_x[EJ_SNAP_W-1:0]
  };
  wire [EJ_LANE_A_W-1:0] prep_rd_xi = {
    {(EJ_LANE_A_W - EJ_SNAP_W) {prep_rd_x[EJ_CPLX_W-1]}}, prep_rd_x[EJ_CPLX_W-1:EJ_SNAP_W]
  };
  wire [EJ_LANE_B_W-1:0] prep_rd_gr = {
    {(EJ_LANE_B_W - EJ_CAL_W) {prep_rd_g[EJ_CAL_W-1]}}, prep_rd_g[EJ_CAL_W-1:0]
  };
  wire [EJ_LANE_B_W-1:0] prep_rd_gi = {
    {(EJ_LANE_B_W - EJ_CAL_W) {prep_rd_g[2*EJ_CAL_W-1]}}, prep_rd_g[2*EJ_CAL_W-1:EJ_CAL_W]
  };

  always @* begin
    prep_rd_chan = {EJ_CPLX_W{1'b0}};
    for (i = 0; i < EJ_LANES; i = i + 1) begin
      if (prep_rd_sel_s2 == i[1:0]) begin
        prep_rd_chan = dma_snap_rd_data_i[i*EJ_CPLX_W+:EJ_CPLX_W];
      end
    end
  end

  // lane requests, four channels gathered into one CMUL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_req_valid_q <= 1'b0;
    end else begin
      prep_req_valid_q <= prep_rd_valid_s2 && prep_rd_lane_s2 == 2'd3;
    end
  end

  always @(posedge clk) begin
    if (prep_rd_valid_s2) begin
      for (i = 0; i < EJ_LANES; i = i + 1) begin
        if (prep_rd_lane_s2 == i[1:0]) begin
          prep_req_a0_q[i*EJ_LANE_A_W+:EJ_LANE_A_W] <= prep_rd_xr;
          prep_req_a1_q[i*EJ_LANE_A_W+:EJ_LANE_A_W] <= prep_rd_xi;
          prep_req_b0_q[i*EJ_LANE_B_W+:EJ_LANE_B_W] <= prep_rd_gr;
          prep_req_b1_q[i*EJ_LANE_B_W+:EJ_LANE_B_W] <= prep_rd_gi;
        end
      end
      if (prep_rd_lane_s2 == 2'd3) begin
        prep_req_word_q <= prep_rd_word_s2;
      end
    end
  end

  assign prep_rot_valid_o = prep_req_valid_q;
  assign prep_rot_op_o = prep_req_valid_q ? EJ_ROT_OP_CMUL : {EJ_ROT_OP_W{1'b0}};
  assign prep_rot_tag_o = prep_req_valid_q ? {{(EJ_ROT_TAG_W - ZADDR_W) {1'b0}}, prep_req_word_q} :
      {EJ_ROT_TAG_W{1'b0}};
  assign prep_rot_shift_o = prep_req_valid_q ? CAL_SHIFT : {EJ_ROT_SHIFT_W{1'b0}};
  assign prep_rot_vsat_o = 1'b0;
  assign prep_rot_a0_o = prep_req_a0_q & {EJ_LANES * EJ_LANE_A_W{prep_req_valid_q}};
  assign prep_rot_a1_o = prep_req_a1_q & {EJ_LANES * EJ_LANE_A_W{prep_req_valid_q}};
  assign prep_rot_b0_o = prep_req_b0_q & {EJ_LANES * EJ_LANE_B_W{prep_req_valid_q}};
  assign prep_rot_b1_o = prep_req_b1_q & {EJ_LANES * EJ_LANE_B_W{prep_req_valid_q}};
  assign prep_rot_b2_o = {EJ_LANES * EJ_LANE_B_W{1'b0}};
  assign prep_rot_b3_o = {EJ_LANES * EJ_LANE_B_W{1'b0}};

  // exponent search over every snapshot of the job
  always @(posedge clk) begin
    if (prep_accept) begin
      prep_umax_x_q <= {Z_MAG_W{1'b0}};
      prep_umax_y_q <= {Z_MAG_W{1'b0}};
    end else if (prep_res) begin
      prep_umax_x_q <= prep_umax_x_q | prep_res_umax_x;
      prep_umax_y_q <= prep_umax_y_q | prep_res_umax_y;
    end
    if (prep_state_q == ST_SCALE) begin
      prep_nbits_y_q   <= lead_bits(prep_umax_y_q);
      prep_nbits_job_q <= lead_bits(prep_umax_x_q | prep_umax_y_q);
    end
    if (prep_state_q == ST_SCALE) begin
      prep_nbits_q <= prep_nbits_x;
    end else if (prep_arm1_start) begin
      prep_nbits_q <= prep_nbits_y_q;
    end
  end

  // Window fills: snapshot 0 of each arm before its handoff, the next snapshot of the
  // arm on request of cov, and any snapshot in the pairing layout on request of spec.
  wire prep_fill_first = prep_state_q == ST_SCALE && !jobq_abort_i;
  wire prep_fill_arm1 = prep_arm1_start && !jobq_abort_i;
  wire prep_fill_next = cov_snap_next_i && prep_snap_valid;
  wire prep_fill_pair = prep_state_q == ST_PAIR && spec_pair_next_i && prep_snap_valid;
  wire prep_fill_start = prep_fill_first | prep_fill_arm1 | prep_fill_next | prep_fill_pair;
  wire prep_fill_y = prep_fill_arm1 | (prep_fill_next & prep_arm);
  wire [EJ_L_W-1:0] prep_fill_count = prep_fill_pair ? prep_chans : prep_fill_y ? prep_y_l : prep_x_l;
  wire [EJ_L_W-1:0] prep_fill_offset = prep_x_l - 1'b1;
  wire [NBITS_W-1:0] prep_fill_nbits = prep_fill_first ? prep_nbits_x :
      prep_fill_arm1 ? prep_nbits_y_q : prep_fill_pair ? prep_nbits_job_q : prep_nbits_q;
  wire [EJ_SNAP_IDX_W-1:0] prep_fill_snap = prep_fill_pair ? spec_pair_snap_i :
      prep_fill_next ? prep_norm_snap_q + 1'b1 : {EJ_SNAP_IDX_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_norm_snap_q <= {EJ_SNAP_IDX_W{1'b0}};
    end else if (prep_fill_start) begin
      prep_norm_snap_q <= prep_fill_snap;
    end
  end

  ej_prep_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .prep_zram_wr_en_i(prep_res),
      .prep_zram_wr_addr_i(prep_res_word),
      .prep_zram_wr_data_i(prep_res_zword),
      .prep_fill_start_i(prep_fill_start),
      .prep_fill_y_i(prep_fill_y),
      .prep_fill_count_i(prep_fill_count),
      .prep_fill_offset_i(prep_fill_offset[EJ_CH_W-1:0]),
      .prep_fill_snap_i(prep_fill_snap),
      .prep_fill_nbits_i(prep_fill_nbits),
      .prep_snap_drop_i(cov_snap_next_i | prep_fill_pair),
      .prep_win_clear_i(prep_accept | prep_arm1_start),
      .fill_busy_o(prep_fill_busy),
      .fill_done_o(prep_fill_done),
      .prep_snap_o(prep_snap_o),
      .prep_snap_valid_o(prep_snap_valid)
  );

  // accumulators belong to the dot operations of later owners
  wire prep_unused = ^{rot_acc0_i, rot_acc1_i, rot_tag_i[EJ_ROT_TAG_W-1:ZADDR_W],
      prep_fill_offset[EJ_L_W-1:EJ_CH_W]};

  // no job is taken while reset is asserted or a fill of the last job's window runs
  assign prep_ctx_ready_o = prep_live_q && (prep_state_q == ST_IDLE || prep_state_q == ST_PAIR) &&
      own_i == {EJ_OWN_W{1'b0}} && !prep_fill_busy;
  assign prep_ctx_valid_o = prep_state_q == ST_OUT;
  assign prep_ctx_o = prep_ctx_q;
  assign prep_own_o = prep_state_q != ST_IDLE && prep_state_q != ST_ARM && prep_state_q != ST_PAIR;
  assign prep_buf_release_o = prep_release_q;
  assign prep_buf_release_id_o = prep_buf;
  assign prep_sat_clear_o = prep_sat_clear_q;
  assign prep_snap_valid_o = prep_snap_valid;

endmodule
