// every compared field is widened to 64 bits on its way into check
/* verilator lint_off WIDTHEXPAND */
module ej_back_tb;

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  import "DPI-C" function void ej_dpi_back_nx(
    input int m,
    input int l,
    input int nx,
    input int kreq,
    input int flags,
    input int start,
    input int step,
    input int count,
    input int eig[16],
    input int idx[16],
    input int v[256],
    output int k,
    output int noise,
    output int eig_out[4],
    output int eigidx[4],
    output int angle[4],
    output int peakm[4],
    output int peake[4],
    output int flags_out
  );

  import "DPI-C" function void ej_dpi_back_arm(
    input int m,
    input int l,
    input int nx,
    input int kreq,
    input int alt_m,
    input int flags,
    input int start,
    input int step,
    input int count,
    input int eig[16],
    input int idx[16],
    input int v[256],
    output int k,
    output int noise,
    output int eig_out[4],
    output int eigidx[4],
    output int angle[4],
    output int peakm[4],
    output int peake[4],
    output int flags_out,
    output int found
  );

  localparam int TIMEOUT = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // chain ends driven by the testbench
  logic jac_ctx_valid = 1'b0;
  logic [EJ_CTX_W-1:0] jac_ctx = '0;
  logic [EJ_M_MAX*EJ_A_W-1:0] jac_eig = '0;
  logic [EJ_M_MAX*EJ_IDX_W-1:0] jac_eig_idx = '0;
  logic res_ctx_ready = 1'b0;
  logic jobq_abort = 1'b0;
  logic sat_clear = 1'b0;

  logic mdl_ctx_ready;
  logic mdl_ctx_valid;
  logic [EJ_CTX_W-1:0] mdl_ctx;
  logic mdl_own;
  logic spec_ctx_ready;
  logic spec_ctx_valid;
  logic [EJ_CTX_W-1:0] spec_ctx;
  logic spec_ctx_hold;
  logic spec_own;

  // lane requests
  logic mdl_rot_valid;
  logic [EJ_ROT_OP_W-1:0] mdl_rot_op;
  logic [EJ_ROT_TAG_W-1:0] mdl_rot_tag;
  logic [EJ_ROT_SHIFT_W-1:0] mdl_rot_shift;
  logic mdl_rot_vsat;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a0;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] mdl_rot_a1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b0;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b2;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] mdl_rot_b3;
  logic spec_rot_valid;
  logic [EJ_ROT_OP_W-1:0] spec_rot_op;
  logic [EJ_ROT_TAG_W-1:0] spec_rot_tag;
  logic [EJ_ROT_SHIFT_W-1:0] spec_rot_shift;
  logic spec_rot_vsat;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a0;
  logic [EJ_LANES*EJ_LANE_A_W-1:0] spec_rot_a1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b0;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b1;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b2;
  logic [EJ_LANES*EJ_LANE_B_W-1:0] spec_rot_b3;

  logic rot_valid;
  logic [EJ_ROT_TAG_W-1:0] rot_tag;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r0;
  logic [EJ_LANES*EJ_A_W-1:0] rot_r1;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc0;
  logic [EJ_LANES*EJ_ACC_W-1:0] rot_acc1;
  logic [EJ_SAT_W-1:0] rot_sat_count;

  // cordic requests
  logic spec_arm0_stop;
  logic spec_pair_next;
  logic [EJ_SNAP_IDX_W-1:0] spec_pair_snap;
  logic [EJ_CH_MAX*EJ_CPLX_W-1:0] window_data[EJ_SNAPS_MAX];
  logic [EJ_CH_MAX*EJ_CPLX_W-1:0] window = '0;
  logic window_valid = 1'b1;
  logic [EJ_SNAP_IDX_W-1:0] window_snap = '0;
  int window_wait = 0;
  logic spec_cor_valid;
  logic [EJ_COR_OP_W-1:0] spec_cor_op;
  logic [EJ_COR_TAG_W-1:0] spec_cor_tag;
  logic spec_cor_gain;
  logic [EJ_COR_W-1:0] spec_cor_x;
  logic [EJ_COR_W-1:0] spec_cor_y;
  logic [EJ_ANG_W-1:0] spec_cor_z;
  logic cor_valid;
  logic [EJ_COR_TAG_W-1:0] cor_tag;
  logic [EJ_COR_W-1:0] cor_x;
  logic [EJ_COR_W-1:0] cor_y;
  logic [EJ_ANG_W-1:0] cor_z;
  logic [EJ_COR_SHIFT_W-1:0] cor_shift;

  // matrix store, V written by the testbench
  logic spec_ms_v_rd_en;
  logic spec_ms_v_rd_col;
  logic [EJ_IDX_W-1:0] spec_ms_v_rd_line;
  logic spec_ms_v_rd_half;
  logic [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data;
  logic [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data;
  logic tb_v_wr_en = 1'b0;
  logic tb_a_wr_en = 1'b0;
  logic [EJ_IDX_W-1:0] tb_v_wr_line = '0;
  logic tb_v_wr_half = 1'b0;
  logic [EJ_BANKS*EJ_V_W-1:0] tb_v_wr_data = '0;
  logic [EJ_BANKS-1:0] spec_ms_v_rd_keep;
  logic ms_perr_valid;
  logic ms_perr_field;
  logic [2:0] ms_perr_bank;
  logic [EJ_BANK_ADDR_W-1:0] ms_perr_word;
  logic [EJ_MS_PHASE_W-1:0] ms_perr_phase;

  // result unit, with the write of each record completing in the next cycle
  logic res_ready;
  logic [EJ_RING_IDX_W-1:0] res_prod;
  logic res_rec_valid;
  logic [EJ_ADDR_W-1:0] res_rec_addr;
  logic [EJ_REC_W-1:0] res_rec_data;
  logic res_rec_done;
  logic res_wr_err;
  logic [EJ_RING_IDX_W-1:0] res_wr_err_index;
  logic rec_done_q = 1'b0;
  logic [EJ_REC_W-1:0] record;

  ej_mdl u_mdl (
      .clk(clk),
      .rst_n(rst_n),
      .jac_ctx_valid_i(jac_ctx_valid),
      .mdl_ctx_ready_o(mdl_ctx_ready),
      .jac_ctx_i(jac_ctx),
      .mdl_ctx_valid_o(mdl_ctx_valid),
      .spec_ctx_ready_i(spec_ctx_ready),
      .mdl_ctx_o(mdl_ctx),
      .mdl_own_o(mdl_own),
      .jobq_abort_i(jobq_abort),
      .jac_eig_i(jac_eig),
      .jac_eig_idx_i(jac_eig_idx),
      .mdl_rot_valid_o(mdl_rot_valid),
      .mdl_rot_op_o(mdl_rot_op),
      .mdl_rot_tag_o(mdl_rot_tag),
      .mdl_rot_shift_o(mdl_rot_shift),
      .mdl_rot_vsat_o(mdl_rot_vsat),
      .mdl_rot_a0_o(mdl_rot_a0),
      .mdl_rot_a1_o(mdl_rot_a1),
      .mdl_rot_b0_o(mdl_rot_b0),
      .mdl_rot_b1_o(mdl_rot_b1),
      .mdl_rot_b2_o(mdl_rot_b2),
      .mdl_rot_b3_o(mdl_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1)
  );

  ej_spec u_spec (
      .clk(clk),
      .rst_n(rst_n),
      .mdl_ctx_valid_i(mdl_ctx_valid),
      .spec_ctx_ready_o(spec_ctx_ready),
      .mdl_ctx_i(mdl_ctx),
      .spec_ctx_valid_o(spec_ctx_valid),
      .res_ctx_ready_i(res_ctx_ready & res_ready),
      .spec_ctx_o(spec_ctx),
      .spec_ctx_hold_o(spec_ctx_hold),
      .spec_own_o(spec_own),
      .jobq_abort_i(jobq_abort),
      .rot_sat_count_i(rot_sat_count),
      .spec_rot_valid_o(spec_rot_valid),
      .spec_rot_op_o(spec_rot_op),
      .spec_rot_tag_o(spec_rot_tag),
      .spec_rot_shift_o(spec_rot_shift),
      .spec_rot_vsat_o(spec_rot_vsat),
      .spec_rot_a0_o(spec_rot_a0),
      .spec_rot_a1_o(spec_rot_a1),
      .spec_rot_b0_o(spec_rot_b0),
      .spec_rot_b1_o(spec_rot_b1),
      .spec_rot_b2_o(spec_rot_b2),
      .spec_rot_b3_o(spec_rot_b3),
      .rot_valid_i(rot_valid),
      .rot_tag_i(rot_tag),
      .rot_r0_i(rot_r0),
      .rot_r1_i(rot_r1),
      .rot_acc0_i(rot_acc0),
      .rot_acc1_i(rot_acc1),
      .spec_cor_valid_o(spec_cor_valid),
      .spec_cor_op_o(spec_cor_op),
      .spec_cor_tag_o(spec_cor_tag),
      .spec_cor_gain_o(spec_cor_gain),
      .spec_cor_x_o(spec_cor_x),
      .spec_cor_y_o(spec_cor_y),
      .spec_cor_z_o(spec_cor_z),
      .cor_valid_i(cor_valid),
      .cor_tag_i(cor_tag),
      .cor_x_i(cor_x),
      .cor_y_i(cor_y),
      .cor_z_i(cor_z),
      .cor_shift_i(cor_shift),
      .spec_ms_v_rd_en_o(spec_ms_v_rd_en),
      .spec_ms_v_rd_col_o(spec_ms_v_rd_col),
      .spec_ms_v_rd_line_o(spec_ms_v_rd_line),
      .spec_ms_v_rd_half_o(spec_ms_v_rd_half),
      .ms_v_rd_data_i(ms_v_rd_data),
      .spec_ms_v_rd_keep_o(spec_ms_v_rd_keep),
      .ms_perr_valid_i(ms_perr_valid),
      .spec_arm0_stop_o(spec_arm0_stop),
      .spec_pair_next_o(spec_pair_next),
      .spec_pair_snap_o(spec_pair_snap),
      .prep_snap_i(window),
      .prep_snap_valid_i(window_valid)
  );

  // cycles of the pairing phase
  int pair_cycles = 0;

  always @(posedge clk) begin
    if (u_spec.u_pair.spec_state_q != 0) pair_cycles++;
  end

  // pairing window, refilled a few cycles after each request as prep does
  always @(posedge clk) begin
    if (spec_pair_next) begin
      window_valid <= 1'b0;
      window_snap <= spec_pair_snap;
      window_wait <= 6;
    end else if (window_wait > 0) begin
      window_wait <= window_wait - 1;
      if (window_wait == 1) begin
        window <= window_data[window_snap];
        window_valid <= 1'b1;
      end
    end
  end

  ej_res u_res (
      .clk(clk),
      .rst_n(rst_n),
      .spec_ctx_valid_i(spec_ctx_valid & res_ctx_ready),
      .res_ctx_ready_o(res_ready),
      .spec_ctx_i(spec_ctx),
      .spec_ctx_hold_i(spec_ctx_hold),
      .reg_res_base_i(40'h00_0001_0000),
      .reg_res_size_i(11'd16),
      .reg_res_cons_i(res_prod),
      .reg_ring_clear_i(1'b0),
      .res_prod_o(res_prod),
      .res_rec_valid_o(res_rec_valid),
      .dma_rec_ready_i(1'b1),
      .res_rec_addr_o(res_rec_addr),
      .res_rec_data_o(res_rec_data),
      .dma_rec_done_valid_i(rec_done_q),
      .dma_rec_done_err_i(1'b0),
      .res_rec_done_o(res_rec_done),
      .res_wr_err_o(res_wr_err),
      .res_wr_err_index_o(res_wr_err_index)
  );

  always @(posedge clk) begin
    rec_done_q <= res_rec_valid;
    if (res_rec_valid) record <= res_rec_data;
  end

  // owner multiplexers, as at the top level
  ej_rot u_rot (
      .clk(clk),
      .rst_n(rst_n),
      .rot_valid_i((mdl_own & mdl_rot_valid) | (spec_own & spec_rot_valid)),
      .rot_op_i(({EJ_ROT_OP_W{mdl_own}} & mdl_rot_op) | ({EJ_ROT_OP_W{spec_own}} & spec_rot_op)),
      .rot_tag_i(({EJ_ROT_TAG_W{mdl_own}} & mdl_rot_tag) |
                 ({EJ_ROT_TAG_W{spec_own}} & spec_rot_tag)),
      .rot_shift_i(({EJ_ROT_SHIFT_W{mdl_own}} & mdl_rot_shift) |
                   ({EJ_ROT_SHIFT_W{spec_own}} & spec_rot_shift)),
      .rot_vsat_i((mdl_own & mdl_rot_vsat) | (spec_own & spec_rot_vsat)),
      .rot_a0_i(({EJ_LANES * EJ_LANE_A_W{mdl_own}} & mdl_rot_a0) |
                ({EJ_LANES * EJ_LANE_A_W{spec_own}} & spec_rot_a0)),
      .rot_a1_i(({EJ_LANES * EJ_LANE_A_W{mdl_own}} & mdl_rot_a1) |
                ({EJ_LANES * EJ_LANE_A_W{spec_own}} & spec_rot_a1)),
      .rot_b0_i(({EJ_LANES * EJ_LANE_B_W{mdl_own}} & mdl_rot_b0) |
                ({EJ_LANES * EJ_LANE_B_W{spec_own}} & spec_rot_b0)),
      .rot_b1_i(({EJ_LANES * EJ_LANE_B_W{mdl_own}} & mdl_rot_b1) |
                ({EJ_LANES * EJ_LANE_B_W{spec_own}} & spec_rot_b1)),
      .rot_b2_i(({EJ_LANES * EJ_LANE_B_W{mdl_own}} & mdl_rot_b2) |
                ({EJ_LANES * EJ_LANE_B_W{spec_own}} & spec_rot_b2)),
      .rot_b3_i(({EJ_LANES * EJ_LANE_B_W{mdl_own}} & mdl_rot_b3) |
                ({EJ_LANES * EJ_LANE_B_W{spec_own}} & spec_rot_b3)),
      .rot_sat_clear_i(sat_clear),
      .rot_valid_o(rot_valid),
      .rot_tag_o(rot_tag),
      .rot_r0_o(rot_r0),
      .rot_r1_o(rot_r1),
      .rot_acc0_o(rot_acc0),
      .rot_acc1_o(rot_acc1),
      .rot_sat_count_o(rot_sat_count)
  );

  ej_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .cor_valid_i(spec_own & spec_cor_valid),
      .cor_op_i({EJ_COR_OP_W{spec_own}} & spec_cor_op),
      .cor_tag_i({EJ_COR_TAG_W{spec_own}} & spec_cor_tag),
      .cor_gain_i(spec_own & spec_cor_gain),
      .cor_x_i({EJ_COR_W{spec_own}} & spec_cor_x),
      .cor_y_i({EJ_COR_W{spec_own}} & spec_cor_y),
      .cor_z_i({EJ_ANG_W{spec_own}} & spec_cor_z),
      .cor_valid_o(cor_valid),
      .cor_tag_o(cor_tag),
      .cor_x_o(cor_x),
      .cor_y_o(cor_y),
      .cor_z_o(cor_z),
      .cor_shift_o(cor_shift)
  );

  ej_mstore u_mstore (
      .clk(clk),
      .rst_n(rst_n),
      .ms_a_rd_en_i(1'b0),
      .ms_a_rd_col_i(1'b0),
      .ms_a_rd_line_i('0),
      .ms_a_rd_half_i(1'b0),
      .ms_a_rd_data_o(ms_a_rd_data),
      .ms_a_wr_en_i(tb_a_wr_en),
      .ms_a_wr_col_i(1'b0),
      .ms_a_wr_line_i(tb_v_wr_line),
      .ms_a_wr_half_i(tb_v_wr_half),
      .ms_a_wr_mask_i({EJ_BANKS{1'b1}}),
      .ms_a_wr_data_i('0),
      .ms_v_rd_en_i(spec_own & spec_ms_v_rd_en),
      .ms_v_rd_col_i(spec_own & spec_ms_v_rd_col),
      .ms_v_rd_line_i({EJ_IDX_W{spec_own}} & spec_ms_v_rd_line),
      .ms_v_rd_half_i(spec_own & spec_ms_v_rd_half),
      .ms_v_rd_data_o(ms_v_rd_data),
      .ms_v_wr_en_i(tb_v_wr_en),
      .ms_v_wr_col_i(1'b0),
      .ms_v_wr_line_i(tb_v_wr_line),
      .ms_v_wr_half_i(tb_v_wr_half),
      .ms_v_wr_mask_i({EJ_BANKS{1'b1}}),
      .ms_v_wr_data_i(tb_v_wr_data),
      .ms_a_rd_keep_i({EJ_BANKS{1'b0}}),
      .ms_a_rd_off_i(1'b0),
      .ms_v_rd_keep_i({EJ_BANKS{spec_own}} & spec_ms_v_rd_keep),
      .ms_v_rd_phase_i('0),
      .ms_a_wr_inject_i(1'b0),
      .ms_v_wr_inject_i(1'b0),
      .ms_perr_valid_o(ms_perr_valid),
      .ms_perr_field_o(ms_perr_field),
      .ms_perr_bank_o(ms_perr_bank),
      .ms_perr_word_o(ms_perr_word),
      .ms_perr_phase_o(ms_perr_phase)
  );

  // V elements whose stored word the testbench has corrupted since V was last written
  bit v_flipped[16][16];

  // Spec decides on a report EJ_MS_LAT + 1 cycles after its read, so every report
  // of the store is compared with the one expected from the corrupted elements.
  logic [EJ_MS_LAT:0] perr_want_q = '0;
  int perr_reads = 0;
  int perr_mismatches = 0;

  always @(posedge clk) begin
    logic hit;
    hit = 1'b0;
    if (spec_own && spec_ms_v_rd_en) begin
      for (int t = 0; t < EJ_BANKS; t++) begin
        if (spec_ms_v_rd_keep[t] && v_flipped[8*spec_ms_v_rd_half+t][spec_ms_v_rd_line]) hit = 1'b1;
      end
    end
    perr_want_q <= {perr_want_q[EJ_MS_LAT-1:0], hit};
    if (rst_n && ms_perr_valid) perr_reads++;
    if (rst_n && ms_perr_valid != perr_want_q[EJ_MS_LAT]) perr_mismatches++;
  end

  // Inverts one stored bit of V element (row, col) in its bank macro. The map
  // checker expects every read to return the last write, so its V rule is off
  // until V is written again.
  task automatic flip_v(input int row, input int col, input int bit_index);
    logic [4:0] word;
    logic [5:0] where;
    $assertoff(0, ej_back_tb.u_mstore.u_mstore_map_chk.v_read_returns_write);
    word = 5'(2 * row + col / 8);
    where = 6'(EJ_A_W + bit_index);
    case ((row + col) % EJ_BANKS)
      0: u_mstore.g_bank[0].u_ram.g_small.u_rf.flip_bit(word, where);
      1: u_mstore.g_bank[1].u_ram.g_small.u_rf.flip_bit(word, where);
      2: u_mstore.g_bank[2].u_ram.g_small.u_rf.flip_bit(word, where);
      3: u_mstore.g_bank[3].u_ram.g_small.u_rf.flip_bit(word, where);
      4: u_mstore.g_bank[4].u_ram.g_small.u_rf.flip_bit(word, where);
      5: u_mstore.g_bank[5].u_ram.g_small.u_rf.flip_bit(word, where);
      6: u_mstore.g_bank[6].u_ram.g_small.u_rf.flip_bit(word, where);
      default: u_mstore.g_bank[7].u_ram.g_small.u_rf.flip_bit(word, where);
    endcase
    v_flipped[row][col] = 1'b1;
  endtask

  // job image
  string name;
  int job_m;
  int job_l;
  int job_nx;
  int job_kreq;
  int job_flag;
  int job_start;
  int job_step;
  int job_count;
  int job_eig[16];
  int job_idx[16];
  int job_v[256];

  // expected fields
  int exp_k;
  int exp_noise;
  int exp_eig[4];
  int exp_eigidx[4];
  int exp_angle[4];
  int exp_peakm[4];
  int exp_peake[4];
  int exp_flag;
  int ref_k;
  int ref_noise;

  int checks = 0;
  int failures = 0;
  int seed = 1;
  int backpressure = 1;
  int jobs_run = 0;
  int capped_jobs = 0;
  int arm_found;
  int spec_cycles;
  int mdl_cycles;

  task automatic check(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      failures++;
      $display("FAIL %s %s: got %0d, expected %0d", name, what, got, want);
    end
  endtask

  task automatic write_v();
    for (int row = 0; row < 16; row++) begin
      for (int half = 0; half < 2; half++) begin
        // A of the word first, because a V read also checks A's parity bit
        @(negedge clk);
        tb_v_wr_en   = 1'b0;
        tb_a_wr_en   = 1'b1;
        tb_v_wr_line = row[EJ_IDX_W-1:0];
        tb_v_wr_half = half[0];
        @(negedge clk);
        tb_a_wr_en   = 1'b0;
        tb_v_wr_en   = 1'b1;
        for (int t = 0; t < 8; t++) begin
          tb_v_wr_data[t*EJ_V_W+:EJ_V_W] = job_v[16*row+8*half+t][EJ_V_W-1:0];
        end
      end
    end
    @(negedge clk);
    tb_v_wr_en = 1'b0;
    foreach (v_flipped[r, c]) v_flipped[r][c] = 1'b0;
    $asserton(0, ej_back_tb.u_mstore.u_mstore_map_chk.v_read_returns_write);
  endtask

  function automatic logic [EJ_CTX_W-1:0] make_ctx(input int tag, input int code);
    logic [EJ_CTX_W-1:0] ctx = '0;
    ctx[EJ_X_TAG_LSB+:32] = tag;
    ctx[EJ_X_L_LSB+:EJ_L_W] = job_l[EJ_L_W-1:0];
    ctx[EJ_X_M_LSB+:EJ_M_W] = job_m[EJ_M_W-1:0];
    ctx[EJ_X_NX_LSB+:EJ_SNAP_IDX_W] = job_nx[EJ_SNAP_IDX_W-1:0];
    ctx[EJ_X_KREQ_LSB+:EJ_K_W] = job_kreq[EJ_K_W-1:0];
    ctx[EJ_X_START_LSB+:EJ_Q15_W] = job_start[EJ_Q15_W-1:0];
    ctx[EJ_X_STEP_LSB+:EJ_Q15_W] = job_step[EJ_Q15_W-1:0];
    ctx[EJ_X_COUNT_LSB+:EJ_BIN_W] = job_count[EJ_BIN_W-1:0];
    ctx[EJ_X_CODE_LSB+:EJ_CODE_W] = code[EJ_CODE_W-1:0];
    ctx[EJ_X_FLAG_LSB+:EJ_FLAG_W] = job_flag[EJ_FLAG_W-1:0];
    ctx[EJ_X_EXP_LSB+:EJ_EXP_W] = 8'h5a;
    ctx[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W] = 4'd6;
    return ctx;
  endfunction

  // runs one job through both units; abort_at > 0 raises the abort that many cycles into spec,
  // and abort_at < 0 raises it while mdl offers its context
  task automatic run_job(input logic [EJ_CTX_W-1:0] ctx_in, input int abort_at,
                         input bit abort_in_mdl, output logic [EJ_CTX_W-1:0] ctx_out);
    int cycles = 0;
    int spec_start = 0;
    bit spec_seen = 1'b0;
    bit done = 1'b0;
    bit in_fire = 1'b0;
    for (int r = 0; r < 16; r++) begin
      jac_eig[r*EJ_A_W+:EJ_A_W] = job_eig[r][EJ_A_W-1:0];
      jac_eig_idx[r*EJ_IDX_W+:EJ_IDX_W] = job_idx[r][EJ_IDX_W-1:0];
    end
    @(negedge clk);
    sat_clear = 1'b1;
    @(negedge clk);
    sat_clear = 1'b0;
    jac_ctx = ctx_in;
    jac_ctx_valid = 1'b1;
    jobq_abort = abort_in_mdl;
    while (!done) begin
      res_ctx_ready = (backpressure == 0) || ($urandom_range(0, 3) != 0);

      // handshakes that complete at the coming edge
      in_fire = jac_ctx_valid && mdl_ctx_ready;
      if (mdl_ctx_valid && spec_ctx_ready && !spec_seen) begin
        spec_seen  = 1'b1;
        spec_start = cycles;
        mdl_cycles = cycles;
      end
      if ((abort_at < 0) && mdl_ctx_valid) begin
        jobq_abort = 1'b1;
      end
      if (spec_seen && (abort_at > 0) && (cycles - spec_start == abort_at)) begin
        jobq_abort = 1'b1;
      end
      if (spec_ctx_valid && res_ctx_ready && res_ready) begin
        ctx_out = spec_ctx;
        spec_cycles = cycles - spec_start;
        done = 1'b1;
      end
      if (cycles > TIMEOUT) begin
        $display("FAIL %s: timeout", name);
        failures++;
        done = 1'b1;
        ctx_out = '0;
      end

      @(negedge clk);
      cycles++;
      if (in_fire) begin
        jac_ctx_valid = 1'b0;
      end
    end
    @(negedge clk);
    jobq_abort = 1'b0;
    res_ctx_ready = 1'b0;
    jac_ctx_valid = 1'b0;
  endtask

  task automatic check_fields(input logic [EJ_CTX_W-1:0] ctx, input logic [EJ_CTX_W-1:0] ctx_in);
    logic [EJ_CTX_W-1:0] other;
    logic [EJ_CTX_W-1:0] other_in;
    check("code", ctx[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_OK);
    check("k", ctx[EJ_X_K_LSB+:EJ_K_W], exp_k);
    check("noise", ctx[EJ_X_NOISE_LSB+:EJ_NOISE_W], exp_noise);
    for (int s = 0; s < 4; s++) begin
      check($sformatf("eig[%0d]", s), $signed(ctx[EJ_X_EIG_LSB+s*EJ_A_W+:EJ_A_W]), exp_eig[s]);
      check($sformatf("eigidx[%0d]", s), ctx[EJ_X_EIGIDX_LSB+s*EJ_IDX_W+:EJ_IDX_W], exp_eigidx[s]);
      check($sformatf("angle[%0d]", s), $signed(ctx[EJ_X_ANGLE_LSB+s*EJ_Q15_W+:EJ_Q15_W]),
            exp_angle[s]);
      check($sformatf("peakm[%0d]", s), ctx[EJ_X_PEAKM_LSB+s*EJ_PEAK_W+:EJ_PEAK_W], exp_peakm[s]);
      check($sformatf("peake[%0d]", s), $signed(ctx[EJ_X_PEAKE_LSB+s*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W]),
            exp_peake[s]);
    end
    check("flag", ctx[EJ_X_FLAG_LSB+:EJ_FLAG_W], exp_flag);
    check("sat", ctx[EJ_X_SAT_LSB+:EJ_SAT_W], 0);

    // every field that neither unit writes passes unchanged
    other = ctx;
    other_in = ctx_in;
    other[EJ_CTX_W-1:EJ_X_K_LSB] = '0;
    other_in[EJ_CTX_W-1:EJ_X_K_LSB] = '0;
    other[EJ_X_FLAG_LSB+:EJ_FLAG_W] = '0;
    other_in[EJ_X_FLAG_LSB+:EJ_FLAG_W] = '0;
    check("pass-through fields", longint'(other != other_in), 0);
  endtask

  // a record whose code is not OK holds the tag and the code and nothing else
  task automatic check_bare_record(input string what, input int tag, input int code);
    logic [EJ_REC_W-1:0] want;
    want = '0;
    want[EJ_R_TAG_LSB+:32] = tag;
    want[EJ_R_STATUS_LSB+EJ_ST_CODE_LSB+:EJ_CODE_W] = code[EJ_CODE_W-1:0];
    check({what, " record code"}, record[EJ_R_STATUS_LSB+EJ_ST_CODE_LSB+:EJ_CODE_W], code);
    check({what, " record holds only tag and code"}, longint'(record != want), 0);
  endtask

  // corrupts one V element before spec loads its column, then expects STORE_ERROR or a normal job
  task automatic store_error_job(input string what, input logic [EJ_CTX_W-1:0] ctx_in, input int row,
                                 input int col, input int bit_index, input bit error);
    logic [EJ_CTX_W-1:0] ctx_out;
    int reads;
    write_v();
    flip_v(row, col, bit_index);
    reads = perr_reads;
    run_job(ctx_in, 0, 1'b0, ctx_out);
    $display("INFO %s, element (%0d, %0d): code %0d, %0d parity reports, spec %0d cycles", what, row,
             col, ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], perr_reads - reads, spec_cycles);
    check({what, ": parity reports"}, longint'(perr_reads != reads), longint'(error));
    if (error) begin
      check({what, ": code"}, ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_STORE_ERROR);
      check({what, ": job ends within the first bin"}, longint'(spec_cycles < 100), 1);
      check_bare_record(what, int'(ctx_in[EJ_X_TAG_LSB+:32]), EJ_CODE_STORE_ERROR);
    end else begin
      check_fields(ctx_out, ctx_in);
    end
  endtask

  task automatic show(input logic [EJ_CTX_W-1:0] ctx);
    int angle[4];
    int mant [4];
    int expo [4];
    for (int s = 0; s < 4; s++) begin
      angle[s] = int'($signed(ctx[EJ_X_ANGLE_LSB+s*EJ_Q15_W+:EJ_Q15_W]));
      mant[s]  = int'(ctx[EJ_X_PEAKM_LSB+s*EJ_PEAK_W+:EJ_PEAK_W]);
      expo[s]  = int'($signed(ctx[EJ_X_PEAKE_LSB+s*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W]));
    end
    $display(
        "INFO %s: m %0d nx %0d k %0d noise %0d flag %0d, angle/peak %0d/%h^%0d %0d/%h^%0d %0d/%h^%0d %0d/%h^%0d, spec %0d cycles",
        name, job_m, job_nx, ctx[EJ_X_K_LSB+:EJ_K_W], ctx[EJ_X_NOISE_LSB+:EJ_NOISE_W],
        ctx[EJ_X_FLAG_LSB+:EJ_FLAG_W], angle[0], mant[0], expo[0], angle[1], mant[1], expo[1],
        angle[2], mant[2], expo[2], angle[3], mant[3], expo[3], spec_cycles);
  endtask

  // distance of two sine codes on the circle
  function automatic int circ(input int a, input int b);
    int d = (a - b) & 16'hffff;
    return (d > 32767) ? 65536 - d : d;
  endfunction

  task automatic check_directed(input logic [EJ_CTX_W-1:0] ctx);
    int k = ctx[EJ_X_K_LSB+:EJ_K_W];
    int a0 = $signed(ctx[EJ_X_ANGLE_LSB+:EJ_Q15_W]);
    int a1 = $signed(ctx[EJ_X_ANGLE_LSB+EJ_Q15_W+:EJ_Q15_W]);
    if (name == "vertex") begin
      check("vertex peakm", ctx[EJ_X_PEAKM_LSB+:EJ_PEAK_W], 16'hffff);
      check("vertex peake", ctx[EJ_X_PEAKE_LSB+:EJ_PEAK_EXP_W], 49);
    end
    // bins 17 and 18 hold the same D, so bin 17 is the minimum and its vertex lies half a bin up
    if (name == "plateau") begin
      check("plateau: one peak", k, 1);
      check("plateau: angle half a bin above bin 17", a0, job_start + 17 * job_step + job_step / 2);
    end
    if (name == "flat") begin
      check("flat: one minimum at the first bin", ctx[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS], 1);
      check("flat: first bin angle", a0, -16384);
    end
    if (name == "flat_wrap") begin
      check("flat circle: no minimum", ctx[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS], 1);
      check("flat circle: no peak", ctx[EJ_X_PEAKM_LSB+:EJ_PEAK_W], 0);
    end
    if (name == "review_rank") begin
      check("rank-limited k", k, 1);
    end
    // four real vectors leave the noise eigenvalues spread, so only the null space is ruled out
    if (name == "review_rank_l17") begin
      check("rank-limited k", longint'(k <= 2), 1);
    end
    if (name == "review_wrap_k2") begin
      check("wrap source found once", longint'((circ(a0, 32640) <= 256) + (circ(a1, 32640) <= 256)),
            1);
      check("weak source kept", longint'((circ(a0, 9830) <= 256) || (circ(a1, 9830) <= 256)), 1);
    end
    if (name == "review_wrap_k1") begin
      check("wrap source refined", longint'(circ(a0, 32640) < 64), 1);
    end
    if (name == "budget") begin
      $display("INFO budget job: mdl %0d cycles, spec %0d cycles", mdl_cycles, spec_cycles);
    end
  endtask

  // one job line of a case file into the job image
  task automatic read_job(input int fd);
    int code;
    code = $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d %d %d",
        name,
        job_m,
        job_l,
        job_nx,
        job_kreq,
        job_flag,
        job_start,
        job_step,
        job_count,
        ref_k,
        ref_noise
    );
    check("case line fields", code, 11);
    for (int r = 0; r < 16; r++) code = $fscanf(fd, "%d", job_eig[r]);
    for (int r = 0; r < 16; r++) code = $fscanf(fd, "%d", job_idx[r]);
    for (int r = 0; r < 256; r++) code = $fscanf(fd, "%d", job_v[r]);
  endtask

  // job image kept in a queue while the other arm runs
  function automatic void save_job(ref int image[$]);
    image = {job_m, job_l, job_nx, job_kreq, job_flag, job_start, job_step, job_count};
    for (int r = 0; r < 16; r++) image.push_back(job_eig[r]);
    for (int r = 0; r < 16; r++) image.push_back(job_idx[r]);
    for (int r = 0; r < 256; r++) image.push_back(job_v[r]);
  endfunction

  function automatic void load_job(ref int image[$]);
    {job_m, job_l, job_nx, job_kreq, job_flag, job_start, job_step, job_count} = {
      image[0], image[1], image[2], image[3], image[4], image[5], image[6], image[7]
    };
    for (int r = 0; r < 16; r++) job_eig[r] = image[8+r];
    for (int r = 0; r < 16; r++) job_idx[r] = image[24+r];
    for (int r = 0; r < 256; r++) job_v[r] = image[40+r];
  endfunction

  // 2-D job: arm 0, then arm 1 with its pairing, against the pairing reference of the case script
  task automatic run_pairs(input string path);
    int fd;
    int cases;
    int code;
    string pair_name;
    int pair_l;
    int pair_ly;
    int pair_nx;
    int job_exp;
    int want_k;
    int want_fewer;
    int want_weak;
    int want[4][4];
    int part_re;
    int part_im;
    int full_cycles;
    int arm0_job[$];
    int arm1_job[$];
    logic [EJ_CTX_W-1:0] ctx_arm0;
    logic [EJ_CTX_W-1:0] ctx_arm1;
    logic [EJ_CTX_W-1:0] ctx_out;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      failures++;
      return;
    end
    code = $fscanf(fd, "%d", cases);
    check("pairing cases", longint'(cases > 0), 1);
    for (int c = 0; c < cases; c++) begin
      code = $fscanf(fd, "%s %d %d %d %d", pair_name, pair_l, pair_ly, pair_nx, job_exp);
      read_job(fd);
      save_job(arm0_job);
      read_job(fd);
      save_job(arm1_job);
      for (int n = 0; n < EJ_SNAPS_MAX; n++) window_data[n] = '0;
      for (int n = 0; n <= pair_nx; n++) begin
        for (int ch = 0; ch < EJ_CH_MAX; ch++) begin
          code = $fscanf(fd, "%d %d", part_re, part_im);
          window_data[n][ch*EJ_CPLX_W+:EJ_CPLX_W] = {part_im[EJ_SNAP_W-1:0], part_re[EJ_SNAP_W-1:0]};
        end
      end
      code = $fscanf(fd, "%d %d %d", want_k, want_fewer, want_weak);
      for (int s = 0; s < 4; s++) begin
        for (int f = 0; f < 4; f++) code = $fscanf(fd, "%d", want[s][f]);
      end

      // arm 1 carries the x arm in the ALT fields, and arm 0 the y arm
      load_job(arm1_job);
      ctx_arm1 = make_ctx(1000 + c, EJ_CODE_OK);
      load_job(arm0_job);
      ctx_arm0 = make_ctx(1000 + c, EJ_CODE_OK);
      ctx_arm0[EJ_X_ALT_L_LSB+:EJ_L_W] = ctx_arm1[EJ_X_L_LSB+:EJ_L_W];
      ctx_arm0[EJ_X_ALT_M_LSB+:EJ_M_W] = ctx_arm1[EJ_X_M_LSB+:EJ_M_W];
      ctx_arm0[EJ_X_ALT_START_LSB+:EJ_Q15_W] = ctx_arm1[EJ_X_START_LSB+:EJ_Q15_W];
      ctx_arm0[EJ_X_ALT_STEP_LSB+:EJ_Q15_W] = ctx_arm1[EJ_X_STEP_LSB+:EJ_Q15_W];
      ctx_arm0[EJ_X_JOB_EXP_LSB+:EJ_EXP_W] = job_exp[EJ_EXP_W-1:0];
      ctx_arm1[EJ_X_ARM_LSB] = 1'b1;
      ctx_arm1[EJ_X_ALT_L_LSB+:EJ_L_W] = ctx_arm0[EJ_X_L_LSB+:EJ_L_W];
      ctx_arm1[EJ_X_ALT_M_LSB+:EJ_M_W] = ctx_arm0[EJ_X_M_LSB+:EJ_M_W];
      ctx_arm1[EJ_X_ALT_START_LSB+:EJ_Q15_W] = ctx_arm0[EJ_X_START_LSB+:EJ_Q15_W];
      ctx_arm1[EJ_X_ALT_STEP_LSB+:EJ_Q15_W] = ctx_arm0[EJ_X_STEP_LSB+:EJ_Q15_W];
      ctx_arm1[EJ_X_JOB_EXP_LSB+:EJ_EXP_W] = job_exp[EJ_EXP_W-1:0];
      check("arm lengths of the case", longint'(ctx_arm0[EJ_X_L_LSB+:EJ_L_W] == pair_l &&
                                                ctx_arm1[EJ_X_L_LSB+:EJ_L_W] == pair_ly), 1);

      // arm 0: the fields of a 1-D job, and no stop
      name = {pair_name, " arm 0"};
      ej_dpi_back_arm(job_m, job_l, job_nx, job_kreq, ctx_arm0[EJ_X_ALT_M_LSB+:EJ_M_W], job_flag,
                      job_start, job_step, job_count, job_eig, job_idx, job_v, exp_k, exp_noise,
                      exp_eig, exp_eigidx, exp_angle, exp_peakm, exp_peake, exp_flag, arm_found);
      write_v();
      run_job(ctx_arm0, 0, 1'b0, ctx_out);
      show(ctx_out);
      check_fields(ctx_out, ctx_arm0);
      check("arm 0 does not stop the job", spec_arm0_stop, 0);

      // arm 1: the y scan, then the pairs in place of its peaks
      name = {pair_name, " arm 1"};
      load_job(arm1_job);
      ej_dpi_back_arm(job_m, job_l, job_nx, job_kreq, ctx_arm1[EJ_X_ALT_M_LSB+:EJ_M_W], job_flag,
                      job_start, job_step, job_count, job_eig, job_idx, job_v, exp_k, exp_noise,
                      exp_eig, exp_eigidx, exp_angle, exp_peakm, exp_peake, exp_flag, arm_found);
      write_v();
      pair_cycles = 0;
      run_job(ctx_arm1, 0, 1'b0, ctx_out);
      full_cycles = spec_cycles;
      $display("INFO %s: %0d pairs, fewer %0d, weak %0d, spec %0d cycles, pairing %0d cycles",
               name, ctx_out[EJ_X_K_LSB+:EJ_K_W], ctx_out[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS],
               ctx_out[EJ_X_WEAK_PAIR_LSB], spec_cycles, pair_cycles);
      check("code", ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_OK);
      check("pairs", ctx_out[EJ_X_K_LSB+:EJ_K_W], want_k);
      check("noise", ctx_out[EJ_X_NOISE_LSB+:EJ_NOISE_W], exp_noise);
      check("fewer peaks", ctx_out[EJ_X_FLAG_LSB+EJ_FLAG_FEWER_PEAKS],
            exp_flag[EJ_FLAG_FEWER_PEAKS] | want_fewer);
      check("weak pair", ctx_out[EJ_X_WEAK_PAIR_LSB], want_weak);
      for (int s = 0; s < 4; s++) begin
        check($sformatf("u[%0d]", s), $signed(ctx_out[EJ_X_ANGLE_LSB+s*EJ_Q15_W+:EJ_Q15_W]),
              want[s][0]);
        check($sformatf("v[%0d]", s), $signed(ctx_out[EJ_X_ANGLE_Y_LSB+s*EJ_Q15_W+:EJ_Q15_W]),
              want[s][1]);
        check($sformatf("power mantissa[%0d]", s),
              ctx_out[EJ_X_PEAKM_LSB+s*EJ_PEAK_W+:EJ_PEAK_W], want[s][2]);
        check($sformatf("power exponent[%0d]", s),
              $signed(ctx_out[EJ_X_PEAKE_LSB+s*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W]), want[s][3]);
      end
      jobs_run += 2;

      // an abort in the pairing of a job of several snapshots ends it at the next window
      if (pair_nx > 0 && want_k > 0) begin
        name = {pair_name, " abort in pairing"};
        run_job(ctx_arm1, full_cycles - 200, 1'b0, ctx_out);
        check("code", ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_ABORTED);
        check("no pairs", ctx_out[EJ_X_ANGLE_LSB+:4*EJ_Q15_W], 0);
        check("no v", ctx_out[EJ_X_ANGLE_Y_LSB+:4*EJ_Q15_W], 0);
        check("no powers", ctx_out[EJ_X_PEAKM_LSB+:4*EJ_PEAK_W], 0);
        check("no weak pair", ctx_out[EJ_X_WEAK_PAIR_LSB], 0);
        check("abort latency", longint'(spec_cycles < full_cycles - 200 + 250), 1);
        $display("INFO %s: ends %0d cycles after the abort", name, spec_cycles - full_cycles + 200);
      end
    end
    $fclose(fd);
  endtask

  initial begin
    int fd;
    int jobs;
    int code;
    logic [EJ_CTX_W-1:0] ctx_in;
    logic [EJ_CTX_W-1:0] ctx_out;
    string cases;
    string pairs;
    bit parity_done;
    bit unkept_done;
    int unread_col;
    bit signal_col;

    cases = "cases.txt";
    parity_done = 1'b0;
    unkept_done = 1'b0;
    unread_col = -1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%s", cases));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($urandom(seed));

    fd = $fopen(cases, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", cases);
      $finish;
    end
    code = $fscanf(fd, "%d", jobs);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int j = 0; j < jobs; j++) begin
      code = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d",
          name,
          job_m,
          job_l,
          job_nx,
          job_kreq,
          job_flag,
          job_start,
          job_step,
          job_count,
          ref_k,
          ref_noise
      );
      check("case line fields", code, 11);
      for (int r = 0; r < 16; r++) code = $fscanf(fd, "%d", job_eig[r]);
      for (int r = 0; r < 16; r++) code = $fscanf(fd, "%d", job_idx[r]);
      for (int r = 0; r < 256; r++) code = $fscanf(fd, "%d", job_v[r]);

      ej_dpi_back_nx(job_m, job_l, job_nx, job_kreq, job_flag, job_start, job_step, job_count,
                     job_eig, job_idx, job_v, exp_k, exp_noise, exp_eig, exp_eigidx, exp_angle,
                     exp_peakm, exp_peake, exp_flag);
      write_v();
      ctx_in = make_ctx(j, EJ_CODE_OK);
      run_job(ctx_in, 0, 1'b0, ctx_out);
      show(ctx_out);
      check_fields(ctx_out, ctx_in);
      check("k against the mdl reference", ctx_out[EJ_X_K_LSB+:EJ_K_W], ref_k);
      check("noise against the mdl reference", ctx_out[EJ_X_NOISE_LSB+:EJ_NOISE_W], ref_noise);
      check_directed(ctx_out);
      check("record code", record[EJ_R_STATUS_LSB+EJ_ST_CODE_LSB+:EJ_CODE_W], EJ_CODE_OK);
      check("record tag", record[EJ_R_TAG_LSB+:32], j);
      jobs_run++;

      // the first job is also run aborted in mdl, in spec, and with an error code
      if (j == 0) begin
        run_job(ctx_in, 0, 1'b1, ctx_out);
        check("abort in mdl code", ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_ABORTED);
        check("abort in mdl k", ctx_out[EJ_X_K_LSB+:EJ_K_W], 0);
        check("abort in mdl angle", ctx_out[EJ_X_ANGLE_LSB+:EJ_Q15_W], 0);
        check_bare_record("abort in mdl", j, EJ_CODE_ABORTED);
        run_job(ctx_in, 200, 1'b0, ctx_out);
        check("abort in spec code", ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_ABORTED);
        check("abort in spec k", ctx_out[EJ_X_K_LSB+:EJ_K_W], exp_k);
        check("abort in spec angle", ctx_out[EJ_X_ANGLE_LSB+:4*EJ_Q15_W], 0);
        check("abort in spec peak", ctx_out[EJ_X_PEAKM_LSB+:4*EJ_PEAK_W], 0);
        check("abort in spec flag", ctx_out[EJ_X_FLAG_LSB+:EJ_FLAG_W], job_flag);
        check("abort latency", longint'(spec_cycles < 200 + 80), 1);
        check_bare_record("abort in spec", j, EJ_CODE_ABORTED);
        run_job(ctx_in, -1, 1'b0, ctx_out);
        check("abort at spec entry code", ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_ABORTED);
        check("abort at spec entry k", ctx_out[EJ_X_K_LSB+:EJ_K_W], exp_k);
        check("abort at spec entry noise", ctx_out[EJ_X_NOISE_LSB+:EJ_NOISE_W], exp_noise);
        check("abort at spec entry angle", ctx_out[EJ_X_ANGLE_LSB+:4*EJ_Q15_W], 0);
        check("abort at spec entry time", longint'(spec_cycles < 16), 1);
        ctx_in = make_ctx(j, EJ_CODE_SNAP_ERROR);
        run_job(ctx_in, 0, 1'b0, ctx_out);
        check("error pass-through", longint'(ctx_out != ctx_in), 0);
        check_bare_record("error pass-through", j, EJ_CODE_SNAP_ERROR);
        ctx_in = make_ctx(j, EJ_CODE_STORE_ERROR);
        run_job(ctx_in, 0, 1'b0, ctx_out);
        check("store error pass-through", longint'(ctx_out != ctx_in), 0);
        check_bare_record("store error pass-through", j, EJ_CODE_STORE_ERROR);
      end

      // parity errors on the signal columns, on the first job with M = 16 and a source
      if (!parity_done && exp_k > 0 && job_m == 16) begin
        parity_done = 1'b1;
        ctx_in = make_ctx(j, EJ_CODE_OK);
        store_error_job("first column read", ctx_in, 0, exp_eigidx[0], 0, 1'b1);
        store_error_job("last column read", ctx_in, 15, exp_eigidx[exp_k-1], 20, 1'b1);
        for (int c = 15; c >= 0; c--) begin
          signal_col = 1'b0;
          for (int s = 0; s < exp_k; s++) if (exp_eigidx[s] == c) signal_col = 1'b1;
          if (!signal_col) unread_col = c;
        end
        store_error_job("unread column", ctx_in, 3, unread_col, 7, 1'b0);
        // the abort rises during the column load and stays up, so it meets the error at the
        // boundary that ends the job
        for (int row = 0; row < 16; row += 15) begin
          write_v();
          flip_v(row, exp_eigidx[row == 0 ? 0 : exp_k-1], 2);
          run_job(ctx_in, 3, 1'b0, ctx_out);
          check($sformatf("store error and abort, row %0d: code", row),
                ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_STORE_ERROR);
          check_bare_record("store error and abort", j, EJ_CODE_STORE_ERROR);
        end
        write_v();
        run_job(ctx_in, 0, 1'b0, ctx_out);
        check_fields(ctx_out, ctx_in);
        check("record after a store error", record[EJ_R_STATUS_LSB+EJ_ST_CODE_LSB+:EJ_CODE_W],
              EJ_CODE_OK);
      end

      // an element at or beyond M is read with its column but never checked
      if (!unkept_done && exp_k > 0 && job_m <= 12) begin
        unkept_done = 1'b1;
        ctx_in = make_ctx(j, EJ_CODE_OK);
        store_error_job("element beyond M", ctx_in, job_m, exp_eigidx[0], 20, 1'b0);
        store_error_job("last element below M", ctx_in, job_m - 1, exp_eigidx[exp_k-1], 20, 1'b1);
        write_v();
      end

      // in an arm of a 2-D job a requested K caps the estimate, so the expected fields are
      // those of the automatic estimate or of an override by the cap, whichever K is smaller
      if (j < 12) begin
        int auto_k;
        int kept_kreq = job_kreq;
        ej_dpi_back_nx(job_m, job_l, job_nx, 0, job_flag, job_start, job_step, job_count, job_eig,
                       job_idx, job_v, exp_k, exp_noise, exp_eig, exp_eigidx, exp_angle, exp_peakm,
                       exp_peake, exp_flag);
        auto_k = exp_k;
        for (int cap = 1; cap <= 4 && cap < job_m; cap++) begin
          ej_dpi_back_nx(job_m, job_l, job_nx, cap < auto_k ? cap : 0, job_flag, job_start,
                         job_step, job_count, job_eig, job_idx, job_v, exp_k, exp_noise, exp_eig,
                         exp_eigidx, exp_angle, exp_peakm, exp_peake, exp_flag);
          job_kreq = cap;
          ctx_in = make_ctx(j, EJ_CODE_OK);
          ctx_in[EJ_X_ALT_L_LSB+:EJ_L_W] = 6'd9;
          ctx_in[EJ_X_ALT_M_LSB+:EJ_M_W] = 5'd5;
          write_v();
          run_job(ctx_in, 0, 1'b0, ctx_out);
          check_fields(ctx_out, ctx_in);
          if (cap < auto_k) capped_jobs++;

          // ej_res holds an arm 0 until its arm 1, here one that arrives aborted, writes the record
          ctx_in[EJ_X_ARM_LSB] = 1'b1;
          ctx_in[EJ_X_CODE_LSB+:EJ_CODE_W] = EJ_CODE_ABORTED;
          run_job(ctx_in, 0, 1'b0, ctx_out);
          check("aborted arm 1 passes", ctx_out[EJ_X_CODE_LSB+:EJ_CODE_W], EJ_CODE_ABORTED);
        end
        job_kreq = kept_kreq;
      end
    end
    $fclose(fd);
    if ($value$plusargs("pairs=%s", pairs)) run_pairs(pairs);
    check("store parity reports as expected", perr_mismatches, 0);
    check("parity tests run", longint'(parity_done && unkept_done), 1);
    check("2-D arms with K capped below the estimate", longint'(capped_jobs > 0), 1);

    if (failures == 0) begin
      $display("PASS ej_back_tb: %0d jobs, %0d checks, %0d 2-D arms with K capped", jobs_run,
               checks, capped_jobs);
    end else begin
      $fatal(1, "FAIL ej_back_tb: %0d of %0d checks failed over %0d jobs", failures, checks,
             jobs_run);
    end
    $finish;
  end

endmodule
