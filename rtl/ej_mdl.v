module ej_mdl (
    clk,
    rst_n,
    jac_ctx_valid_i,
    mdl_ctx_ready_o,
    jac_ctx_i,
    mdl_ctx_valid_o,
    spec_ctx_ready_i,
    mdl_ctx_o,
    mdl_own_o,
    jobq_abort_i,
    jac_eig_i,
    jac_eig_idx_i,
    mdl_rot_valid_o,
    mdl_rot_op_o,
    mdl_rot_tag_o,
    mdl_rot_shift_o,
    mdl_rot_vsat_o,
    mdl_rot_a0_o,
    mdl_rot_a1_o,
    mdl_rot_b0_o,
    mdl_rot_b1_o,
    mdl_rot_b2_o,
    mdl_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"
  `include "ej_mdl_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire jac_ctx_valid_i;
  output wire mdl_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] jac_ctx_i;
  output wire mdl_ctx_valid_o;
  input wire spec_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] mdl_ctx_o;
  output wire mdl_own_o;
  input wire jobq_abort_i;
  input wire [EJ_M_MAX*EJ_A_W-1:0] jac_eig_i;
  input wire [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx_i;
  output wire mdl_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] mdl_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] mdl_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] mdl_rot_shift_o;
  output wire mdl_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  // only lane 0 r0 and the acc0 of lanes 0 and 1 carry results of this unit
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] MDL_IDLE = 3'd0;
  localparam [STATE_W-1:0] MDL_SCAN = 3'd1;
  localparam [STATE_W-1:0] MDL_ORDER = 3'd2;
  localparam [STATE_W-1:0] MDL_NSUB = 3'd3;
  localparam [STATE_W-1:0] MDL_NOISE = 3'd4;
  localparam [STATE_W-1:0] MDL_NWAIT = 3'd5;
  localparam [STATE_W-1:0] MDL_OUT = 3'd6;

  // number widths
  localparam LAM_W = EJ_A_W - 1;
  localparam SUM_W = LAM_W + EJ_IDX_W;
  localparam LOG_FRAC_W = 12;
  localparam LOG_EXP_W = 5;
  localparam LOG_W = LOG_EXP_W + LOG_FRAC_W;
  localparam GSUM_W = LOG_W + EJ_IDX_W;
  localparam MANT_BITS = 6;
  // up to 29 subarrays in each of 8 snapshots
  localparam SPAN_W = 8;
  localparam N_W = SPAN_W + 1;
  localparam NLOGN_W = 19;
  localparam RECIP_W = 17;
  localparam RSHIFT_W = 5;
  localparam PEN_W = 8;
  localparam CNT_W = EJ_K_W + 1;

  // lane tag fields
  localparam TAG_P1_K = 0;
  localparam TAG_P1_VALID = 3;
  localparam TAG_P2_K = 4;
  localparam TAG_P2_VALID = 7;

  // loop indices
  integer entry;
  integer slot;

  // leading one of a non-zero value
  function automatic [LOG_EXP_W-1:0] lead_one;
    input [SUM_W-1:0] value;
    integer bit_index;
    begin
      lead_one = {LOG_EXP_W{1'b0}};
      for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead_one = bit_index[LOG_EXP_W-1:0];
        end
      end
    end
  endfunction

  // six bits below the leading one, the shifted-out part is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [MANT_BITS-1:0] mant_bits;
    input [SUM_W-1:0] value;
    input [LOG_EXP_W-1:0] lead;
    reg [SUM_W+MANT_BITS-1:0] scaled;
    begin
      scaled = {value, {MANT_BITS{1'b0}}} >> lead;
      mant_bits = scaled[MANT_BITS-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // clamp to at least one lsb
  function automatic [LAM_W-1:0] clamp_one;
    input [EJ_A_W-1:0] eig;
    begin
      if (eig[EJ_A_W-1] || (eig == {EJ_A_W{1'b0}})) begin
        clamp_one = {{(LAM_W - 1) {1'b0}}, 1'b1};
      end else begin
        clamp_one = eig[LAM_W-1:0];
      end
    end
  endfunction

  reg [STATE_W-1:0] mdl_state_q;
  reg mdl_own_q;
  reg [EJ_CTX_W-1:0] mdl_ctx_q;

  // job fields
  wire [EJ_M_W-1:0] mdl_ctx_m;
  wire [EJ_K_W-1:0] mdl_ctx_kreq;
  wire [EJ_CODE_W-1:0] mdl_ctx_code;
  wire [EJ_FLAG_W-1:0] mdl_ctx_flag;
  wire [EJ_M_W-1:0] mdl_in_m;
  wire [EJ_L_W-1:0] mdl_in_l;
  wire [EJ_CODE_W-1:0] mdl_in_code;
  wire [EJ_FLAG_W-1:0] mdl_in_flag;
  wire mdl_in_work;

  assign mdl_ctx_m = mdl_ctx_q[EJ_X_M_LSB+:EJ_M_W];
  assign mdl_ctx_kreq = mdl_ctx_q[EJ_X_KREQ_LSB+:EJ_K_W];
  assign mdl_ctx_code = mdl_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W];
  assign mdl_ctx_flag = mdl_ctx_q[EJ_X_FLAG_LSB+:EJ_FLAG_W];
  assign mdl_in_m = jac_ctx_i[EJ_X_M_LSB+:EJ_M_W];
  assign mdl_in_l = jac_ctx_i[EJ_X_L_LSB+:EJ_L_W];
  assign mdl_in_code = jac_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W];
  assign mdl_in_flag = jac_ctx_i[EJ_X_FLAG_LSB+:EJ_FLAG_W];
  assign mdl_in_work = (mdl_in_code == EJ_CODE_OK) && !mdl_in_flag[EJ_FLAG_ZERO_SIGNAL] && !jobq_abort_i;

  wire mdl_accept;
  wire mdl_hand_off;

  assign mdl_accept   = jac_ctx_valid_i && (mdl_state_q == MDL_IDLE);
  assign mdl_hand_off = (mdl_state_q == MDL_OUT) && spec_ctx_ready_i;

  // observation count and model size
  wire [EJ_SNAP_IDX_W-1:0] mdl_in_nx;
  wire [EJ_L_W-1:0] mdl_in_pairs;
  wire [SPAN_W-1:0] mdl_in_pairs_wide;
  wire [SPAN_W-1:0] mdl_in_span;

  assign mdl_in_nx = jac_ctx_i[EJ_X_NX_LSB+:EJ_SNAP_IDX_W];

  // in an arm of a 2-D job a requested K only caps the estimate
  wire [EJ_K_W-1:0] mdl_in_kreq = jac_ctx_i[EJ_X_KREQ_LSB+:EJ_K_W];
  wire mdl_in_two_d = jac_ctx_i[EJ_X_ALT_M_LSB+:EJ_M_W] != {EJ_M_W{1'b0}};
  assign mdl_in_pairs = mdl_in_l - {1'b0, mdl_in_m} + {{(EJ_L_W - 1) {1'b0}}, 1'b1};
  assign mdl_in_pairs_wide = {{(SPAN_W - EJ_L_W) {1'b0}}, mdl_in_pairs};
  assign mdl_in_span = mdl_in_pairs_wide
      + ({SPAN_W{mdl_in_nx[0]}} & mdl_in_pairs_wide)
      + ({SPAN_W{mdl_in_nx[1]}} & (mdl_in_pairs_wide << 1))
      + ({SPAN_W{mdl_in_nx[2]}} & (mdl_in_pairs_wide << 2));

  reg [N_W-1:0] mdl_n_q;
  reg mdl_automatic_q;
  reg mdl_k_cap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_n_q <= {N_W{1'b0}};
      mdl_automatic_q <= 1'b0;
      mdl_k_cap_q <= 1'b0;
    end else if (mdl_accept) begin
      mdl_n_q <= {mdl_in_span, 1'b0};
      mdl_automatic_q <= mdl_in_kreq == {EJ_K_W{1'b0}} || mdl_in_two_d;
      mdl_k_cap_q <= mdl_in_kreq != {EJ_K_W{1'b0}} && mdl_in_two_d;
    end
  end

  // r, kmax and lg(N) follow a cycle after accept to keep the log table off the
  // context input. The scan first compares against r two cycles later.
  wire [EJ_M_W-1:0] mdl_rank;
  wire [EJ_M_W-1:0] mdl_rank_less;
  wire [LOG_EXP_W-1:0] mdl_n_lead;

  assign mdl_rank = ({{(N_W - EJ_M_W) {1'b0}}, mdl_ctx_m} <= mdl_n_q) ? mdl_ctx_m : mdl_n_q[EJ_M_W-1:0];
  assign mdl_rank_less = mdl_rank - {{(EJ_M_W - 1) {1'b0}}, 1'b1};
  assign mdl_n_lead = lead_one({{(SUM_W - N_W) {1'b0}}, mdl_n_q});

  reg [EJ_M_W-1:0] mdl_r_q;
  reg [EJ_K_W-1:0] mdl_kmax_q;
  reg [ LOG_W-1:0] mdl_n_log_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_r_q <= {EJ_M_W{1'b0}};
      mdl_kmax_q <= {EJ_K_W{1'b0}};
    end else begin
      mdl_r_q <= mdl_rank;
      mdl_kmax_q <= (mdl_rank_less > EJ_K_MAX) ? EJ_K_MAX[EJ_K_W-1:0] : mdl_rank_less[EJ_K_W-1:0];
    end
  end

  always @(posedge clk) begin
    mdl_n_log_q <= {
      mdl_n_lead, ej_mdl_log_frac(mant_bits({{(SUM_W - N_W) {1'b0}}, mdl_n_q}, mdl_n_lead))
    };
  end

  // eigenvalue select
  reg [EJ_IDX_W-1:0] mdl_index_q;
  reg [EJ_A_W-1:0] mdl_eig_sel;
  wire [LAM_W-1:0] mdl_lam_sel;

  always @(*) begin
    mdl_eig_sel = {EJ_A_W{1'b0}};
    for (entry = 0; entry < EJ_M_MAX; entry = entry + 1) begin
      if (mdl_index_q == entry[EJ_IDX_W-1:0]) begin
        mdl_eig_sel = jac_eig_i[entry*EJ_A_W+:EJ_A_W];
      end
    end
  end

  assign mdl_lam_sel = clamp_one(mdl_eig_sel);

  // serial pass, smallest eigenvalue first
  reg mdl_scan_s1;
  reg [LAM_W-1:0] mdl_lam_s1;
  reg [EJ_IDX_W-1:0] mdl_pos_s1;
  reg mdl_scan_s2;
  reg [LAM_W-1:0] mdl_lam_s2;
  reg [EJ_IDX_W-1:0] mdl_pos_s2;
  reg [LOG_EXP_W-1:0] mdl_lead_s2;
  reg [MANT_BITS-1:0] mdl_mant_s2;

  wire [LOG_EXP_W-1:0] mdl_lam_lead;
  assign mdl_lam_lead = lead_one({{(SUM_W - LAM_W) {1'b0}}, mdl_lam_s1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_scan_s1 <= 1'b0;
      mdl_scan_s2 <= 1'b0;
      mdl_pos_s1  <= {EJ_IDX_W{1'b0}};
      mdl_pos_s2  <= {EJ_IDX_W{1'b0}};
    end else begin
      mdl_scan_s1 <= (mdl_state_q == MDL_SCAN);
      mdl_scan_s2 <= mdl_scan_s1;
      mdl_pos_s1  <= mdl_index_q;
      mdl_pos_s2  <= mdl_pos_s1;
    end
  end

  always @(posedge clk) begin
    mdl_lam_s1  <= mdl_lam_sel;
    mdl_lam_s2  <= mdl_lam_s1;
    mdl_lead_s2 <= mdl_lam_lead;
    mdl_mant_s2 <= mant_bits({{(SUM_W - LAM_W) {1'b0}}, mdl_lam_s1}, mdl_lam_lead);
  end

  // suffix sums
  reg [SUM_W-1:0] mdl_sum_q;
  reg [GSUM_W-1:0] mdl_log_sum_q;
  reg [SUM_W-1:0] mdl_noise_sum_q;
  reg mdl_emit_s3;
  reg [EJ_K_W-1:0] mdl_k_s3;
  reg mdl_sums_done_q;

  wire mdl_in_model;
  wire [LOG_W-1:0] mdl_lam_log;

  assign mdl_in_model = ({1'b0, mdl_pos_s2} < mdl_r_q);
  assign mdl_lam_log  = {mdl_lead_s2, ej_mdl_log_frac(mdl_mant_s2)};

  // noise count and its correction
  reg [EJ_K_W-1:0] mdl_k_q;
  reg [EJ_K_W-1:0] mdl_sub_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_emit_s3 <= 1'b0;
      mdl_k_s3 <= {EJ_K_W{1'b0}};
      mdl_sums_done_q <= 1'b0;
    end else begin
      mdl_k_s3 <= mdl_pos_s2[EJ_K_W-1:0];
      mdl_emit_s3 <= mdl_scan_s2 && mdl_in_model && mdl_automatic_q && (mdl_pos_s2 <= {1'b0, mdl_kmax_q});
      if (mdl_accept) begin
        mdl_sums_done_q <= 1'b0;
      end else if (mdl_scan_s2 && (mdl_pos_s2 == {EJ_IDX_W{1'b0}})) begin
        mdl_sums_done_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mdl_accept) begin
      mdl_sum_q <= {SUM_W{1'b0}};
      mdl_log_sum_q <= {GSUM_W{1'b0}};
      mdl_noise_sum_q <= {SUM_W{1'b0}};
    end else if (mdl_scan_s2) begin
      mdl_noise_sum_q <= mdl_noise_sum_q + {{(SUM_W - LAM_W) {1'b0}}, mdl_lam_s2};
      if (mdl_in_model) begin
        mdl_sum_q <= mdl_sum_q + {{(SUM_W - LAM_W) {1'b0}}, mdl_lam_s2};
        mdl_log_sum_q <= mdl_log_sum_q + {{(GSUM_W - LOG_W) {1'b0}}, mdl_lam_log};
      end
    end else if (mdl_state_q == MDL_NSUB && mdl_sub_q != mdl_k_q) begin
      mdl_noise_sum_q <= mdl_noise_sum_q - {{(SUM_W - LAM_W) {1'b0}}, mdl_lam_sel};
    end
  end

  // logarithm of the suffix sum
  reg mdl_p1_s4;
  reg [EJ_K_W-1:0] mdl_k_s4;
  reg [LOG_EXP_W-1:0] mdl_lead_s4;
  reg [MANT_BITS-1:0] mdl_mant_s4;
  reg [GSUM_W-1:0] mdl_log_sum_s4;

  wire [LOG_EXP_W-1:0] mdl_sum_lead;
  assign mdl_sum_lead = lead_one(mdl_sum_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_p1_s4 <= 1'b0;
      mdl_k_s4  <= {EJ_K_W{1'b0}};
    end else begin
      mdl_p1_s4 <= mdl_emit_s3;
      mdl_k_s4  <= mdl_k_s3;
    end
  end

  always @(posedge clk) begin
    mdl_lead_s4 <= mdl_sum_lead;
    mdl_mant_s4 <= mant_bits(mdl_sum_q, mdl_sum_lead);
    mdl_log_sum_s4 <= mdl_log_sum_q;
  end

  // first product, X_k
  wire [EJ_M_W-1:0] mdl_p1_count;
  wire [NLOGN_W-1:0] mdl_p1_nlogn;
  wire [EJ_LANE_A_W-1:0] mdl_p1_a0;
  wire [EJ_LANE_A_W-1:0] mdl_p1_a1;
  wire [EJ_LANE_B_W-1:0] mdl_p1_b0;

  assign mdl_p1_count = mdl_r_q - {{(EJ_M_W - EJ_K_W) {1'b0}}, mdl_k_s4};
  assign mdl_p1_nlogn = ej_mdl_nlogn(mdl_p1_count);
  assign mdl_p1_a0 = {{(EJ_LANE_A_W - LOG_W) {1'b0}}, mdl_lead_s4, ej_mdl_log_frac(mdl_mant_s4)};
  assign mdl_p1_a1 = {EJ_LANE_A_W{1'b0}}
      - {{(EJ_LANE_A_W - NLOGN_W) {1'b0}}, mdl_p1_nlogn}
      - {{(EJ_LANE_A_W - GSUM_W) {1'b0}}, mdl_log_sum_s4};
  assign mdl_p1_b0 = {{(EJ_LANE_B_W - EJ_M_W) {1'b0}}, mdl_p1_count};

  // second product, W_k
  reg mdl_p2_q;
  reg [EJ_K_W-1:0] mdl_p2_k_q;
  reg [EJ_LANE_A_W-1:0] mdl_p2_x_q;
  reg [PEN_W-1:0] mdl_p2_pen;

  always @(*) begin
    case (mdl_p2_k_q)
      3'd1: mdl_p2_pen = {2'b00, mdl_r_q, 1'b0} - 8'd1;
      3'd2: mdl_p2_pen = {1'b0, mdl_r_q, 2'b00} - 8'd4;
      3'd3: mdl_p2_pen = {1'b0, mdl_r_q, 2'b00} + {2'b00, mdl_r_q, 1'b0} - 8'd9;
      3'd4: mdl_p2_pen = {mdl_r_q, 3'b000} - 8'd16;
      default: mdl_p2_pen = {PEN_W{1'b0}};
    endcase
  end

  wire mdl_own_result;
  wire mdl_p1_result;
  wire mdl_p2_result;
  wire mdl_noise_result;
  wire [EJ_LANE_A_W-1:0] mdl_lane0_acc0;
  wire [EJ_ACC_W-1:0] mdl_lane1_acc0;

  assign mdl_own_result = rot_valid_i && mdl_own_q;
  assign mdl_p1_result = mdl_own_result && rot_tag_i[TAG_P1_VALID];
  assign mdl_p2_result = mdl_own_result && rot_tag_i[TAG_P2_VALID];
  assign mdl_noise_result = mdl_own_result && (mdl_state_q == MDL_NWAIT);
  assign mdl_lane0_acc0 = rot_acc0_i[0+:EJ_LANE_A_W];
  assign mdl_lane1_acc0 = rot_acc0_i[EJ_ACC_W+:EJ_ACC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_p2_q   <= 1'b0;
      mdl_p2_k_q <= {EJ_K_W{1'b0}};
    end else begin
      mdl_p2_q   <= mdl_p1_result;
      mdl_p2_k_q <= rot_tag_i[TAG_P1_K+:EJ_K_W];
    end
  end

  always @(posedge clk) begin
    mdl_p2_x_q <= mdl_lane0_acc0;
  end

  // smallest criterion, ties to the smaller k
  reg [EJ_ACC_W-1:0] mdl_best_q;
  reg [EJ_K_W-1:0] mdl_best_k_q;
  reg [CNT_W-1:0] mdl_p2_count_q;
  wire mdl_not_worse;

  assign mdl_not_worse = ($signed(mdl_lane1_acc0) <= $signed(mdl_best_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_p2_count_q <= {CNT_W{1'b0}};
    end else if (mdl_accept) begin
      mdl_p2_count_q <= {CNT_W{1'b0}};
    end else if (mdl_p2_result) begin
      mdl_p2_count_q <= mdl_p2_count_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // the first criterion of a job is taken whatever the old best holds
  wire mdl_take_best;

  assign mdl_take_best = mdl_p2_result && ((mdl_p2_count_q == {CNT_W{1'b0}}) || mdl_not_worse);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_best_k_q <= {EJ_K_W{1'b0}};
    end else if (mdl_accept) begin
      mdl_best_k_q <= {EJ_K_W{1'b0}};
    end else if (mdl_take_best) begin
      mdl_best_k_q <= rot_tag_i[TAG_P2_K+:EJ_K_W];
    end
  end

  always @(posedge clk) begin
    if (!mdl_accept && mdl_take_best) begin
      mdl_best_q <= mdl_lane1_acc0;
    end
  end

  wire mdl_order_done;
  wire [EJ_K_W-1:0] mdl_order_k;

  assign mdl_order_done = mdl_sums_done_q && (!mdl_automatic_q || (mdl_p2_count_q == {1'b0, mdl_kmax_q} + 4'd1));
  assign mdl_order_k = !mdl_automatic_q ||
      (mdl_k_cap_q && mdl_ctx_kreq < mdl_best_k_q) ? mdl_ctx_kreq : mdl_best_k_q;

  // noise mean
  wire [EJ_M_W-1:0] mdl_noise_count;
  wire [LAM_W-1:0] mdl_noise_sat;
  reg [EJ_NOISE_W-1:0] mdl_noise_q;

  assign mdl_noise_count = mdl_ctx_m - {{(EJ_M_W - EJ_K_W) {1'b0}}, mdl_k_q};
  assign mdl_noise_sat = (mdl_noise_sum_q[SUM_W-1:LAM_W] != {(SUM_W - LAM_W) {1'b0}}) ?
      {LAM_W{1'b1}} : mdl_noise_sum_q[LAM_W-1:0];

  // lane requests
  reg mdl_req_valid_q;
  reg [EJ_ROT_OP_W-1:0] mdl_req_op_q;
  reg [EJ_ROT_TAG_W-1:0] mdl_req_tag_q;
  reg [EJ_ROT_SHIFT_W-1:0] mdl_req_shift_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] mdl_req_a0_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] mdl_req_a1_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] mdl_req_b0_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] mdl_req_b1_q;

  wire mdl_issue_noise;
  assign mdl_issue_noise = (mdl_state_q == MDL_NOISE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_req_valid_q <= 1'b0;
      mdl_req_op_q <= EJ_ROT_OP_DOT;
      mdl_req_tag_q <= {EJ_ROT_TAG_W{1'b0}};
      mdl_req_shift_q <= {EJ_ROT_SHIFT_W{1'b0}};
    end else begin
      mdl_req_valid_q <= mdl_p1_s4 || mdl_p2_q || mdl_issue_noise;
      mdl_req_op_q <= mdl_issue_noise ? EJ_ROT_OP_CMUL : EJ_ROT_OP_DOT;
      mdl_req_tag_q <= {mdl_p2_q, mdl_p2_k_q, mdl_p1_s4, mdl_k_s4};
      mdl_req_shift_q <= mdl_issue_noise ? {{(EJ_ROT_SHIFT_W - RSHIFT_W) {1'b0}}, ej_mdl_recip_shift(
          mdl_noise_count
      )} : {EJ_ROT_SHIFT_W{1'b0}};
    end
  end

  // request operands are rewritten every cycle and reach the lanes only while mdl owns them
  always @(posedge clk) begin
    mdl_req_a0_q <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    mdl_req_a1_q <= {(EJ_LANES * EJ_LANE_A_W) {1'b0}};
    mdl_req_b0_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    mdl_req_b1_q <= {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
    if (mdl_issue_noise) begin
      mdl_req_a0_q[0+:EJ_LANE_A_W] <= {1'b0, mdl_noise_sat};
      mdl_req_b0_q[0+:EJ_LANE_B_W] <= {
        {(EJ_LANE_B_W - RECIP_W) {1'b0}}, ej_mdl_recip(mdl_noise_count)
      };
    end else begin
      if (mdl_p1_s4) begin
        mdl_req_a0_q[0+:EJ_LANE_A_W] <= mdl_p1_a0;
        mdl_req_a1_q[0+:EJ_LANE_A_W] <= mdl_p1_a1;
        mdl_req_b0_q[0+:EJ_LANE_B_W] <= mdl_p1_b0;
        mdl_req_b1_q[0+:EJ_LANE_B_W] <= {{(EJ_LANE_B_W - 1) {1'b0}}, 1'b1};
      end
      if (mdl_p2_q) begin
        mdl_req_a0_q[EJ_LANE_A_W+:EJ_LANE_A_W] <= mdl_p2_x_q;
        mdl_req_a1_q[EJ_LANE_A_W+:EJ_LANE_A_W] <= {{(EJ_LANE_A_W - LOG_W) {1'b0}}, mdl_n_log_q};
        mdl_req_b0_q[EJ_LANE_B_W+:EJ_LANE_B_W] <= {{(EJ_LANE_B_W - N_W - 1) {1'b0}}, mdl_n_q, 1'b0};
        mdl_req_b1_q[EJ_LANE_B_W+:EJ_LANE_B_W] <= {{(EJ_LANE_B_W - PEN_W) {1'b0}}, mdl_p2_pen};
      end
    end
  end

  // control
  reg [EJ_CODE_W-1:0] mdl_code_q;
  reg [EJ_K_W-1:0] mdl_out_k_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_state_q <= MDL_IDLE;
      mdl_own_q <= 1'b0;
      mdl_index_q <= {EJ_IDX_W{1'b0}};
      mdl_k_q <= {EJ_K_W{1'b0}};
      mdl_sub_q <= {EJ_K_W{1'b0}};
    end else begin
      case (mdl_state_q)
        MDL_IDLE: begin
          if (mdl_accept) begin
            mdl_own_q   <= 1'b1;
            mdl_index_q <= mdl_in_m[EJ_IDX_W-1:0] - {{(EJ_IDX_W - 1) {1'b0}}, 1'b1};
            mdl_state_q <= mdl_in_work ? MDL_SCAN : MDL_OUT;
          end
        end
        MDL_SCAN: begin
          mdl_index_q <= mdl_index_q - {{(EJ_IDX_W - 1) {1'b0}}, 1'b1};
          if (mdl_index_q == {EJ_IDX_W{1'b0}}) begin
            mdl_state_q <= MDL_ORDER;
          end
        end
        MDL_ORDER: begin
          if (mdl_order_done) begin
            mdl_k_q <= mdl_order_k;
            mdl_sub_q <= {EJ_K_W{1'b0}};
            mdl_index_q <= {EJ_IDX_W{1'b0}};
            if (jobq_abort_i) begin
              mdl_state_q <= MDL_OUT;
            end else begin
              mdl_state_q <= MDL_NSUB;
            end
          end
        end
        MDL_NSUB: begin
          if (mdl_sub_q == mdl_k_q) begin
            mdl_state_q <= MDL_NOISE;
          end else begin
            mdl_sub_q   <= mdl_sub_q + {{(EJ_K_W - 1) {1'b0}}, 1'b1};
            mdl_index_q <= mdl_index_q + {{(EJ_IDX_W - 1) {1'b0}}, 1'b1};
          end
        end
        MDL_NOISE: begin
          mdl_state_q <= MDL_NWAIT;
        end
        MDL_NWAIT: begin
          if (mdl_noise_result) begin
            mdl_state_q <= MDL_OUT;
          end
        end
        MDL_OUT: begin
          if (mdl_hand_off) begin
            mdl_own_q   <= 1'b0;
            mdl_state_q <= MDL_IDLE;
          end
        end
        default: begin
          mdl_state_q <= MDL_IDLE;
        end
      endcase
    end
  end

  // the sorted eigenvalues are final once jac offers its context, and they are
  // taken with it so that the outgoing context comes from registers only.
  reg [EJ_CTX_W-1:0] mdl_ctx_in;
  integer in_slot;

  always @(*) begin
    mdl_ctx_in = jac_ctx_i;
    for (in_slot = 0; in_slot < EJ_K_MAX; in_slot = in_slot + 1) begin
      mdl_ctx_in[EJ_X_EIG_LSB+in_slot*EJ_A_W+:EJ_A_W] = jac_eig_i[in_slot*EJ_A_W+:EJ_A_W];
      mdl_ctx_in[EJ_X_EIGIDX_LSB+in_slot*EJ_IDX_W+:EJ_IDX_W] =
          jac_eig_idx_i[in_slot*EJ_IDX_W+:EJ_IDX_W];
    end
  end

  // job context and results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_ctx_q   <= {EJ_CTX_W{1'b0}};
      mdl_out_k_q <= {EJ_K_W{1'b0}};
      mdl_code_q  <= {EJ_CODE_W{1'b0}};
    end else begin
      if (mdl_accept) begin
        mdl_ctx_q   <= mdl_ctx_in;
        mdl_out_k_q <= {EJ_K_W{1'b0}};
        mdl_code_q  <= mdl_in_code;
        if ((mdl_in_code == EJ_CODE_OK) && jobq_abort_i) begin
          mdl_code_q <= EJ_CODE_ABORTED;
        end
      end
      if ((mdl_state_q == MDL_ORDER) && mdl_order_done && jobq_abort_i) begin
        mdl_code_q <= EJ_CODE_ABORTED;
      end
      if ((mdl_state_q == MDL_NWAIT) && mdl_noise_result) begin
        mdl_out_k_q <= mdl_k_q;
      end
    end
  end

  always @(posedge clk) begin
    if (mdl_accept) begin
      mdl_noise_q <= {EJ_NOISE_W{1'b0}};
    end
    if ((mdl_state_q == MDL_NWAIT) && mdl_noise_result) begin
      mdl_noise_q <= rot_r0_i[0+:EJ_NOISE_W];
    end
  end

  // outgoing context
  wire mdl_out_fields;
  reg [EJ_CTX_W-1:0] mdl_ctx_out;

  assign mdl_out_fields = (mdl_code_q == EJ_CODE_OK) && (mdl_ctx_code == EJ_CODE_OK) &&
      !mdl_ctx_flag[EJ_FLAG_ZERO_SIGNAL];

  always @(*) begin
    mdl_ctx_out = mdl_ctx_q;
    mdl_ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W] = mdl_code_q;
    mdl_ctx_out[EJ_X_K_LSB+:EJ_K_W] = mdl_out_fields ? mdl_out_k_q : {EJ_K_W{1'b0}};
    mdl_ctx_out[EJ_X_NOISE_LSB+:EJ_NOISE_W] = mdl_out_fields ? mdl_noise_q : {EJ_NOISE_W{1'b0}};
    for (slot = 0; slot < EJ_K_MAX; slot = slot + 1) begin
      if (!(mdl_out_fields && (slot < mdl_out_k_q))) begin
        mdl_ctx_out[EJ_X_EIG_LSB+slot*EJ_A_W+:EJ_A_W] = {EJ_A_W{1'b0}};
        mdl_ctx_out[EJ_X_EIGIDX_LSB+slot*EJ_IDX_W+:EJ_IDX_W] = {EJ_IDX_W{1'b0}};
      end
    end
  end

  assign mdl_ctx_ready_o = (mdl_state_q == MDL_IDLE);
  assign mdl_ctx_valid_o = (mdl_state_q == MDL_OUT);
  assign mdl_ctx_o = mdl_ctx_out;
  assign mdl_own_o = mdl_own_q;

  assign mdl_rot_valid_o = mdl_req_valid_q;
  assign mdl_rot_op_o = mdl_req_op_q;
  assign mdl_rot_tag_o = mdl_req_tag_q;
  assign mdl_rot_shift_o = mdl_req_shift_q;
  assign mdl_rot_vsat_o = 1'b0;
  assign mdl_rot_a0_o = mdl_req_a0_q;
  assign mdl_rot_a1_o = mdl_req_a1_q;
  assign mdl_rot_b0_o = mdl_req_b0_q;
  assign mdl_rot_b1_o = mdl_req_b1_q;
  assign mdl_rot_b2_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
  assign mdl_rot_b3_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};

endmodule
