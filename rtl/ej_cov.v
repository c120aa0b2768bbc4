module ej_cov (
    clk,
    rst_n,
    prep_ctx_valid_i,
    cov_ctx_ready_o,
    prep_ctx_i,
    cov_ctx_valid_o,
    jac_ctx_ready_i,
    cov_ctx_o,
    cov_own_o,
    jobq_abort_i,
    prep_snap_i,
    prep_snap_valid_i,
    cov_snap_next_o,
    reg_load_i,
    cov_rot_valid_o,
    cov_rot_op_o,
    cov_rot_tag_o,
    cov_rot_shift_o,
    cov_rot_vsat_o,
    cov_rot_a0_o,
    cov_rot_a1_o,
    cov_rot_b0_o,
    cov_rot_b1_o,
    cov_rot_b2_o,
    cov_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i,
    cov_ms_a_wr_en_o,
    cov_ms_a_wr_col_o,
    cov_ms_a_wr_line_o,
    cov_ms_a_wr_half_o,
    cov_ms_a_wr_mask_o,
    cov_ms_a_wr_data_o,
    cov_ms_v_wr_en_o,
    cov_ms_v_wr_col_o,
    cov_ms_v_wr_line_o,
    cov_ms_v_wr_half_o,
    cov_ms_v_wr_mask_o,
    cov_ms_v_wr_data_o,
    reg_inject_i,
    cov_ms_a_wr_inject_o,
    cov_ms_v_wr_inject_o,
    cov_inject_done_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire [EJ_INJ_W-1:0] reg_inject_i;
  output wire cov_ms_a_wr_inject_o;
  output wire cov_ms_v_wr_inject_o;
  output wire cov_inject_done_o;
  input wire prep_ctx_valid_i;
  output wire cov_ctx_ready_o;
  input wire [EJ_CTX_W-1:0] prep_ctx_i;
  output wire cov_ctx_valid_o;
  input wire jac_ctx_ready_i;
  output wire [EJ_CTX_W-1:0] cov_ctx_o;
  output wire cov_own_o;
  input wire jobq_abort_i;
  input wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_i;
  input wire prep_snap_valid_i;
  output wire cov_snap_next_o;
  input wire [EJ_LOAD_W-1:0] reg_load_i;
  output wire cov_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] cov_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] cov_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] cov_rot_shift_o;
  output wire cov_rot_vsat_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] cov_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] cov_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire cov_ms_a_wr_en_o;
  output wire cov_ms_a_wr_col_o;
  output wire [EJ_IDX_W-1:0] cov_ms_a_wr_line_o;
  output wire cov_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] cov_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] cov_ms_a_wr_data_o;
  output wire cov_ms_v_wr_en_o;
  output wire cov_ms_v_wr_col_o;
  output wire [EJ_IDX_W-1:0] cov_ms_v_wr_line_o;
  output wire cov_ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] cov_ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] cov_ms_v_wr_data_o;

  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_RUN = 2'd1;
  localparam [ST_W-1:0] ST_OUT = 2'd2;

  localparam PAIR_W = EJ_IDX_W - 1;
  localparam SUB_W = 5;
  localparam SLOT_W = 1 + EJ_IDX_W + PAIR_W;
  localparam DESC_W = EJ_LANES * SLOT_W;
  localparam FLIGHT_W = 4;
  localparam SH_W = 5;
  localparam [EJ_V_W-1:0] V_ONE = 21'h0f_ffff;
  localparam SLOT_ST_W = 2 + EJ_IDX_W + PAIR_W;
  localparam [SLOT_ST_W-1:0] SLOT_IDLE = {1'b1, 1'b1, {(EJ_IDX_W + PAIR_W) {1'b0}}};
  localparam [SLOT_ST_W-1:0] SLOT_FIRST = {1'b0, 1'b1, {(EJ_IDX_W + PAIR_W) {1'b0}}};

  integer i;

  // job control
  reg [ST_W-1:0] cov_state_q;
  reg [EJ_CTX_W-1:0] cov_ctx_q;
  reg [EJ_LOAD_W-1:0] cov_load_q;
  reg cov_start_q;
  reg cov_abort_q;
  reg cov_live_q;

  wire cov_accept = prep_ctx_valid_i & cov_ctx_ready_o;
  wire cov_handoff = cov_ctx_valid_o & jac_ctx_ready_i;
  wire cov_in_ok = prep_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK;
  wire cov_run = cov_state_q == ST_RUN;

  wire [EJ_L_W-1:0] cov_l = cov_ctx_q[EJ_X_L_LSB+:EJ_L_W];
  wire [EJ_M_W-1:0] cov_m = cov_ctx_q[EJ_X_M_LSB+:EJ_M_W];
  wire [EJ_L_W-1:0] cov_subs = cov_l - {1'b0, cov_m} + 1'b1;
  wire [SUB_W-1:0] cov_sub_last = cov_subs[SUB_W-1:0] - 1'b1;

  // next group of four slots
  wire cov_slot_valid;
  wire [EJ_IDX_W-1:0] cov_slot_row;
  wire [PAIR_W-1:0] cov_slot_pair;
  reg [DESC_W-1:0] cov_next_desc_q;
  reg [1:0] cov_next_lane_q;
  reg cov_next_ready_q;
  wire cov_next_fill = cov_run & ~cov_next_ready_q & ~cov_start_q;

  reg [SLOT_ST_W-1:0] cov_issue_slot_q;

  assign cov_slot_valid = ~cov_issue_slot_q[SLOT_ST_W-1];
  assign cov_slot_row   = cov_issue_slot_q[PAIR_W+:EJ_IDX_W];
  assign cov_slot_pair  = cov_issue_slot_q[PAIR_W-1:0];

  // group sequencer
  reg cov_seq_active_q;
  reg [SUB_W-1:0] cov_seq_sub_q;
  reg [DESC_W-1:0] cov_seq_desc_q;
  reg cov_seq_end_q;
  reg cov_seq_next_q;
  reg [FLIGHT_W-1:0] cov_flight_q;

  // snapshot sequence
  reg [EJ_SNAP_IDX_W-1:0] cov_issue_snap_q;
  reg cov_snap_wait_q;
  reg cov_snap_next_q;
  wire [EJ_SNAP_IDX_W-1:0] cov_nx = cov_ctx_q[EJ_X_NX_LSB+:EJ_SNAP_IDX_W];
  wire cov_issue_end = cov_issue_slot_q[SLOT_ST_W-1];
  wire cov_issue_more_snaps = cov_issue_snap_q != cov_nx;

  wire cov_seq_last = cov_seq_sub_q == cov_sub_last;
  wire cov_seq_free = ~cov_seq_active_q | cov_seq_last;
  wire cov_more = cov_next_ready_q & cov_next_desc_q[SLOT_W-1];
  wire cov_boundary = cov_run & cov_seq_free & cov_more;
  wire cov_window = prep_snap_valid_i & ~cov_snap_wait_q;
  wire cov_group_go = cov_boundary & cov_window & ~cov_abort_q & ~jobq_abort_i;
  wire cov_snap_turn = cov_group_go & cov_issue_end & cov_issue_more_snaps;
  wire cov_issue_done = cov_next_ready_q & ~cov_next_desc_q[SLOT_W-1] & ~cov_seq_active_q;

  // operand pipeline
  reg cov_valid_q1;
  reg cov_first_q1;
  reg cov_last_q1;
  reg cov_end_q1;
  reg cov_next_q1;
  reg [SUB_W-1:0] cov_sub_q1;
  reg [DESC_W-1:0] cov_desc_q1;
  reg cov_valid_q2;
  reg cov_first_q2;
  reg cov_last_q2;
  reg cov_end_q2;
  reg [DESC_W-1:0] cov_desc_q2;

  // lane request
  reg cov_req_valid_q;
  reg cov_req_first_q;
  reg cov_req_last_q;
  reg cov_req_end_q;

  // slot order: the diagonal slot of every row, then the rest of each row
  function [SLOT_ST_W-1:0] slot_next;
    input [SLOT_ST_W-1:0] state;
    input [EJ_M_W-1:0] m;
    reg done;
    reg diag;
    reg [EJ_IDX_W-1:0] row;
    reg [PAIR_W-1:0] pair;
    reg [EJ_IDX_W-1:0] pairs;
    reg [EJ_IDX_W-1:0] row_next;
    begin
      {done, diag, row, pair} = state;
      pairs = m[EJ_M_W-1:1] + {{(EJ_IDX_W - 1) {1'b0}}, m[0]};
      row_next = row + 1'b1;
      if (done) begin
        slot_next = state;
      end else if (diag && {1'b0, row} == m - 1'b1) begin
        slot_next = {1'b0, 1'b0, {EJ_IDX_W{1'b0}}, {{(PAIR_W - 1) {1'b0}}, 1'b1}};
      end else if (diag) begin
        slot_next = {1'b0, 1'b1, row_next, row_next[EJ_IDX_W-1:1]};
      end else if ({1'b0, pair} != pairs - 1'b1) begin
        slot_next = {1'b0, 1'b0, row, pair + 1'b1};
      end else if ({1'b0, row_next} >= {pairs, 1'b0} - 5'd2) begin
        slot_next = {1'b1, 1'b0, row, pair};
      end else begin
        slot_next = {1'b0, 1'b0, row_next, row_next[EJ_IDX_W-1:1] + 1'b1};
      end
    end
  endfunction
  // descriptor fill
  reg [DESC_W-1:0] cov_next_desc_d;

  always @* begin
    cov_next_desc_d = cov_next_desc_q;
    for (i = 0; i < EJ_LANES; i = i + 1) begin
      if (cov_next_lane_q == i[1:0]) begin
        cov_next_desc_d[i*SLOT_W+:SLOT_W] = {cov_slot_valid, cov_slot_row, cov_slot_pair};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_next_desc_q <= {DESC_W{1'b0}};
    end else if (cov_next_fill) begin
      cov_next_desc_q <= cov_next_desc_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_next_lane_q  <= 2'd0;
      cov_next_ready_q <= 1'b0;
    end else if (cov_start_q || cov_group_go) begin
      cov_next_lane_q  <= 2'd0;
      cov_next_ready_q <= 1'b0;
    end else if (cov_next_fill) begin
      cov_next_lane_q <= cov_next_lane_q + 1'b1;
      if (cov_next_lane_q == 2'd3) begin
        cov_next_ready_q <= 1'b1;
      end
    end
  end

  // subarray sequence of the current group
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_seq_desc_q <= {DESC_W{1'b0}};
      cov_seq_end_q  <= 1'b0;
      cov_seq_next_q <= 1'b0;
    end else if (cov_group_go) begin
      cov_seq_desc_q <= cov_next_desc_q;
      cov_seq_end_q  <= cov_issue_end;
      cov_seq_next_q <= cov_issue_end & cov_issue_more_snaps;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_seq_active_q <= 1'b0;
      cov_seq_sub_q <= {SUB_W{1'b0}};
    end else if (cov_start_q) begin
      cov_seq_active_q <= 1'b0;
      cov_seq_sub_q <= {SUB_W{1'b0}};
    end else if (cov_group_go) begin
      cov_seq_active_q <= 1'b1;
      cov_seq_sub_q <= {SUB_W{1'b0}};
    end else if (cov_seq_active_q) begin
      if (cov_seq_last) begin
        cov_seq_active_q <= 1'b0;
      end else begin
        cov_seq_sub_q <= cov_seq_sub_q + 1'b1;
      end
    end
  end

  // next window, asked for once the last subarray of the snapshot has read this one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_issue_snap_q <= {EJ_SNAP_IDX_W{1'b0}};
      cov_snap_wait_q  <= 1'b0;
      cov_snap_next_q  <= 1'b0;
    end else if (cov_start_q) begin
      cov_issue_snap_q <= {EJ_SNAP_IDX_W{1'b0}};
      cov_snap_wait_q  <= 1'b0;
      cov_snap_next_q  <= 1'b0;
    end else begin
      cov_snap_next_q <= cov_valid_q1 & cov_last_q1 & cov_next_q1;
      if (cov_snap_turn) begin
        cov_issue_snap_q <= cov_issue_snap_q + 1'b1;
        cov_snap_wait_q  <= 1'b1;
      end else if (cov_snap_next_q) begin
        cov_snap_wait_q <= 1'b0;
      end
    end
  end

  assign cov_snap_next_o = cov_snap_next_q & ~cov_abort_q;

  // stage flags and slots beside the operands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_valid_q1 <= 1'b0;
      cov_first_q1 <= 1'b0;
      cov_last_q1  <= 1'b0;
      cov_end_q1   <= 1'b0;
      cov_next_q1  <= 1'b0;
      cov_sub_q1   <= {SUB_W{1'b0}};
      cov_desc_q1  <= {DESC_W{1'b0}};
      cov_valid_q2 <= 1'b0;
      cov_first_q2 <= 1'b0;
      cov_last_q2  <= 1'b0;
      cov_end_q2   <= 1'b0;
      cov_desc_q2  <= {DESC_W{1'b0}};
    end else begin
      cov_valid_q1 <= cov_seq_active_q;
      cov_first_q1 <= cov_seq_sub_q == {SUB_W{1'b0}};
      cov_last_q1  <= cov_seq_last;
      cov_end_q1   <= cov_seq_end_q;
      cov_next_q1  <= cov_seq_next_q;
      cov_sub_q1   <= cov_seq_sub_q;
      cov_desc_q1  <= cov_seq_desc_q;
      cov_valid_q2 <= cov_valid_q1;
      cov_first_q2 <= cov_first_q1;
      cov_last_q2  <= cov_last_q1;
      cov_end_q2   <= cov_end_q1;
      cov_desc_q2  <= cov_desc_q1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_req_valid_q <= 1'b0;
      cov_req_first_q <= 1'b0;
      cov_req_last_q  <= 1'b0;
      cov_req_end_q   <= 1'b0;
    end else begin
      cov_req_valid_q <= cov_valid_q2;
      cov_req_first_q <= cov_valid_q2 & cov_first_q2;
      cov_req_last_q  <= cov_valid_q2 & cov_last_q2;
      cov_req_end_q   <= cov_valid_q2 & cov_last_q2 & cov_end_q2;
    end
  end

  // center scaling, unitary transform and lane operands
  ej_cov_ops u_ops (
      .clk(clk),
      .cov_m_i(cov_m),
      .cov_seq_sub_i(cov_seq_sub_q),
      .cov_first_q1_i(cov_first_q1),
      .cov_sub_q1_i(cov_sub_q1),
      .cov_valid_q2_i(cov_valid_q2),
      .cov_desc_q2_i(cov_desc_q2),
      .prep_snap_i(prep_snap_i),
      .ops_a0_o(cov_rot_a0_o),
      .ops_a1_o(cov_rot_a1_o),
      .ops_b0_o(cov_rot_b0_o),
      .ops_b1_o(cov_rot_b1_o),
      .ops_b2_o(cov_rot_b2_o),
      .ops_b3_o(cov_rot_b3_o)
  );

  assign cov_rot_valid_o = cov_req_valid_q;
  assign cov_rot_op_o = !cov_req_valid_q ? {EJ_ROT_OP_W{1'b0}} :
      cov_req_first_q ? EJ_ROT_OP_DOT : EJ_ROT_OP_DOTACC;
  assign cov_rot_tag_o = {{(EJ_ROT_TAG_W - 1) {1'b0}}, cov_req_last_q};
  assign cov_rot_shift_o = {EJ_ROT_SHIFT_W{1'b0}};
  assign cov_rot_vsat_o = 1'b0;

  // lane results in flight
  wire cov_res = rot_valid_i & cov_own_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_flight_q <= {FLIGHT_W{1'b0}};
    end else if (cov_start_q) begin
      cov_flight_q <= {FLIGHT_W{1'b0}};
    end else begin
      cov_flight_q <= cov_flight_q + {{(FLIGHT_W - 1) {1'b0}}, cov_req_valid_q} -
          {{(FLIGHT_W - 1) {1'b0}}, cov_res};
    end
  end

  // group buffer and its writer
  wire cov_diag_valid;
  wire cov_diag_last;
  wire [EJ_LANES*EJ_ACC_W-1:0] cov_diag_vals;
  wire cov_wr_take;
  wire cov_wr_odd;
  wire cov_wr_step;
  wire [EJ_COV_ACC_W-1:0] cov_wr_pick;
  wire cov_group_busy;
  wire cov_group_drained;
  wire cov_exp_valid;
  reg cov_v_done_q;

  // V and A share the write port of a bank, so no A word leaves before the identity is written
  wire cov_pop_ok = cov_run & cov_exp_valid & cov_v_done_q & ~cov_abort_q;

  ej_cov_group u_group (
      .clk(clk),
      .rst_n(rst_n),
      .cov_start_i(cov_start_q),
      .cov_live_i(cov_live_q),
      .cov_m_i(cov_m),
      .cov_nx_i(cov_nx),
      .cov_req_last_i(cov_req_last_q),
      .cov_req_end_i(cov_req_end_q),
      .cov_res_i(cov_res),
      .cov_res_last_i(rot_tag_i[0]),
      .rot_acc0_i(rot_acc0_i),
      .rot_acc1_i(rot_acc1_i),
      .cov_pop_ok_i(cov_pop_ok),
      .group_diag_valid_o(cov_diag_valid),
      .group_diag_last_o(cov_diag_last),
      .group_diag_o(cov_diag_vals),
      .group_val_valid_o(cov_wr_take),
      .group_val_odd_o(cov_wr_odd),
      .group_val_step_o(cov_wr_step),
      .group_val_o(cov_wr_pick),
      .group_busy_o(cov_group_busy),
      .group_drained_o(cov_group_drained)
  );

  // writer slot, two values per lane
  wire cov_wr_slot_valid;
  wire [EJ_IDX_W-1:0] cov_wr_slot_row;
  wire [PAIR_W-1:0] cov_wr_slot_pair;
  wire cov_wr_slot_diag;
  wire [SH_W-1:0] cov_sh;
  wire cov_zero;
  wire cov_scale_busy;
  wire [EJ_X_TRACE_W-1:0] cov_a_trace;
  reg [SLOT_ST_W-1:0] cov_write_slot_q;
  wire [EJ_IDX_W-1:0] cov_wr_col = {cov_wr_slot_pair, cov_wr_odd};

  assign cov_wr_slot_valid = ~cov_write_slot_q[SLOT_ST_W-1];
  assign cov_wr_slot_diag  = cov_write_slot_q[SLOT_ST_W-2];
  assign cov_wr_slot_row   = cov_write_slot_q[PAIR_W+:EJ_IDX_W];
  assign cov_wr_slot_pair  = cov_write_slot_q[PAIR_W-1:0];

  // both slot walks restart with the job and step in the same order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_issue_slot_q <= SLOT_IDLE;
      cov_write_slot_q <= SLOT_IDLE;
    end else if (cov_start_q) begin
      cov_issue_slot_q <= SLOT_FIRST;
      cov_write_slot_q <= SLOT_FIRST;
    end else begin
      if (cov_snap_turn) begin
        cov_issue_slot_q <= SLOT_FIRST;
      end else if (cov_next_fill) begin
        cov_issue_slot_q <= slot_next(cov_issue_slot_q, cov_m);
      end
      if (cov_wr_step) begin
        cov_write_slot_q <= slot_next(cov_write_slot_q, cov_m);
      end
    end
  end

  wire cov_wr_diag = cov_wr_slot_diag && cov_wr_col == cov_wr_slot_row;
  wire cov_wr_live = cov_wr_slot_valid && {1'b0, cov_wr_col} < cov_m;

  ej_cov_scale u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .cov_start_i(cov_start_q),
      .cov_m_i(cov_m),
      .cov_load_i(cov_load_q),
      .cov_diag_valid_i(cov_diag_valid),
      .cov_diag_last_i(cov_diag_last),
      .cov_diag_i(cov_diag_vals),
      .cov_val_valid_i(cov_wr_take),
      .cov_val_odd_i(cov_wr_odd),
      .cov_val_diag_i(cov_wr_diag),
      .cov_val_live_i(cov_wr_live),
      .cov_val_slot_i(cov_wr_slot_valid),
      .cov_val_row_i(cov_wr_slot_row),
      .cov_val_pair_i(cov_wr_slot_pair),
      .cov_val_i(cov_wr_pick),
      .scale_exp_valid_o(cov_exp_valid),
      .scale_sh_o(cov_sh),
      .scale_zero_o(cov_zero),
      .scale_busy_o(cov_scale_busy),
      .scale_trace_o(cov_a_trace),
      .scale_ms_a_wr_en_o(cov_ms_a_wr_en_o),
      .scale_ms_a_wr_col_o(cov_ms_a_wr_col_o),
      .scale_ms_a_wr_line_o(cov_ms_a_wr_line_o),
      .scale_ms_a_wr_half_o(cov_ms_a_wr_half_o),
      .scale_ms_a_wr_mask_o(cov_ms_a_wr_mask_o),
      .scale_ms_a_wr_data_o(cov_ms_a_wr_data_o)
  );

  // V starts as the identity
  reg cov_v_active_q;
  reg [EJ_IDX_W-1:0] cov_v_row_q;
  reg cov_v_half_q;
  reg cov_v_wr_en_q;
  reg [EJ_IDX_W-1:0] cov_v_wr_line_q;
  reg cov_v_wr_half_q;
  reg [EJ_BANKS*EJ_V_W-1:0] cov_v_data;
  wire cov_v_two_halves = cov_m > EJ_BANKS[EJ_M_W-1:0];
  wire cov_v_row_end = ~cov_v_two_halves | cov_v_half_q;

  always @* begin
    cov_v_data = {EJ_BANKS * EJ_V_W{1'b0}};
    for (i = 0; i < EJ_BANKS; i = i + 1) begin
      if (cov_v_wr_line_q == {cov_v_wr_half_q, i[EJ_IDX_W-2:0]}) begin
        cov_v_data[i*EJ_V_W+:EJ_V_W] = V_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_v_wr_line_q <= {EJ_IDX_W{1'b0}};
      cov_v_wr_half_q <= 1'b0;
    end else begin
      cov_v_wr_line_q <= cov_v_row_q;
      cov_v_wr_half_q <= cov_v_half_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_v_active_q <= 1'b0;
      cov_v_done_q <= 1'b0;
      cov_v_row_q <= {EJ_IDX_W{1'b0}};
      cov_v_half_q <= 1'b0;
      cov_v_wr_en_q <= 1'b0;
    end else begin
      cov_v_wr_en_q <= cov_v_active_q & cov_run;
      if (cov_start_q) begin
        cov_v_active_q <= 1'b1;
        cov_v_done_q <= 1'b0;
        cov_v_row_q <= {EJ_IDX_W{1'b0}};
        cov_v_half_q <= 1'b0;
      end else if (!cov_run) begin
        cov_v_active_q <= 1'b0;
      end else if (cov_v_active_q) begin
        cov_v_half_q <= ~cov_v_row_end;
        if (cov_v_row_end) begin
          if ({1'b0, cov_v_row_q} == cov_m - 1'b1) begin
            cov_v_active_q <= 1'b0;
            cov_v_done_q   <= 1'b1;
          end else begin
            cov_v_row_q <= cov_v_row_q + 1'b1;
          end
        end
      end
    end
  end

  assign cov_ms_v_wr_en_o   = cov_v_wr_en_q;
  assign cov_ms_v_wr_col_o  = 1'b0;
  assign cov_ms_v_wr_line_o = cov_v_wr_line_q;
  assign cov_ms_v_wr_half_o = cov_v_wr_half_q;
  assign cov_ms_v_wr_mask_o = {EJ_BANKS{cov_v_wr_en_q}};
  assign cov_ms_v_wr_data_o = cov_v_data;

  // sign bits and results of other operations that cov never reads
  wire cov_unused = ^{rot_tag_i[EJ_ROT_TAG_W-1:1], rot_r0_i, rot_r1_i, cov_subs[EJ_L_W-1]};

  // completion
  wire cov_pipe_busy = cov_valid_q1 | cov_valid_q2 | cov_req_valid_q |
      (cov_flight_q != {FLIGHT_W{1'b0}});
  wire cov_wr_busy = cov_group_busy | cov_scale_busy;
  wire cov_quiet = ~cov_start_q & ~cov_seq_active_q & ~cov_pipe_busy & ~cov_wr_busy;
  wire cov_finish = cov_run & cov_quiet & cov_issue_done & cov_v_done_q & cov_exp_valid &
      cov_group_drained;
  wire cov_stop = cov_run & cov_quiet & cov_abort_q;
  wire [EJ_EXP_W-1:0] cov_exp = cov_ctx_q[EJ_X_EXP_LSB+:EJ_EXP_W] +
      {{(EJ_EXP_W - SH_W) {1'b0}}, cov_sh};

  // context and loading field, read only while the job is held
  always @(posedge clk) begin
    if (cov_accept) begin
      cov_ctx_q  <= prep_ctx_i;
      cov_load_q <= reg_load_i;
      if (cov_in_ok && jobq_abort_i) begin
        cov_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_ABORTED;
      end
    end else if (cov_stop) begin
      cov_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W] <= EJ_CODE_ABORTED;
    end else if (cov_finish) begin
      cov_ctx_q[EJ_X_EXP_LSB+:EJ_EXP_W] <= cov_zero ? {EJ_EXP_W{1'b0}} : cov_exp;
      cov_ctx_q[EJ_X_TRACE_LSB+:EJ_X_TRACE_W] <= cov_a_trace;
      cov_ctx_q[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL] <= cov_zero;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_state_q <= ST_IDLE;
      cov_start_q <= 1'b0;
      cov_abort_q <= 1'b0;
      cov_live_q  <= 1'b0;
    end else begin
      cov_live_q  <= 1'b1;
      cov_start_q <= 1'b0;
      case (cov_state_q)
        ST_IDLE: begin
          if (cov_accept) begin
            cov_abort_q <= 1'b0;
            if (cov_in_ok && !jobq_abort_i) begin
              cov_state_q <= ST_RUN;
              cov_start_q <= 1'b1;
            end else begin
              cov_state_q <= ST_OUT;
            end
          end
        end
        ST_RUN: begin
          if (cov_boundary && jobq_abort_i) begin
            cov_abort_q <= 1'b1;
          end
          if (cov_stop || cov_finish) begin
            cov_state_q <= ST_OUT;
          end
        end
        ST_OUT: begin
          if (cov_handoff) begin
            cov_state_q <= ST_IDLE;
          end
        end
        default: begin
          cov_state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // no job is taken while reset is asserted
  assign cov_ctx_ready_o = cov_live_q && cov_state_q == ST_IDLE;
  assign cov_ctx_valid_o = cov_state_q == ST_OUT;
  assign cov_ctx_o = cov_ctx_q;
  assign cov_own_o = cov_state_q != ST_IDLE;

  // parity injection, taken once by a job that starts the pass
  reg cov_inject_job_q;
  reg [EJ_INJ_W-1:0] cov_inject_q;
  reg cov_inject_done_q;
  wire cov_inject_take = cov_in_ok & ~jobq_abort_i;

  // ej_reg clears the field in the cycle after the done flag, so a job taken while the flag is
  // high still sees the old field and must not inject it a second time
  wire cov_inject_pending = cov_inject_take & ~cov_inject_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_inject_done_q <= 1'b0;
    end else begin
      cov_inject_done_q <= cov_inject_job_q & cov_handoff;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_inject_job_q <= 1'b0;
      cov_inject_q <= {EJ_INJ_W{1'b0}};
    end else if (cov_accept) begin
      cov_inject_job_q <= cov_inject_take;
      cov_inject_q <= {EJ_INJ_W{cov_inject_pending}} & reg_inject_i;
    end else if (cov_handoff) begin
      cov_inject_job_q <= 1'b0;
      cov_inject_q <= {EJ_INJ_W{1'b0}};
    end
  end

  assign cov_ms_a_wr_inject_o = cov_inject_q[EJ_INJ_A];
  assign cov_ms_v_wr_inject_o = cov_inject_q[EJ_INJ_V];
  assign cov_inject_done_o = cov_inject_done_q;

endmodule
