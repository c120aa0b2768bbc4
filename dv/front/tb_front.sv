module tb_front;

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  import "DPI-C" function void ej_dpi_job(
    input int cfg[256],
    input byte unsigned desc[32],
    input byte unsigned snap[1024],
    input int ring,
    input int index,
    input int desc_err,
    input int snap_err,
    output byte unsigned rec[64]
  );

  import "DPI-C" function void ej_dpi_job_trace(
    output int snap_prep[512],
    output int a_in[256],
    output int a_out[256],
    output int v_out[256],
    output int eig[16],
    output int idx[16],
    output int trace,
    output int blk_exp,
    output int sweeps
  );

  localparam int CalUnity = 16384;
  localparam int Lanes = EJ_LANES;
  localparam int Snaps = EJ_SNAPS_MAX;

  typedef struct {
    string name;
    int tag;
    int code;
    int l;
    int m;
    int calset;
    int load;
    int nx;
    int stride;
    int buf_id;
    bit abort_at_start;
    int abort_after;
    int set_inject;
    int want_inject;
    // 2-D job: y arm, grids, and what the later chain does with arm 0
    int ly;
    int my;
    int start;
    int step;
    int start_y;
    int step_y;
    bit stop_arm0;
    bit abort_in_wait;
    int pair_count;
    int pair_snap[16];
    int map[32];
    int cal[4][32];
    int snap_re[Snaps][32];
    int snap_im[Snaps][32];
    // expected values
    bit have_model;
    int model_prep[Snaps*64];
    int model_a[256];
    int model_trace;
    int model_exp;
    int model_flags;
    int spec_prep[Snaps*64];
    longint spec_a[256];
    int spec_trace;
    int spec_exp;
    bit spec_zero;
    int spec_prep_y[Snaps*64];
    longint spec_a_y[256];
    int spec_trace_y;
    int spec_exp_y;
    bit spec_zero_y;
    int spec_pair[Snaps*64];
    int spec_job_exp;
    int spec_shift[3];
  } job_t;

  // windows offered to cov during one job and its requests for the next
  typedef struct {
    int fills;
    int pulses;
    logic [EJ_CH_MAX*EJ_CPLX_W-1:0] win[Snaps];
  } window_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // chain ends driven by the testbench
  logic jobq_ctx_valid;
  logic [EJ_CTX_W-1:0] jobq_ctx;
  logic jobq_abort;
  logic jac_ctx_ready;
  logic jac_own;
  logic jac_drop;

  // the downstream unit owns the chain from the cycle after it takes the job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) jac_own <= 1'b0;
    else if (jac_ctx_ready && cov_ctx_valid) jac_own <= 1'b1;
    else if (jac_drop) jac_own <= 1'b0;
  end
  logic [EJ_CH_MAX*EJ_CH_W-1:0] reg_chmap;
  logic [EJ_LOAD_W-1:0] reg_load;
  logic [EJ_INJ_W-1:0] reg_inject;

  wire prep_ctx_ready;
  wire prep_ctx_valid;
  wire [EJ_CTX_W-1:0] prep_ctx;
  wire prep_own;
  wire cov_ctx_ready;
  wire cov_ctx_valid;
  wire [EJ_CTX_W-1:0] cov_ctx;
  wire cov_own;
  wire [EJ_OWN_W-1:0] own = {2'b00, jac_own, cov_own, prep_own};

  wire prep_snap_rd_en;
  wire [EJ_SNAP_BUF_ADDR_W-1:0] prep_snap_rd_addr;
  logic [EJ_AXI_DATA_W-1:0] dma_snap_rd_data;
  wire prep_buf_release;
  wire prep_buf_release_id;
  wire prep_cal_rd_en;
  wire [EJ_CALSET_W+EJ_CH_W-1:0] prep_cal_rd_addr;
  logic [2*EJ_CAL_W-1:0] reg_cal_rd_data;
  wire prep_sat_clear;
  wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap;
  wire prep_snap_valid;
  wire cov_snap_next;
  logic spec_arm0_stop;
  logic spec_pair_next;
  logic [EJ_SNAP_IDX_W-1:0] spec_pair_snap;

  wire prep_rot_valid;
  wire [EJ_ROT_OP_W-1:0] prep_rot_op;
  wire [EJ_ROT_TAG_W-1:0] prep_rot_tag;
  wire [EJ_ROT_SHIFT_W-1:0] prep_rot_shift;
  wire prep_rot_vsat;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] prep_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] prep_rot_b3;
  wire cov_rot_valid;
  wire [EJ_ROT_OP_W-1:0] cov_rot_op;
  wire [EJ_ROT_TAG_W-1:0] cov_rot_tag;
  wire [EJ_ROT_SHIFT_W-1:0] cov_rot_shift;
  wire cov_rot_vsat;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a0;
  wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b0;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b1;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b2;
  wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b3;

  wire rot_valid;
  wire [EJ_ROT_TAG_W-1:0] rot_tag;
  wire [EJ_LANES*EJ_A_W-1:0] rot_r0;
  wire [EJ_LANES*EJ_A_W-1:0] rot_r1;
  wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0;
  wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1;
  wire [EJ_SAT_W-1:0] rot_sat_count;

  wire cov_ms_a_wr_en;
  wire cov_ms_a_wr_col;
  wire [EJ_IDX_W-1:0] cov_ms_a_wr_line;
  wire cov_ms_a_wr_half;
  wire [EJ_BANKS-1:0] cov_ms_a_wr_mask;
  wire [EJ_BANKS*EJ_A_W-1:0] cov_ms_a_wr_data;
  wire cov_ms_v_wr_en;
  wire cov_ms_v_wr_col;
  wire [EJ_IDX_W-1:0] cov_ms_v_wr_line;
  wire cov_ms_v_wr_half;
  wire [EJ_BANKS-1:0] cov_ms_v_wr_mask;
  wire [EJ_BANKS*EJ_V_W-1:0] cov_ms_v_wr_data;
  wire cov_ms_a_wr_inject;
  wire cov_ms_v_wr_inject;
  wire cov_inject_done;

  logic tb_rd_en;
  logic tb_rd_col;
  logic [EJ_IDX_W-1:0] tb_rd_line;
  logic tb_rd_half;
  logic [EJ_BANKS-1:0] tb_rd_keep_a;
  logic [EJ_BANKS-1:0] tb_rd_keep_v;
  wire [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data;
  wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data;
  wire ms_perr_valid;
  wire ms_perr_field;
  wire [2:0] ms_perr_bank;
  wire [EJ_BANK_ADDR_W-1:0] ms_perr_word;
  wire [EJ_MS_PHASE_W-1:0] ms_perr_phase;

  // snapshot buffers and calibration table
  logic [EJ_AXI_DATA_W-1:0] snap_buf[2][Snaps*EJ_SNAP_BEATS_MAX];
  logic [2*EJ_CAL_W-1:0] cal_table[EJ_CAL_SETS][EJ_CH_MAX];

  always @(posedge clk) begin
    if (prep_snap_rd_en)
      dma_snap_rd_data <= snap_buf[prep_snap_rd_addr[EJ_SNAP_BUF_ADDR_W-1]][prep_snap_rd_addr[EJ_SNAP_BUF_ADDR_W-2:0]];
    if (prep_cal_rd_en)
      reg_cal_rd_data <= cal_table[prep_cal_rd_addr[EJ_CH_W+:EJ_CALSET_W]][prep_cal_rd_addr[EJ_CH_W-1:0]];
  end

  // owner multiplexers, as at the top level
  wire rot_req_valid = (own[EJ_OWN_PREP] & prep_rot_valid) | (own[EJ_OWN_COV] & cov_rot_valid);
  wire [EJ_ROT_OP_W-1:0] rot_req_op = ({EJ_ROT_OP_W{own[EJ_OWN_PREP]}} & prep_rot_op) |
      ({EJ_ROT_OP_W{own[EJ_OWN_COV]}} & cov_rot_op);
  wire [EJ_ROT_TAG_W-1:0] rot_req_tag = ({EJ_ROT_TAG_W{own[EJ_OWN_PREP]}} & prep_rot_tag) |
      ({EJ_ROT_TAG_W{own[EJ_OWN_COV]}} & cov_rot_tag);
  wire [EJ_ROT_SHIFT_W-1:0] rot_req_shift = ({EJ_ROT_SHIFT_W{own[EJ_OWN_PREP]}} & prep_rot_shift) |
      ({EJ_ROT_SHIFT_W{own[EJ_OWN_COV]}} & cov_rot_shift);
  wire rot_req_vsat = (own[EJ_OWN_PREP] & prep_rot_vsat) | (own[EJ_OWN_COV] & cov_rot_vsat);
  wire [EJ_LANES*EJ_LANE_A_W-1:0] rot_req_a0 = ({EJ_LANES*EJ_LANE_A_W{own[EJ_OWN_PREP]}} & prep_rot_a0) |
      ({EJ_LANES*EJ_LANE_A_W{own[EJ_OWN_COV]}} & cov_rot_a0);
  wire [EJ_LANES*EJ_LANE_A_W-1:0] rot_req_a1 = ({EJ_LANES*EJ_LANE_A_W{own[EJ_OWN_PREP]}} & prep_rot_a1) |
      ({EJ_LANES*EJ_LANE_A_W{own[EJ_OWN_COV]}} & cov_rot_a1);
  wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b0 = ({EJ_LANES*EJ_LANE_B_W{own[EJ_OWN_PREP]}} & prep_rot_b0) |
      ({EJ_LANES*EJ_LANE_B_W{own[EJ_OWN_COV]}} & cov_rot_b0);
  wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b1 = ({EJ_LANES*EJ_LANE_B_W{own[EJ_OWN_PREP]}} & prep_rot_b1) |
      ({EJ_LANES*EJ_LANE_B_W{own[EJ_OWN_COV]}} & cov_rot_b1);
  wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b2 = ({EJ_LANES*EJ_LANE_B_W{own[EJ_OWN_PREP]}} & prep_rot_b2) |
      ({EJ_LANES*EJ_LANE_B_W{own[EJ_OWN_COV]}} & cov_rot_b2);
  wire [EJ_LANES*EJ_LANE_B_W-1:0] rot_req_b3 = ({EJ_LANES*EJ_LANE_B_W{own[EJ_OWN_PREP]}} & prep_rot_b3) |
      ({EJ_LANES*EJ_LANE_B_W{own[EJ_OWN_COV]}} & cov_rot_b3);

  wire ms_a_wr_en = own[EJ_OWN_COV] & cov_ms_a_wr_en;
  wire ms_v_wr_en = own[EJ_OWN_COV] & cov_ms_v_wr_en;
  wire ms_a_wr_inject = own[EJ_OWN_COV] & cov_ms_a_wr_inject;
  wire ms_v_wr_inject = own[EJ_OWN_COV] & cov_ms_v_wr_inject;

  ej_prep u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .jobq_ctx_valid_i(jobq_ctx_valid),
      .prep_ctx_ready_o(prep_ctx_ready),
      .jobq_ctx_i(jobq_ctx),
      .prep_ctx_valid_o(prep_ctx_valid),
      .cov_ctx_ready_i(cov_ctx_ready),
      .prep_ctx_o(prep_ctx),
      .prep_own_o(prep_own),
      .jobq_abort_i(jobq_abort),
      .own_i(own),
      .prep_snap_rd_en_o(prep_snap_rd_en),
      .prep_snap_rd_addr_o(prep_snap_rd_addr),
      .dma_snap_rd_data_i(dma_snap_rd_data),
      .prep_buf_release_o(prep_buf_release),
      .prep_buf_release_id_o(prep_buf_release_id),
      .reg_chmap_i(reg_chmap),
      .prep_cal_rd_en_o(prep_cal_rd_en),
      .prep_cal_rd_addr_o(prep_cal_rd_addr),
      .reg_cal_rd_data_i(reg_cal_rd_data),
      .prep_sat_clear_o(prep_sat_clear),
      .prep_snap_o(prep_snap),
      .prep_snap_valid_o(prep_snap_valid),
      .cov_snap_next_i(cov_snap_next),
      .spec_arm0_stop_i(spec_arm0_stop),
      .spec_pair_next_i(spec_pair_next),
      .spec_pair_snap_i(spec_pair_snap),
      .prep_rot_valid_o(prep_rot_valid),
      .prep_rot_op_o(prep_rot_op),
      .prep_rot_tag_o(prep_rot_tag),
      .prep_rot_shift_o(prep_rot_shift),
      .prep_rot_vsat_o(prep_rot_vsat),
      .prep_rot_a0_o(prep_rot_a0),
      .prep_rot_a1_o(prep_rot_a1),
      .prep_rot_b0_o(prep_rot_b0),
      .prep_rot_b1_o(prep_rot_b1),
      .prep_rot_b2_o(prep_rot_b2),
      .prep_rot_b3_o(prep_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1)
  );

  ej_cov u_cov (
      .clk(clk),
      .rst_n(rst_n),
      .prep_ctx_valid_i(prep_ctx_valid),
      .cov_ctx_ready_o(cov_ctx_ready),
      .prep_ctx_i(prep_ctx),
      .cov_ctx_valid_o(cov_ctx_valid),
      .jac_ctx_ready_i(jac_ctx_ready),
      .cov_ctx_o(cov_ctx),
      .cov_own_o(cov_own),
      .jobq_abort_i(jobq_abort),
      .prep_snap_i(prep_snap),
      .prep_snap_valid_i(prep_snap_valid),
      .cov_snap_next_o(cov_snap_next),
      .reg_load_i(reg_load),
      .cov_rot_valid_o(cov_rot_valid),
      .cov_rot_op_o(cov_rot_op),
      .cov_rot_tag_o(cov_rot_tag),
      .cov_rot_shift_o(cov_rot_shift),
      .cov_rot_vsat_o(cov_rot_vsat),
      .cov_rot_a0_o(cov_rot_a0),
      .cov_rot_a1_o(cov_rot_a1),
      .cov_rot_b0_o(cov_rot_b0),
      .cov_rot_b1_o(cov_rot_b1),
      .cov_rot_b2_o(cov_rot_b2),
      .cov_rot_b3_o(cov_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1),
      .cov_ms_a_wr_en_o(cov_ms_a_wr_en),
      .cov_ms_a_wr_col_o(cov_ms_a_wr_col),
      .cov_ms_a_wr_line_o(cov_ms_a_wr_line),
      .cov_ms_a_wr_half_o(cov_ms_a_wr_half),
      .cov_ms_a_wr_mask_o(cov_ms_a_wr_mask),
      .cov_ms_a_wr_data_o(cov_ms_a_wr_data),
      .cov_ms_v_wr_en_o(cov_ms_v_wr_en),
      .cov_ms_v_wr_col_o(cov_ms_v_wr_col),
      .cov_ms_v_wr_line_o(cov_ms_v_wr_line),
      .cov_ms_v_wr_half_o(cov_ms_v_wr_half),
      .cov_ms_v_wr_mask_o(cov_ms_v_wr_mask),
      .cov_ms_v_wr_data_o(cov_ms_v_wr_data),
      .reg_inject_i(reg_inject),
      .cov_ms_a_wr_inject_o(cov_ms_a_wr_inject),
      .cov_ms_v_wr_inject_o(cov_ms_v_wr_inject),
      .cov_inject_done_o(cov_inject_done)
  );

  ej_rot u_rot (
      .clk(clk),
      .rst_n(rst_n),
      .rot_valid_i(rot_req_valid),
      .rot_op_i(rot_req_op),
      .rot_tag_i(rot_req_tag),
      .rot_shift_i(rot_req_shift),
      .rot_vsat_i(rot_req_vsat),
      .rot_a0_i(rot_req_a0),
      .rot_a1_i(rot_req_a1),
      .rot_b0_i(rot_req_b0),
      .rot_b1_i(rot_req_b1),
      .rot_b2_i(rot_req_b2),
      .rot_b3_i(rot_req_b3),
      .rot_sat_clear_i(prep_sat_clear),
      .rot_valid_o(rot_valid),
      .rot_tag_o(rot_tag),
      .rot_r0_o(rot_r0),
      .rot_r1_o(rot_r1),
      .rot_acc0_o(rot_acc0),
      .rot_acc1_o(rot_acc1),
      .rot_sat_count_o(rot_sat_count)
  );

  ej_mstore u_mstore (
      .clk(clk),
      .rst_n(rst_n),
      .ms_a_rd_en_i(tb_rd_en),
      .ms_a_rd_col_i(tb_rd_col),
      .ms_a_rd_line_i(tb_rd_line),
      .ms_a_rd_half_i(tb_rd_half),
      .ms_a_rd_data_o(ms_a_rd_data),
      .ms_a_wr_en_i(ms_a_wr_en),
      .ms_a_wr_col_i(cov_ms_a_wr_col),
      .ms_a_wr_line_i(cov_ms_a_wr_line),
      .ms_a_wr_half_i(cov_ms_a_wr_half),
      .ms_a_wr_mask_i(cov_ms_a_wr_mask),
      .ms_a_wr_data_i(cov_ms_a_wr_data),
      .ms_v_rd_en_i(tb_rd_en),
      .ms_v_rd_col_i(tb_rd_col),
      .ms_v_rd_line_i(tb_rd_line),
      .ms_v_rd_half_i(tb_rd_half),
      .ms_v_rd_data_o(ms_v_rd_data),
      .ms_v_wr_en_i(ms_v_wr_en),
      .ms_v_wr_col_i(cov_ms_v_wr_col),
      .ms_v_wr_line_i(cov_ms_v_wr_line),
      .ms_v_wr_half_i(cov_ms_v_wr_half),
      .ms_v_wr_mask_i(cov_ms_v_wr_mask),
      .ms_v_wr_data_i(cov_ms_v_wr_data),
      .ms_a_rd_keep_i(tb_rd_keep_a),
      .ms_a_rd_off_i(1'b0),
      .ms_v_rd_keep_i(tb_rd_keep_v),
      .ms_v_rd_phase_i('0),
      .ms_a_wr_inject_i(ms_a_wr_inject),
      .ms_v_wr_inject_i(ms_v_wr_inject),
      .ms_perr_valid_o(ms_perr_valid),
      .ms_perr_field_o(ms_perr_field),
      .ms_perr_bank_o(ms_perr_bank),
      .ms_perr_word_o(ms_perr_word),
      .ms_perr_phase_o(ms_perr_phase)
  );


  // scoreboard state
  job_t pending[$];
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned jobs_done = 0;
  int unsigned releases[2];
  int unsigned sat_clears = 0;
  int unsigned aborted_mid = 0;
  int unsigned aborted_later = 0;
  int unsigned two_d_arms = 0;
  int unsigned two_d_apart = 0;
  int two_d_open = 0;
  int unsigned cycles_prep[$];
  int unsigned cycles_cov[$];
  bit use_model = 1'b1;
  int max_report = 30;

  function automatic void fail(string what);
    errors++;
    if (errors <= max_report) $display("  FAIL %s", what);
  endfunction

  function automatic void expect_eq(string what, longint seen, longint want);
    checks++;
    if (seen != want) fail($sformatf("%s: seen %0d expected %0d", what, seen, want));
  endfunction

  // reference arithmetic of the specification, written from the document
  function automatic longint rnd(longint x, int s);
    if (s <= 0) return x;
    return (x + (longint'(1) <<< (s - 1)) - ((x < 0) ? 1 : 0)) >>> s;
  endfunction

  function automatic int sext16(int v);
    return int'(shortint'(v));
  endfunction

  function automatic longint norm(longint z, int s);
    longint x;
    if (s < 0) return z <<< -s;
    x = rnd(z, s);
    if (x > 32767) x = 32767;
    if (x < -32768) x = -32768;
    return x;
  endfunction

  function automatic int shift_of(longint u);
    int n = 0;
    while ((longint'(1) <<< n) <= u && u != 0) n++;
    return n - 15;
  endfunction

  // window, A, trace and exponent of one arm, given its channels in element order
  function automatic void spec_arm(input longint z_re[Snaps][32], input longint z_im[Snaps][32],
                                   input int chan[32], input int len, input int m_arm,
                                   input int nx, input int load, input int s,
                                   output int prep[Snaps*64], output longint a[256],
                                   output int trace, output int exp_v, output bit zero);
    longint x_re[Snaps][32];
    longint x_im[Snaps][32];
    longint c[16][16];
    longint t = 0;
    longint delta = 0;
    longint tl;
    int e = 0;
    int sh = 0;
    int h = m_arm / 2;
    int p_cnt = len - m_arm + 1;
    longint k_sqrt2 = 92682;
    foreach (prep[i]) prep[i] = 0;
    for (int sn = 0; sn < Snaps; sn++)
    for (int m = 0; m < 32; m++) begin
      x_re[sn][m] = m < len ? norm(z_re[sn][chan[m]], s) : 0;
      x_im[sn][m] = m < len ? norm(z_im[sn][chan[m]], s) : 0;
      if (sn <= nx) begin
        prep[64*sn+2*m]   = int'(x_re[sn][m]);
        prep[64*sn+2*m+1] = int'(x_im[sn][m]);
      end
    end
    foreach (c[i, j]) c[i][j] = 0;
    for (int sn = 0; sn <= nx; sn++)
    for (int p = 0; p < p_cnt; p++) begin
      longint y_re[16];
      longint y_im[16];
      for (int i = 0; i < h; i++) begin
        int lo = p + i;
        int hi = p + m_arm - 1 - i;
        y_re[2*i]   = x_re[sn][lo] + x_re[sn][hi];
        y_im[2*i]   = x_im[sn][lo] + x_im[sn][hi];
        y_re[2*i+1] = x_im[sn][lo] - x_im[sn][hi];
        y_im[2*i+1] = x_re[sn][hi] - x_re[sn][lo];
      end
      if (m_arm % 2 == 1) begin
        y_re[m_arm-1] = rnd(k_sqrt2 * x_re[sn][p+h], 16);
        y_im[m_arm-1] = rnd(k_sqrt2 * x_im[sn][p+h], 16);
      end
      for (int i = 0; i < m_arm; i++)
      for (int j = 0; j < m_arm; j++) c[i][j] += y_re[i] * y_re[j] + y_im[i] * y_im[j];
    end
    for (int i = 0; i < m_arm; i++) t += c[i][i];
    if (load != 0 && load < 62) delta = (t + (longint'(1) <<< (load - 1))) >>> load;
    tl = t + m_arm * delta;
    zero = tl == 0;
    if (tl != 0) begin
      while ((longint'(1) <<< (e + 1)) <= tl) e++;
      sh = e - 21;
    end
    trace = 0;
    for (int i = 0; i < 256; i++) a[i] = 0;
    for (int i = 0; i < m_arm; i++)
    for (int j = 0; j < m_arm; j++) begin
      a[16*i+j] = rnd(c[i][j] + ((i == j) ? delta : 0), sh);
      if (i == j) trace += int'(a[16*i+j]);
    end
    exp_v = zero ? 0 : 2 * s + 12 + sh;
  endfunction

  // calibration of every channel, one shift for each arm and one for the job
  function automatic void spec_job(ref job_t job);
    longint z_re[Snaps][32];
    longint z_im[Snaps][32];
    longint u_x = 0;
    longint u_y = 0;
    int chans = job.my != 0 ? job.l + job.ly - 1 : job.l;
    int chan[32];
    int unused_trace;
    int unused_exp;
    bit unused_zero;
    longint unused_a[256];
    for (int sn = 0; sn < Snaps; sn++)
    for (int m = 0; m < 32; m++) begin
      z_re[sn][m] = 0;
      z_im[sn][m] = 0;
      if (sn <= job.nx && m < chans) begin
        longint xr = longint'(job.snap_re[sn][job.map[m]]);
        longint xi = longint'(job.snap_im[sn][job.map[m]]);
        longint gr = longint'(sext16(job.cal[job.calset][m]));
        longint gi = longint'(sext16(job.cal[job.calset][m] >>> 16));
        longint u;
        z_re[sn][m] = rnd(xr * gr - xi * gi, 9);
        z_im[sn][m] = rnd(xr * gi + xi * gr, 9);
        u = ((z_re[sn][m] < 0) ? -z_re[sn][m] - 1 : z_re[sn][m]) |
            ((z_im[sn][m] < 0) ? -z_im[sn][m] - 1 : z_im[sn][m]);
        if (m < job.l) u_x |= u;
        if (m == 0 || m >= job.l) u_y |= u;
      end
    end
    job.spec_shift[0] = shift_of(u_x);
    job.spec_shift[1] = shift_of(u_y);
    job.spec_shift[2] = shift_of(u_x | u_y);
    job.spec_job_exp = 2 * job.spec_shift[2] + 12;
    for (int m = 0; m < 32; m++) chan[m] = m;
    spec_arm(z_re, z_im, chan, job.l, job.m, job.nx, job.load, job.spec_shift[0], job.spec_prep,
             job.spec_a, job.spec_trace, job.spec_exp, job.spec_zero);
    if (job.my == 0) return;
    for (int m = 1; m < 32; m++) chan[m] = m + job.l - 1 < 32 ? m + job.l - 1 : 0;
    chan[0] = 0;
    spec_arm(z_re, z_im, chan, job.ly, job.my, job.nx, job.load, job.spec_shift[1],
             job.spec_prep_y, job.spec_a_y, job.spec_trace_y, job.spec_exp_y, job.spec_zero_y);
    for (int m = 0; m < 32; m++) chan[m] = m;
    spec_arm(z_re, z_im, chan, chans, 4, job.nx, 0, job.spec_shift[2], job.spec_pair, unused_a,
             unused_trace, unused_exp, unused_zero);
  endfunction

  // model image of one job
  function automatic void model_job(ref job_t job);
    int cfg[256];
    byte unsigned desc[32];
    byte unsigned snap[Snaps*128];
    byte unsigned rec[64];
    int snap_prep[Snaps*64];
    int a_in[256];
    int a_out[256];
    int v_out[256];
    int eig[16];
    int idx[16];
    int trace;
    int blk_exp;
    int sweeps;
    foreach (cfg[i]) cfg[i] = 0;
    cfg[0] = 16;
    cfg[1] = job.load;
    for (int m = 0; m < 32; m++) cfg[32+m] = job.map[m];
    for (int set = 0; set < 4; set++)
    for (int ch = 0; ch < 32; ch++) cfg[128+32*set+ch] = job.cal[set][ch];
    foreach (desc[i]) desc[i] = 8'h00;
    desc[1] = 8'h10;
    for (int i = 0; i < 4; i++) desc[8+i] = byte'(job.tag >> (8 * i));
    desc[12] = byte'(job.l);
    desc[13] = byte'(job.m);
    desc[15] = byte'(job.calset);
    desc[18] = 8'h00;
    desc[19] = 8'h01;
    desc[20] = 8'd64;
    desc[22] = byte'(job.nx);
    for (int i = 0; i < 4; i++) desc[24+i] = byte'(job.stride >> (8 * i));
    foreach (snap[i]) snap[i] = 8'h00;
    for (int sn = 0; sn <= job.nx; sn++)
    for (int ch = 0; ch < 32; ch++) begin
      snap[128*sn+4*ch+0] = byte'(job.snap_re[sn][ch]);
      snap[128*sn+4*ch+1] = byte'(job.snap_re[sn][ch] >> 8);
      snap[128*sn+4*ch+2] = byte'(job.snap_im[sn][ch]);
      snap[128*sn+4*ch+3] = byte'(job.snap_im[sn][ch] >> 8);
    end
    ej_dpi_job(cfg, desc, snap, 0, 0, 0, 0, rec);
    ej_dpi_job_trace(snap_prep, a_in, a_out, v_out, eig, idx, trace, blk_exp, sweeps);
    job.have_model = 1'b1;
    job.model_prep = snap_prep;
    job.model_a = a_in;
    job.model_trace = trace;
    job.model_exp = blk_exp;
    job.model_flags = (rec[4] >> 4) & 7;
    if ((rec[4] & 7) != EJ_CODE_OK) begin
      fail($sformatf("%s: model gave code %0d for a valid job", job.name, rec[4] & 7));
    end
  endfunction

  // scenario
  function automatic void random_snapshot(ref job_t job, input int level);
    for (int sn = 0; sn < Snaps; sn++)
    for (int ch = 0; ch < 32; ch++) begin
      job.snap_re[sn][ch] = sext16($urandom()) >>> level;
      job.snap_im[sn][ch] = sext16($urandom()) >>> level;
    end
  endfunction

  // every channel of every snapshot at one value
  function automatic void flat_snapshot(ref job_t job, input int re, input int im);
    for (int sn = 0; sn < Snaps; sn++)
    for (int ch = 0; ch < 32; ch++) begin
      job.snap_re[sn][ch] = re;
      job.snap_im[sn][ch] = im;
    end
  endfunction

  // extra cells; the stride is checked by jobq and only kept legal here
  function automatic void set_snaps(ref job_t job, input int nx);
    int strides[4] = '{128, -256, 4096, 16};
    job.nx = nx;
    job.stride = nx == 0 && $urandom_range(1) == 0 ? 0 : strides[$urandom_range(3)];
  endfunction

  function automatic void random_cal(ref job_t job);
    for (int set = 0; set < 4; set++)
    for (int ch = 0; ch < 32; ch++) begin
      case ($urandom_range(
          3
      ))
        0: job.cal[set][ch] = CalUnity;
        1: job.cal[set][ch] = $urandom();
        default: begin
          int re = CalUnity + $urandom_range(4096) - 2048;
          int im = $urandom_range(4096) - 2048;
          job.cal[set][ch] = (im << 16) | (re & 16'hffff);
        end
      endcase
    end
  endfunction

  function automatic void random_map(ref job_t job);
    int chans = job.my != 0 ? job.l + job.ly - 1 : job.l;
    for (int m = 0; m < 32; m++) job.map[m] = m;
    for (int m = 0; m < chans; m++) job.map[m] = $urandom_range(chans - 1);
    for (int m = chans; m < 32; m++) job.map[m] = $urandom_range(31);
  endfunction

  // the y arm of an L-shaped subarray; pairing asks for every snapshot, the last twice
  function automatic void set_two_d(ref job_t job, input int ly, input int my);
    job.ly = ly;
    job.my = my;
    job.start = $urandom_range(16'hffff);
    job.step = $urandom_range(16'h7fff);
    job.start_y = $urandom_range(16'hffff);
    job.step_y = $urandom_range(16'h7fff);
    job.pair_count = 0;
    for (int sn = job.nx; sn >= 0; sn--) job.pair_snap[job.pair_count++] = sn;
    job.pair_snap[job.pair_count++] = 0;
  endfunction

  function automatic job_t new_job(string name, int l, int m, int load);
    job_t job;
    job.name = name;
    job.tag = $urandom();
    job.code = EJ_CODE_OK;
    job.l = l;
    job.m = m;
    job.load = load;
    job.calset = $urandom_range(3);
    job.nx = 0;
    job.stride = 0;
    job.abort_at_start = 1'b0;
    job.abort_after = -1;
    job.set_inject = -1;
    job.want_inject = 0;
    job.have_model = 1'b0;
    job.ly = 0;
    job.my = 0;
    job.start = 0;
    job.step = 0;
    job.start_y = 0;
    job.step_y = 0;
    job.stop_arm0 = 1'b0;
    job.abort_in_wait = 1'b0;
    job.pair_count = 0;
    for (int set = 0; set < 4; set++) for (int ch = 0; ch < 32; ch++) job.cal[set][ch] = CalUnity;
    for (int ch = 0; ch < 32; ch++) job.map[ch] = ch;
    flat_snapshot(job, 0, 0);
    return job;
  endfunction

  // driver: the next job is offered while the current one is still in cov,
  // so prep must hold it off until no unit owns the chain
  int next_buf = 0;
  task automatic send(input job_t plan_job);
    logic [EJ_CTX_W-1:0] ctx;
    job_t job = plan_job;
    job.buf_id = next_buf;
    next_buf ^= 1;
    if (job.code == EJ_CODE_OK && !job.abort_at_start) begin
      spec_job(job);
      if (use_model && job.my == 0) model_job(job);
    end
    // the previous job has left prep, so cov has taken its loading field
    while (prep_own || prep_ctx_valid) @(negedge clk);
    // A 2-D job ahead still sends its arm 1 through cov, which reads the loading then.
    // A job with the same loading and no abort or inject is offered at once.
    if (job.load != reg_load || job.set_inject >= 0 || job.abort_at_start || job.abort_after >= 0)
      while (two_d_open != 0) @(negedge clk);
    if (job.my != 0) two_d_open++;
    // an abort must not reach the job ahead of this one
    if (job.abort_at_start) while (cov_own || jac_own) @(negedge clk);
    // STORE_INJECT is configuration, written with no job in the chain
    if (job.set_inject >= 0) begin
      while (cov_own || jac_own || cov_ctx_valid) @(negedge clk);
      reg_inject = job.set_inject[EJ_INJ_W-1:0];
      inject_used = 1'b0;
    end
    for (int m = 0; m < 32; m++) reg_chmap[m*EJ_CH_W+:EJ_CH_W] = job.map[m][EJ_CH_W-1:0];
    for (int set = 0; set < 4; set++)
      for (int ch = 0; ch < 32; ch++) cal_table[set][ch] = job.cal[set][ch];
    for (int sn = 0; sn < Snaps; sn++)
    for (int w = 0; w < EJ_SNAP_BEATS_MAX; w++)
    for (int k = 0; k < 4; k++) begin
      snap_buf[job.buf_id][8*sn+w][32*k+:16] = job.snap_re[sn][4*w+k][15:0];
      snap_buf[job.buf_id][8*sn+w][32*k+16+:16] = job.snap_im[sn][4*w+k][15:0];
    end
    reg_load = job.load[EJ_LOAD_W-1:0];
    ctx = '0;
    ctx[EJ_X_TAG_LSB+:32] = job.tag;
    ctx[EJ_X_L_LSB+:EJ_L_W] = job.l[EJ_L_W-1:0];
    ctx[EJ_X_M_LSB+:EJ_M_W] = job.m[EJ_M_W-1:0];
    ctx[EJ_X_CALSET_LSB+:EJ_CALSET_W] = job.calset[EJ_CALSET_W-1:0];
    ctx[EJ_X_BUF_LSB] = job.buf_id[0];
    ctx[EJ_X_NX_LSB+:EJ_SNAP_IDX_W] = job.nx[EJ_SNAP_IDX_W-1:0];
    ctx[EJ_X_CODE_LSB+:EJ_CODE_W] = job.code[EJ_CODE_W-1:0];
    ctx[EJ_X_START_LSB+:EJ_Q15_W] = job.start[EJ_Q15_W-1:0];
    ctx[EJ_X_STEP_LSB+:EJ_Q15_W] = job.step[EJ_Q15_W-1:0];
    ctx[EJ_X_ALT_L_LSB+:EJ_L_W] = job.ly[EJ_L_W-1:0];
    ctx[EJ_X_ALT_M_LSB+:EJ_M_W] = job.my[EJ_M_W-1:0];
    ctx[EJ_X_ALT_START_LSB+:EJ_Q15_W] = job.start_y[EJ_Q15_W-1:0];
    ctx[EJ_X_ALT_STEP_LSB+:EJ_Q15_W] = job.step_y[EJ_Q15_W-1:0];
    pending.push_back(job);
    jobq_ctx = ctx;
    jobq_ctx_valid = 1'b1;
    jobq_abort = job.abort_at_start;
    while (!prep_ctx_ready) @(negedge clk);
    @(negedge clk);
    jobq_ctx_valid = 1'b0;
    jobq_abort = 1'b0;
    // prep needs a cycle to show ownership
    @(negedge clk);
    if (job.abort_after >= 0) begin
      // the abort stays up until the job has left cov, as it does in the engine
      for (int k = 0; k < job.abort_after && (prep_own || cov_own); k++) @(negedge clk);
      if (prep_own || cov_own) begin
        jobq_abort = 1'b1;
        while (prep_own || cov_own) @(negedge clk);
        jobq_abort = 1'b0;
      end
    end
  endtask

  // parity injection seen on the store writes of each job, logged at the handoff
  typedef struct {
    bit taken;
    logic [EJ_INJ_W-1:0] want;
    int a_writes;
    int a_marked;
    int v_writes;
    int v_marked;
    int stray;
  } inject_t;

  inject_t inject_now;
  inject_t inject_log[$];
  int unsigned perr_seen = 0;
  // the field stays set until the cycle after the done flag, but only one job takes it
  bit inject_used = 1'b0;
  bit handoff_q = 1'b0;
  bit handoff_taken_q = 1'b0;
  logic [31:0] handoff_tag_q;

  // ej_reg clears STORE_INJECT on the done flag
  always @(posedge clk) begin
    if (rst_n && cov_inject_done) reg_inject <= '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_now = '{default: 0};
      inject_log.delete();
      handoff_q = 1'b0;
    end else begin
      // the done flag follows the handoff of every job taken with code OK by one cycle
      if (handoff_q) begin
        checks++;
        if (cov_inject_done != handoff_taken_q)
          fail($sformatf("tag %h: inject done flag %0d after the handoff, expected %0d",
                         handoff_tag_q, cov_inject_done, handoff_taken_q));
      end else if (cov_inject_done) begin
        fail("inject done flag without a handoff in the cycle before");
      end
      // a job reaching cov with code OK and no abort takes the pending injection
      if (prep_ctx_valid && cov_ctx_ready) begin
        inject_now = '{default: 0};
        inject_now.taken = prep_ctx[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK && !jobq_abort;
        inject_now.want = inject_now.taken && !inject_used ? reg_inject : '0;
        if (inject_now.want != '0) inject_used = 1'b1;
      end
      if (ms_a_wr_en) begin
        inject_now.a_writes++;
        if (cov_ms_a_wr_inject) inject_now.a_marked++;
      end
      if (ms_v_wr_en) begin
        inject_now.v_writes++;
        if (cov_ms_v_wr_inject) inject_now.v_marked++;
      end
      if (!cov_own && (cov_ms_a_wr_inject || cov_ms_v_wr_inject)) inject_now.stray++;
      handoff_q = cov_ctx_valid && jac_ctx_ready;
      handoff_taken_q = inject_now.taken;
      handoff_tag_q = cov_ctx[EJ_X_TAG_LSB+:32];
      if (handoff_q) inject_log.push_back(inject_now);
      if (ms_perr_valid) perr_seen++;
    end
  end

  task automatic check_inject(input job_t job, input bit completed,
                              output logic [EJ_INJ_W-1:0] taken);
    inject_t seen;
    checks++;
    taken = '0;
    if (inject_log.size() == 0) begin
      fail($sformatf("%s: no injection record at the handoff", job.name));
      return;
    end
    seen = inject_log.pop_front();
    taken = seen.want;
    expect_eq($sformatf("%s inject outside the handoff or ownership", job.name), seen.stray, 0);
    expect_eq($sformatf("%s A writes with inverted parity", job.name), seen.a_marked,
              seen.want[EJ_INJ_A] ? seen.a_writes : 0);
    expect_eq($sformatf("%s V writes with inverted parity", job.name), seen.v_marked,
              seen.want[EJ_INJ_V] ? seen.v_writes : 0);
    if (completed) begin
      checks++;
      if (seen.a_writes == 0 || seen.v_writes == 0)
        fail($sformatf("%s: %0d A and %0d V writes", job.name, seen.a_writes, seen.v_writes));
    end
    expect_eq($sformatf("%s injection taken", job.name), seen.want, job.want_inject);
  endtask

  // one arm leaves cov: take it as jac would, then read A and V back
  task automatic receive_arm(input job_t job, input bit arm, output bit more);
    logic [EJ_CTX_W-1:0] ctx;
    logic [EJ_A_W-1:0] a_rd[16][16];
    logic [EJ_V_W-1:0] v_rd[16][16];
    int code;
    int trace;
    int exp_field;
    int flags;
    int halves;
    int unsigned perr_base;
    logic [EJ_INJ_W-1:0] injected;
    window_t windows;
    windows.fills  = 0;
    windows.pulses = 0;
    while (!cov_ctx_valid) @(negedge clk);
    repeat ($urandom_range(3)) @(negedge clk);
    ctx = cov_ctx;
    jac_ctx_ready = 1'b1;
    @(negedge clk);
    jac_ctx_ready = 1'b0;
    if (arm && job.abort_in_wait) jobq_abort = 1'b0;
    if (window_log.size() == 0) fail($sformatf("%s: no window record", job.name));
    else windows = window_log.pop_front();
    code = int'(ctx[EJ_X_CODE_LSB+:EJ_CODE_W]);
    check_inject(job, code == EJ_CODE_OK, injected);
    if (job.abort_after >= 0 && job.want_inject != 0)
      expect_eq($sformatf("%s aborted in its pass", job.name), code, EJ_CODE_ABORTED);
    trace = int'(ctx[EJ_X_TRACE_LSB+:EJ_X_TRACE_W]);
    exp_field = int'($signed(ctx[EJ_X_EXP_LSB+:EJ_EXP_W]));
    flags = int'(ctx[EJ_X_FLAG_LSB+:EJ_FLAG_W]);
    expect_eq($sformatf("%s tag", job.name), int'(ctx[EJ_X_TAG_LSB+:32]), job.tag);
    expect_eq($sformatf("%s L", job.name), ctx[EJ_X_L_LSB+:EJ_L_W], job.l);
    expect_eq($sformatf("%s M", job.name), ctx[EJ_X_M_LSB+:EJ_M_W], job.m);
    expect_eq($sformatf("%s ARM", job.name), ctx[EJ_X_ARM_LSB], arm);
    expect_eq($sformatf("%s ALT_L", job.name), ctx[EJ_X_ALT_L_LSB+:EJ_L_W], job.ly);
    expect_eq($sformatf("%s ALT_M", job.name), ctx[EJ_X_ALT_M_LSB+:EJ_M_W], job.my);
    expect_eq($sformatf("%s START", job.name), ctx[EJ_X_START_LSB+:EJ_Q15_W], job.start);
    expect_eq($sformatf("%s STEP", job.name), ctx[EJ_X_STEP_LSB+:EJ_Q15_W], job.step);
    expect_eq($sformatf("%s ALT_START", job.name), ctx[EJ_X_ALT_START_LSB+:EJ_Q15_W], job.start_y);
    expect_eq($sformatf("%s ALT_STEP", job.name), ctx[EJ_X_ALT_STEP_LSB+:EJ_Q15_W], job.step_y);
    if (job.code != EJ_CODE_OK || job.abort_at_start) begin
      expect_eq($sformatf("%s code", job.name), code,
                job.abort_at_start && job.code == EJ_CODE_OK ? EJ_CODE_ABORTED : job.code);
      expect_eq($sformatf("%s trace untouched", job.name), trace, 0);
      if (!arm) expect_eq($sformatf("%s exp untouched", job.name), exp_field, 0);
      expect_eq($sformatf("%s windows", job.name), windows.fills, 0);
      expect_eq($sformatf("%s requests for the next window", job.name), windows.pulses, 0);
      release_chain(job, arm, ctx, more);
      return;
    end
    if (job.abort_after >= 0 && code == EJ_CODE_ABORTED) begin
      checks++;
      if (windows.pulses > job.nx || windows.fills > windows.pulses + 1 ||
          windows.fills < windows.pulses)
        fail($sformatf("%s: %0d windows and %0d requests after an abort", job.name, windows.fills,
                       windows.pulses));
      if (windows.pulses != 0) aborted_later++;
      aborted_mid++;
      release_chain(job, arm, ctx, more);
      return;
    end
    expect_eq($sformatf("%s code", job.name), code, EJ_CODE_OK);

    // read back every row of A and V, with the parity check of jac unless the job was injected
    halves = job.m > 8 ? 2 : 1;
    perr_base = perr_seen;
    for (int i = 0; i < job.m; i++)
      for (int hv = 0; hv < halves; hv++) begin
        tb_rd_en   = 1'b1;
        tb_rd_col  = 1'b0;
        tb_rd_line = i[EJ_IDX_W-1:0];
        tb_rd_half = hv[0];
        for (int t = 0; t < 8; t++) tb_rd_keep_a[t] = (8 * hv + t < job.m) && injected == '0;
        tb_rd_keep_v = tb_rd_keep_a;
        @(negedge clk);
        tb_rd_en = 1'b0;
        tb_rd_keep_a = '0;
        tb_rd_keep_v = '0;
        for (int t = 0; t < 8; t++) begin
          if (8 * hv + t < 16) begin
            a_rd[i][8*hv+t] = ms_a_rd_data[t*EJ_A_W+:EJ_A_W];
            v_rd[i][8*hv+t] = ms_v_rd_data[t*EJ_V_W+:EJ_V_W];
          end
        end
      end
    repeat (EJ_MS_LAT + 1) @(negedge clk);
    expect_eq($sformatf("%s parity errors on the readback", job.name), perr_seen - perr_base, 0);

    // An injected field fails at every element that the job uses, also where a
    // diagonal block was written twice. Each element is checked alone.
    if (injected != '0) begin
      for (int i = 0; i < job.m; i++)
      for (int j = 0; j < job.m; j++)
      for (int field = 0; field < EJ_INJ_W; field++) begin
        tb_rd_en   = 1'b1;
        tb_rd_col  = 1'b0;
        tb_rd_line = i[EJ_IDX_W-1:0];
        tb_rd_half = j >= 8;
        if (field == EJ_INJ_A) tb_rd_keep_a[j%8] = 1'b1;
        else tb_rd_keep_v[j%8] = 1'b1;
        @(negedge clk);
        tb_rd_en = 1'b0;
        tb_rd_keep_a = '0;
        tb_rd_keep_v = '0;
        repeat (EJ_MS_LAT) @(negedge clk);
        // a V read also checks A's bit of its word and reports its failure as one of A
        expect_eq($sformatf("%s parity error of %s(%0d,%0d)", job.name,
                            field == EJ_INJ_A ? "A" : "V", i, j), ms_perr_valid,
                  injected[EJ_INJ_A] | (field == EJ_INJ_V && injected[EJ_INJ_V]));
        if (ms_perr_valid)
          expect_eq($sformatf("%s reported field of (%0d,%0d)", job.name, i, j), ms_perr_field,
                    injected[EJ_INJ_A] ? EJ_MS_FIELD_A : EJ_MS_FIELD_V);
      end
    end
    release_chain(job, arm, ctx, more);

    // invariants
    for (int i = 0; i < job.m; i++)
      for (int j = 0; j < job.m; j++) begin
        checks++;
        if (a_rd[i][j] !== a_rd[j][i])
          fail($sformatf("%s A not symmetric at (%0d,%0d)", job.name, i, j));
        checks++;
        if (v_rd[i][j] !== ((i == j) ? 21'h0f_ffff : 21'h0))
          fail($sformatf("%s V(%0d,%0d) = %h", job.name, i, j, v_rd[i][j]));
      end
    begin
      int diag_sum = 0;
      for (int i = 0; i < job.m; i++) diag_sum += int'($signed(a_rd[i][i]));
      expect_eq($sformatf("%s TRACE is the diagonal sum", job.name), trace, diag_sum);
    end
    if (flags[EJ_FLAG_ZERO_SIGNAL]) begin
      expect_eq($sformatf("%s zero signal trace", job.name), trace, 0);
    end else begin
      checks++;
      if (trace < (1 << 21) - 8 || trace > (1 << 22) + 8)
        fail($sformatf("%s trace %0d out of range", job.name, trace));
    end

    // specification arithmetic
    expect_eq($sformatf("%s windows", job.name), windows.fills, job.nx + 1);
    expect_eq($sformatf("%s requests for the next window", job.name), windows.pulses, job.nx);
    for (int sn = 0; sn <= job.nx && sn < windows.fills; sn++)
    for (int m = 0; m < 32; m++) begin
      expect_eq($sformatf("%s prep %0d re[%0d] (spec)", job.name, sn, m),
                sext16(windows.win[sn][32*m+:16]), job.spec_prep[64*sn+2*m]);
      expect_eq($sformatf("%s prep %0d im[%0d] (spec)", job.name, sn, m),
                sext16(windows.win[sn][32*m+16+:16]), job.spec_prep[64*sn+2*m+1]);
    end
    for (int i = 0; i < job.m; i++)
      for (int j = 0; j < job.m; j++)
        expect_eq($sformatf("%s A(%0d,%0d) (spec)", job.name, i, j), $signed(a_rd[i][j]),
                  job.spec_a[16*i+j]);
    expect_eq($sformatf("%s TRACE (spec)", job.name), trace, job.spec_trace);
    expect_eq($sformatf("%s EXP (spec)", job.name), exp_field, job.spec_exp);
    expect_eq($sformatf("%s ZERO_SIGNAL (spec)", job.name), flags[EJ_FLAG_ZERO_SIGNAL],
              job.spec_zero);

    // reference model
    if (job.have_model) begin
      for (int sn = 0; sn <= job.nx && sn < windows.fills; sn++)
      for (int m = 0; m < 32; m++) begin
        expect_eq($sformatf("%s prep %0d re[%0d] (model)", job.name, sn, m),
                  sext16(windows.win[sn][32*m+:16]), job.model_prep[64*sn+2*m]);
        expect_eq($sformatf("%s prep %0d im[%0d] (model)", job.name, sn, m),
                  sext16(windows.win[sn][32*m+16+:16]), job.model_prep[64*sn+2*m+1]);
      end
      for (int i = 0; i < job.m; i++)
      for (int j = 0; j < job.m; j++)
      expect_eq($sformatf("%s A(%0d,%0d) (model)", job.name, i, j), $signed(a_rd[i][j]),
                job.model_a[16*i+j]);
      expect_eq($sformatf("%s TRACE (model)", job.name), trace, job.model_trace);
      expect_eq($sformatf("%s EXP (model)", job.name), exp_field, job.model_exp);
      expect_eq($sformatf("%s ZERO_SIGNAL (model)", job.name), flags[EJ_FLAG_ZERO_SIGNAL],
                job.model_flags >> EJ_FLAG_ZERO_SIGNAL & 1);
    end
    expect_eq($sformatf("%s JOB_EXP", job.name), $signed(ctx[EJ_X_JOB_EXP_LSB+:EJ_EXP_W]),
              job.my != 0 ? job.spec_job_exp : 0);
    expect_eq($sformatf("%s lane saturations", job.name), rot_sat_count, 0);
  endtask

  // The rest of the chain as ej_spec leaves it: after arm 0 the stop flag, after arm 1 the
  // pairing fills, then the chain is free.
  int unsigned pair_fills = 0;
  int unsigned pair_fill_cycles = 0;

  task automatic pair_fill(input job_t job, input int sn);
    int unsigned wait_cycles = 0;
    checks++;
    if (!prep_snap_valid) fail($sformatf("%s: window not valid for pairing", job.name));
    while (!prep_snap_valid) @(negedge clk);
    spec_pair_next = 1'b1;
    spec_pair_snap = sn[EJ_SNAP_IDX_W-1:0];
    @(negedge clk);
    spec_pair_next = 1'b0;
    spec_pair_snap = '0;
    expect_eq($sformatf("%s pairing window dropped", job.name), prep_snap_valid, 0);
    while (!prep_snap_valid && wait_cycles < 100) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (wait_cycles > pair_fill_cycles) pair_fill_cycles = wait_cycles;
    pair_fills++;
    for (int m = 0; m < 32; m++) begin
      expect_eq($sformatf("%s pairing %0d re[%0d] (spec)", job.name, sn, m),
                sext16(prep_snap[32*m+:16]), job.spec_pair[64*sn+2*m]);
      expect_eq($sformatf("%s pairing %0d im[%0d] (spec)", job.name, sn, m),
                sext16(prep_snap[32*m+16+:16]), job.spec_pair[64*sn+2*m+1]);
    end
    repeat ($urandom_range(2)) @(negedge clk);
  endtask

  task automatic release_chain(input job_t job, input bit arm, input logic [EJ_CTX_W-1:0] ctx,
                               output bit more);
    bit ok = ctx[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK && !ctx[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL];
    more = 1'b0;
    if (job.my != 0 && !arm) begin
      more = ok && !job.stop_arm0;
      spec_arm0_stop = !more;
      if (more && job.abort_in_wait) jobq_abort = 1'b1;
    end
    if (arm && ctx[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK)
      for (int k = 0; k < job.pair_count; k++) pair_fill(job, job.pair_snap[k]);
    jac_drop = 1'b1;
    @(negedge clk);
    jac_drop = 1'b0;
  endtask

  // arm 1 as cov sees it: the y geometry in L, M, START and STEP
  function automatic job_t arm1_view(input job_t job);
    job_t arm_job = job;
    arm_job.name = {job.name, "_arm1"};
    arm_job.l = job.ly;
    arm_job.m = job.my;
    arm_job.ly = job.l;
    arm_job.my = job.m;
    arm_job.start = job.start_y;
    arm_job.step = job.step_y;
    arm_job.start_y = job.start;
    arm_job.step_y = job.step;
    arm_job.spec_prep = job.spec_prep_y;
    arm_job.spec_a = job.spec_a_y;
    arm_job.spec_trace = job.spec_trace_y;
    arm_job.spec_exp = job.spec_exp_y;
    arm_job.spec_zero = job.spec_zero_y;
    arm_job.have_model = 1'b0;
    arm_job.set_inject = -1;
    arm_job.want_inject = 0;
    arm_job.abort_after = -1;
    arm_job.abort_at_start = job.abort_in_wait;
    return arm_job;
  endfunction

  task automatic receive();
    job_t job;
    bit more;
    while (!cov_ctx_valid) @(negedge clk);
    job = pending.pop_front();
    receive_arm(job, 1'b0, more);
    if (more) begin
      receive_arm(arm1_view(job), 1'b1, more);
      two_d_arms++;
      if (job.spec_shift[0] != job.spec_shift[1]) two_d_apart++;
    end
    if (job.my != 0) two_d_open--;
    jobs_done++;
  endtask

  // every window that prep offers and every request for the next, kept per job from its accept
  window_t window_log[$];
  logic snap_valid_q;
  logic prep_own_q;
  logic accept_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_log.delete();
      snap_valid_q <= 1'b0;
      prep_own_q <= 1'b0;
      accept_q <= 1'b0;
    end else begin
      snap_valid_q <= prep_snap_valid;
      prep_own_q <= prep_own;
      accept_q <= jobq_ctx_valid && prep_ctx_ready;
      // prep takes ownership again without a new job when it starts arm 1
      if ((jobq_ctx_valid && prep_ctx_ready) || (prep_own && !prep_own_q && !accept_q)) begin
        window_t entry;
        entry.fills  = 0;
        entry.pulses = 0;
        foreach (entry.win[k]) entry.win[k] = '0;
        window_log.push_back(entry);
      end
      if (window_log.size() != 0) begin
        if (prep_snap_valid && !snap_valid_q) begin
          if (window_log[$].fills < Snaps) window_log[$].win[window_log[$].fills] = prep_snap;
          window_log[$].fills++;
        end
        if (cov_snap_next) window_log[$].pulses++;
      end
    end
  end

  // side outputs of prep
  always @(posedge clk) begin
    if (rst_n && prep_buf_release) releases[prep_buf_release_id]++;
    if (rst_n && prep_sat_clear) sat_clears++;
  end

  // cycles each unit owns a job, without the cycles cov waits for the testbench to take it
  int unsigned own_prep_cycles = 0;
  int unsigned arm1_prep_cycles[64];
  int unsigned next_cycles[2][64];
  int next_wait = -1;
  int unsigned own_cov_cycles = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      own_prep_cycles = 0;
      own_cov_cycles  = 0;
    end else if (prep_own) own_prep_cycles++;
    else if (own_prep_cycles != 0) begin
      cycles_prep.push_back(own_prep_cycles);
      if (prep_ctx[EJ_X_ARM_LSB]) arm1_prep_cycles[prep_ctx[EJ_X_L_LSB+:EJ_L_W]] = own_prep_cycles;
      own_prep_cycles = 0;
    end
    // window fills of cov, from the pulse to the valid window, by arm and arm length
    if (!rst_n) next_wait = -1;
    else if (cov_snap_next) next_wait = 0;
    else if (next_wait >= 0 && !prep_snap_valid) next_wait++;
    else if (next_wait >= 0) begin
      next_cycles[prep_ctx[EJ_X_ARM_LSB]][prep_ctx[EJ_X_L_LSB+:EJ_L_W]] = next_wait;
      next_wait = -1;
    end
    if (rst_n && cov_own) begin
      if (!cov_ctx_valid || jac_ctx_ready) own_cov_cycles++;
    end else if (rst_n && own_cov_cycles != 0) begin
      cycles_cov.push_back(own_cov_cycles);
      own_cov_cycles = 0;
    end
  end

  job_t plan[$];
  int ok_jobs = 0;
  int ok_in_jobs = 0;
  int bad_jobs = 0;

  function automatic void add(job_t job);
    plan.push_back(job);
    if (job.code == EJ_CODE_OK) ok_in_jobs++;
    if (job.code == EJ_CODE_OK && !job.abort_at_start) ok_jobs++;
    else bad_jobs++;
  endfunction

  function automatic void build_plan(int random_jobs);
    job_t job;
    int   loads[3] = '{0, 1, 4};
    int   inject_m[4] = '{4, 5, 12, 16};
    // directed corners
    foreach (loads[k]) begin
      job = new_job($sformatf("zero_load%0d", loads[k]), 32, 16, loads[k]);
      add(job);
      job = new_job($sformatf("min_load%0d", loads[k]), 32, 16, loads[k]);
      flat_snapshot(job, -32768, -32768);
      for (int set = 0; set < 4; set++) for (int ch = 0; ch < 32; ch++) job.cal[set][ch] = CalUnity;
      add(job);
      job = new_job($sformatf("max_load%0d", loads[k]), 32, 16, loads[k]);
      flat_snapshot(job, 32767, 32767);
      add(job);
      // eight snapshots at the extremes give the largest sums and trace
      job = new_job($sformatf("min_n8_load%0d", loads[k]), 32, 16, loads[k]);
      set_snaps(job, 7);
      flat_snapshot(job, -32768, -32768);
      add(job);
      job = new_job($sformatf("max_n8_load%0d", loads[k]), 32, 16, loads[k]);
      set_snaps(job, 7);
      flat_snapshot(job, 32767, 32767);
      add(job);
      job = new_job($sformatf("min_n8_m5_load%0d", loads[k]), 32, 5, loads[k]);
      set_snaps(job, 7);
      flat_snapshot(job, -32768, -32768);
      add(job);
      job = new_job($sformatf("min_gain_load%0d", loads[k]), 32, 15, loads[k]);
      for (int ch = 0; ch < 32; ch++) begin
        job.snap_re[0][ch] = -32768;
        job.snap_im[0][ch] = (ch % 2 == 0) ? -32768 : 32767;
      end
      for (int set = 0; set < 4; set++)
      for (int ch = 0; ch < 32; ch++)
      job.cal[set][ch] = (ch % 3 == 0) ? 32'h8000_8000 : 32'h7fff_8000;
      add(job);
    end
    for (int m = 4; m <= 16; m++) begin
      job = new_job($sformatf("m_eq_l_%0d", m), m, m, $urandom_range(1) * 3);
      random_snapshot(job, $urandom_range(12));
      random_cal(job);
      random_map(job);
      add(job);
    end
    for (int m = 4; m <= 16; m++) begin
      job = new_job($sformatf("m_eq_l_%0d_n8", m), m, m, $urandom_range(2) * 2);
      set_snaps(job, 7);
      random_snapshot(job, $urandom_range(12));
      random_cal(job);
      random_map(job);
      add(job);
    end
    for (int nx = 0; nx < Snaps; nx++) begin
      int sizes[4][2] = '{'{16, 32}, '{4, 5}, '{7, 19}, '{12, 13}};
      foreach (sizes[k]) begin
        job = new_job($sformatf("n%0d_m%0d_l%0d", nx + 1, sizes[k][0], sizes[k][1]), sizes[k][1],
                      sizes[k][0], $urandom_range(5));
        set_snaps(job, nx);
        random_snapshot(job, $urandom_range(6));
        random_cal(job);
        random_map(job);
        add(job);
      end
    end
    // z = 2^20 - 1 rounds up to 2^15 and is clamped
    job = new_job("clamp", 8, 4, 0);
    job.calset = 2;
    job.snap_re[0][0] = 32767;
    job.snap_im[0][0] = -1;
    job.cal[2][0] = (15872 << 16) | 16384;
    add(job);
    job = new_job("tiny", 8, 5, 0);
    job.snap_re[0][3] = 1;
    add(job);
    job = new_job("tiny_neg", 9, 6, 2);
    job.snap_im[0][7] = -1;
    add(job);
    job = new_job("load63", 20, 7, 63);
    random_snapshot(job, 3);
    add(job);
    job = new_job("load42", 32, 16, 42);
    random_snapshot(job, 0);
    add(job);
    job = new_job("load41", 32, 16, 41);
    flat_snapshot(job, -32768, -32768);
    add(job);
    job = new_job("load44_n8", 32, 16, 44);
    set_snaps(job, 7);
    flat_snapshot(job, -32768, -32768);
    add(job);
    job = new_job("load45_n8", 32, 16, 45);
    set_snaps(job, 7);
    flat_snapshot(job, 32767, -32768);
    add(job);
    // snapshots of very different levels share one shift
    job = new_job("n8_levels", 32, 16, 1);
    set_snaps(job, 7);
    random_snapshot(job, 14);
    for (int ch = 0; ch < 32; ch++) job.snap_re[5][ch] = -32768;
    add(job);
    job = new_job("n4_one_live", 24, 9, 0);
    set_snaps(job, 3);
    job.snap_im[2][11] = -3;
    add(job);
    job = new_job("n3_zero_then_live", 17, 6, 2);
    set_snaps(job, 2);
    random_snapshot(job, 9);
    for (int ch = 0; ch < 32; ch++) begin
      job.snap_re[0][ch] = 0;
      job.snap_im[0][ch] = 0;
    end
    add(job);
    job = new_job("n8_zero", 32, 16, 3);
    set_snaps(job, 7);
    add(job);
    // codes that pass through
    job = new_job("malformed", 32, 16, 0);
    job.code = int'(EJ_CODE_MALFORMED);
    add(job);
    job = new_job("snap_error", 12, 4, 1);
    job.code = int'(EJ_CODE_SNAP_ERROR);
    add(job);
    for (int n = 0; n < 8; n++) begin
      job = new_job($sformatf("abort_mid%0d", n), 32, 16, 1);
      random_snapshot(job, 0);
      job.abort_after = 60 * n;
      add(job);
    end
    for (int n = 0; n < 12; n++) begin
      job = new_job($sformatf("abort_n8_%0d", n), 32, 16, 1);
      set_snaps(job, 7);
      random_snapshot(job, 0);
      job.abort_after = 250 + 230 * n;
      add(job);
    end
    for (int n = 0; n < 6; n++) begin
      job = new_job($sformatf("abort_n3_m4_%0d", n), 5, 4, 0);
      set_snaps(job, 2);
      random_snapshot(job, 0);
      job.abort_after = 40 + 7 * n;
      add(job);
    end
    job = new_job("abort_at_start", 32, 16, 0);
    job.abort_at_start = 1'b1;
    random_snapshot(job, 0);
    add(job);
    // parity injection: every write of the chosen field carries it, once per job
    foreach (inject_m[k]) begin
      for (int field = 1; field <= 3; field++) begin
        job = new_job($sformatf("inject%0d_m%0d", field, inject_m[k]), 16 + k, inject_m[k], k);
        random_snapshot(job, k);
        random_map(job);
        job.set_inject = field;
        job.want_inject = field;
        add(job);
      end
    end
    job = new_job("inject_zero_signal", 32, 16, 0);
    job.set_inject = 3;
    job.want_inject = 3;
    add(job);
    job = new_job("inject_not_taken_by_error", 32, 16, 0);
    job.code = int'(EJ_CODE_SNAP_ERROR);
    job.set_inject = 2;
    add(job);
    job = new_job("inject_taken_after_error", 20, 12, 1);
    random_snapshot(job, 2);
    job.want_inject = 2;
    add(job);
    job = new_job("inject_not_taken_at_abort", 32, 16, 0);
    job.abort_at_start = 1'b1;
    job.set_inject = 1;
    add(job);
    job = new_job("inject_taken_after_abort", 32, 16, 0);
    random_snapshot(job, 0);
    job.want_inject = 1;
    add(job);
    // the abort reaches the job about 65 cycles into its covariance pass
    job = new_job("inject_aborted_in_pass", 32, 16, 1);
    random_snapshot(job, 0);
    job.abort_after = 120;
    job.set_inject = 3;
    job.want_inject = 3;
    add(job);
    job = new_job("inject_used_up", 32, 16, 1);
    random_snapshot(job, 0);
    add(job);
    // 2-D jobs at every L mod 4 and LY mod 4, then the arms far apart in level
    for (int lx = 8; lx < 12; lx++)
    for (int ly = 12; ly < 16; ly++) begin
      job = new_job($sformatf("two_d_l%0d_ly%0d", lx, ly), lx, $urandom_range(lx, 4),
                    $urandom_range(4));
      set_snaps(job, $urandom_range(7));
      set_two_d(job, ly, $urandom_range(ly, 4));
      random_snapshot(job, $urandom_range(4));
      random_cal(job);
      random_map(job);
      add(job);
    end
    begin
      int shapes[6][4] = '{
          '{4, 4, 29, 16},
          '{29, 16, 4, 4},
          '{16, 12, 16, 12},
          '{5, 5, 28, 7},
          '{27, 9, 6, 5},
          '{4, 4, 4, 4}
      };
      foreach (shapes[k]) begin
        job = new_job($sformatf("two_d_shape%0d_l%0d_ly%0d", k, shapes[k][0], shapes[k][2]),
                      shapes[k][0], shapes[k][1], k % 3);
        set_snaps(job, k == 0 ? 7 : k);
        set_two_d(job, shapes[k][2], shapes[k][3]);
        random_snapshot(job, 0);
        random_cal(job);
        random_map(job);
        add(job);
      end
    end
    // one arm 90 dB under the other, with the corner on the quiet side
    for (int quiet_y = 0; quiet_y < 2; quiet_y++)
    for (int level = 5; level <= 15; level += 10) begin
      job = new_job($sformatf("two_d_%s_quiet_%0d", quiet_y ? "y" : "x", level), 16, 12, 1);
      set_snaps(job, 2);
      set_two_d(job, 16, 12);
      random_snapshot(job, 0);
      for (int sn = 0; sn < Snaps; sn++)
      for (int ch = 0; ch < 32; ch++)
      if ((ch >= 16) == quiet_y || ch == 0) begin
        job.snap_re[sn][ch] = sext16($urandom()) >>> level;
        job.snap_im[sn][ch] = sext16($urandom()) >>> level;
      end
      add(job);
    end
    job = new_job("two_d_min", 16, 12, 0);
    set_two_d(job, 16, 12);
    flat_snapshot(job, -32768, -32768);
    add(job);
    job = new_job("two_d_max_n8", 13, 7, 4);
    set_snaps(job, 7);
    set_two_d(job, 20, 9);
    flat_snapshot(job, 32767, -32768);
    add(job);
    // the y arm silent: arm 1 has a zero trace
    job = new_job("two_d_y_zero", 12, 8, 0);
    set_two_d(job, 10, 6);
    random_snapshot(job, 3);
    for (int ch = 12; ch < 32; ch++) begin
      job.snap_re[0][ch] = 0;
      job.snap_im[0][ch] = 0;
    end
    job.snap_re[0][0] = 0;
    job.snap_im[0][0] = 0;
    add(job);
    // the job ends with arm 0: a zero trace, a stop from later units, an abort in its pass
    job = new_job("two_d_x_zero", 12, 8, 0);
    set_two_d(job, 10, 6);
    random_snapshot(job, 3);
    for (int ch = 0; ch < 12; ch++) begin
      job.snap_re[0][ch] = 0;
      job.snap_im[0][ch] = 0;
    end
    add(job);
    job = new_job("two_d_stop", 20, 10, 2);
    set_snaps(job, 3);
    set_two_d(job, 9, 5);
    random_snapshot(job, 1);
    job.stop_arm0 = 1'b1;
    add(job);
    // the next job is offered while arm 0 is downstream, with the same loading
    job = new_job("after_stop_same_load", 20, 10, 2);
    random_snapshot(job, 1);
    add(job);
    for (int n = 0; n < 3; n++) begin
      job = new_job($sformatf("two_d_abort_arm0_%0d", n), 24, 16, 1);
      set_snaps(job, 2);
      set_two_d(job, 9, 8);
      random_snapshot(job, 0);
      job.abort_after = 40 + 200 * n;
      add(job);
    end
    job = new_job("two_d_abort_in_wait", 14, 6, 1);
    set_snaps(job, 1);
    set_two_d(job, 14, 6);
    random_snapshot(job, 0);
    job.abort_in_wait = 1'b1;
    add(job);
    job = new_job("two_d_malformed", 14, 6, 1);
    job.code = int'(EJ_CODE_MALFORMED);
    set_two_d(job, 14, 6);
    add(job);
    job = new_job("two_d_inject", 18, 9, 1);
    set_two_d(job, 15, 11);
    random_snapshot(job, 2);
    job.set_inject = 3;
    job.want_inject = 3;
    add(job);
    // back to back 2-D jobs with one loading, then a 1-D job
    for (int n = 0; n < 3; n++) begin
      job = new_job($sformatf("two_d_chain%0d", n), 7 + 5 * n, 4 + n, 3);
      set_snaps(job, n);
      set_two_d(job, 13 - 2 * n, 4 + 2 * n);
      random_snapshot(job, n);
      random_map(job);
      add(job);
    end
    job = new_job("after_two_d_same_load", 32, 16, 3);
    random_snapshot(job, 0);
    add(job);
    // random jobs
    for (int n = 0; n < random_jobs; n++) begin
      int m = $urandom_range(16, 4);
      int l = $urandom_range(32, m);
      job = new_job(
          $sformatf(
              "random%0d_m%0d_l%0d", n, m, l
          ),
          l,
          m,
          ($urandom_range(
              3
          ) == 0) ? 0 : $urandom_range(
              8)
      );
      random_snapshot(job, ($urandom_range(1) == 0) ? 0 : $urandom_range(15));
      random_cal(job);
      random_map(job);
      set_snaps(job, ($urandom_range(1) == 0) ? 0 : $urandom_range(7));
      add(job);
    end
    for (int n = 0; n < random_jobs / 2; n++) begin
      int l = $urandom_range(28, 4);
      int ly = $urandom_range(33 - l, 4);
      job = new_job($sformatf("random_two_d%0d_l%0d_ly%0d", n, l, ly), l,
                    $urandom_range(l > 16 ? 16 : l, 4), $urandom_range(4));
      set_snaps(job, $urandom_range(7));
      set_two_d(job, ly, $urandom_range(ly > 16 ? 16 : ly, 4));
      random_snapshot(job, ($urandom_range(1) == 0) ? 0 : $urandom_range(15));
      random_cal(job);
      random_map(job);
      add(job);
    end
    job = new_job("budget_m16_l32_n8", 32, 16, 0);
    set_snaps(job, 7);
    random_snapshot(job, 0);
    random_map(job);
    add(job);
    job = new_job("budget_m16_l32", 32, 16, 0);
    random_snapshot(job, 0);
    random_map(job);
    add(job);
  endfunction

  task automatic run_plan();
    int unsigned timeout;
    fork
      begin
        foreach (plan[n]) send(plan[n]);
      end
    join_none
    fork
      begin
        for (int n = 0; n < plan.size(); n++) receive();
      end
      begin
        timeout = 4000 * (plan.size() + 10);
        repeat (timeout) @(negedge clk);
        fail("timeout");
        $display("FAIL tb_front: %0d of %0d jobs finished", jobs_done, plan.size());
        $finish;
      end
    join_any
    disable fork;
    repeat (5) @(negedge clk);
  endtask

  initial begin
    int seed;
    int random_jobs;
    seed = 1;
    random_jobs = 60;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($value$plusargs("jobs=%d", random_jobs));
    if ($test$plusargs("no_model")) use_model = 1'b0;
    process::self().srandom(seed);
    jobq_ctx_valid = 1'b0;
    jobq_ctx = '0;
    jobq_abort = 1'b0;
    jac_ctx_ready = 1'b0;
    jac_drop = 1'b0;
    spec_arm0_stop = 1'b0;
    spec_pair_next = 1'b0;
    spec_pair_snap = '0;
    reg_chmap = '0;
    reg_load = '0;
    tb_rd_en = 1'b0;
    tb_rd_col = 1'b0;
    tb_rd_line = '0;
    tb_rd_half = 1'b0;
    tb_rd_keep_a = '0;
    tb_rd_keep_v = '0;
    reg_inject = '0;
    releases[0] = 0;
    releases[1] = 0;
    build_plan(random_jobs);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_plan();
    $display("M = 16, L = 32, N = 1: prep owns the job %0d cycles, cov %0d cycles %s",
             cycles_prep[cycles_prep.size()-1], cycles_cov[cycles_cov.size()-1],
             "with the handoff taken at once");
    $display("M = 16, L = 32, N = 8: prep owns the job %0d cycles, cov %0d cycles %s",
             cycles_prep[cycles_prep.size()-2], cycles_cov[cycles_cov.size()-2],
             "with the handoff taken at once");
    $display("%0d 2-D jobs with an arm 1 (%0d with unequal arm shifts), %0d pairing fills of %0d cycles at most",
             two_d_arms, two_d_apart, pair_fills, pair_fill_cycles);
    $display("arm 1 held by prep: %0d cycles at LY = 16, %0d at LY = 29",
             arm1_prep_cycles[16], arm1_prep_cycles[29]);
    $display("window fill after a pulse: %0d cycles at L = 32, %0d in the y layout at LY = 16, %0d at LY = 29",
             next_cycles[0][32], next_cycles[1][16], next_cycles[1][29]);
    expect_eq("buffer releases", releases[0] + releases[1], ok_in_jobs);
    expect_eq("saturation clears", sat_clears, ok_jobs);

    // reset in the middle of a job, with the next job offered from the first cycle after it
    for (int n = 0; n < 3; n++) begin
      job_t job;
      job = new_job($sformatf("cut%0d", n), 32, 16, 0);
      random_snapshot(job, 0);
      fork
        send(job);
      join_none
      repeat (20 + 150 * n) @(negedge clk);
      disable fork;
      rst_n = 1'b0;
      jobq_ctx_valid = 1'b0;
      jobq_abort = 1'b0;
      jac_ctx_ready = 1'b0;
      jac_drop = 1'b0;
      tb_rd_en = 1'b0;
      tb_rd_keep_a = '0;
      tb_rd_keep_v = '0;
      reg_inject = '0;
      pending.delete();
      two_d_open = 0;
      repeat (2) @(negedge clk);
      plan.delete();
      job = new_job($sformatf("after_cut%0d_a", n), 32 - n, 9 + n, n);
      random_snapshot(job, 2);
      random_map(job);
      add(job);
      job = new_job($sformatf("after_cut%0d_b", n), 24, 16, 2);
      random_snapshot(job, 0);
      add(job);
      jobq_ctx = '0;
      jobq_ctx[EJ_X_CODE_LSB+:EJ_CODE_W] = EJ_CODE_MALFORMED;
      jobq_ctx[EJ_X_TAG_LSB+:32] = 32'h0c07_0000 + n;
      jobq_ctx_valid = 1'b1;
      checks++;
      if (prep_ctx_ready || cov_ctx_ready) fail($sformatf("cut%0d: ready while in reset", n));
      rst_n = 1'b1;
      while (!prep_ctx_ready) @(negedge clk);
      @(negedge clk);
      jobq_ctx_valid = 1'b0;
      while (!cov_ctx_valid) @(negedge clk);
      expect_eq($sformatf("cut%0d: first job after reset", n), cov_ctx[EJ_X_TAG_LSB+:32],
                32'h0c07_0000 + n);
      expect_eq($sformatf("cut%0d: its code", n), cov_ctx[EJ_X_CODE_LSB+:EJ_CODE_W],
                EJ_CODE_MALFORMED);
      jac_ctx_ready = 1'b1;
      @(negedge clk);
      jac_ctx_ready = 1'b0;
      begin
        job_t cut_job;
        logic [EJ_INJ_W-1:0] unused_taken;
        cut_job = new_job($sformatf("cut%0d_malformed", n), 0, 0, 0);
        check_inject(cut_job, 1'b0, unused_taken);
        void'(window_log.pop_front());
      end
      jac_drop = 1'b1;
      @(negedge clk);
      jac_drop = 1'b0;
      run_plan();
    end
    $display("%0d jobs (%0d aborted in flight, %0d of them after a later window), %0d checks, %0d failures%s",
             jobs_done, aborted_mid, aborted_later, checks, errors,
             use_model ? "" : " (reference model not used)");
    if (errors == 0) $display("PASS tb_front");
    else $display("FAIL tb_front");
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1, "tb_front failed");
  end

endmodule
