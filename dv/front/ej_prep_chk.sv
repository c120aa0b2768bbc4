module ej_prep_chk #(
    parameter int CTX_W = 583
) (
    input logic clk,
    input logic rst_n,
    input logic jobq_ctx_valid_i,
    input logic [CTX_W-1:0] jobq_ctx_i,
    input logic prep_ctx_ready_o,
    input logic prep_ctx_valid_o,
    input logic cov_ctx_ready_i,
    input logic [CTX_W-1:0] prep_ctx_o,
    input logic prep_own_o,
    input logic [4:0] own_i,
    input logic prep_rot_valid_o,
    input logic prep_snap_rd_en_o,
    input logic prep_cal_rd_en_o,
    input logic prep_buf_release_o,
    input logic prep_sat_clear_o,
    input logic rot_valid_i,
    input logic [2:0] prep_state_q,
    input logic [6:0] prep_snap_rd_addr_o,
    input logic [1023:0] prep_snap_o,
    input logic prep_snap_valid_o,
    input logic cov_snap_next_i,
    input logic spec_arm0_stop_i,
    input logic spec_pair_next_i,
    input logic prep_fill_busy,
    input logic [2:0] prep_norm_snap_q
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StScale = 3'd3;
  localparam logic [2:0] StNorm = 3'd4;
  localparam logic [2:0] StArm = 3'd5;
  localparam logic [2:0] StOut = 3'd6;
  localparam logic [2:0] StPair = 3'd7;

  wire accept = jobq_ctx_valid_i && prep_ctx_ready_o;
  wire handoff = prep_ctx_valid_o && cov_ctx_ready_i;

  // the chain holds one job at a time
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) prep_ctx_ready_o |-> own_i == 5'd0);

  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    prep_ctx_valid_o && !cov_ctx_ready_i |=> prep_ctx_valid_o && $stable(
      prep_ctx_o
  ));

  a_own_span :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> prep_own_o);

  a_rot_own :
  assert property (@(posedge clk) disable iff (!rst_n) prep_rot_valid_o |-> prep_own_o);

  a_reads_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prep_snap_rd_en_o || prep_cal_rd_en_o) |-> prep_own_o);

  // every result returns before the context moves on
  a_results_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_valid_i && prep_own_o |-> prep_state_q != StIdle && prep_state_q != StScale &&
        prep_state_q != StNorm && prep_state_q != StOut);

  // snapshot reads stay in the buffer and the snapshots of the held job
  a_snap_read_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    prep_snap_rd_en_o |-> prep_snap_rd_addr_o[6] == prep_ctx_o[EJ_X_BUF_LSB] &&
        prep_snap_rd_addr_o[5:3] <= prep_ctx_o[EJ_X_NX_LSB+:EJ_SNAP_IDX_W]);

  // window protocol with cov
  a_next_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cov_snap_next_i |-> prep_snap_valid_o);

  a_next_drops_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cov_snap_next_i |=> !prep_snap_valid_o);

  a_next_not_past_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_snap_next_i |-> prep_norm_snap_q < prep_ctx_o[EJ_X_NX_LSB+:EJ_SNAP_IDX_W]);

  a_window_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    prep_snap_valid_o && !cov_snap_next_i && !spec_pair_next_i && !accept &&
        !(prep_state_q == StArm && own_i == 5'd0) |=> $stable(
      prep_snap_o
  ));

  a_window_at_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    handoff && prep_ctx_o[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK |-> prep_snap_valid_o &&
        prep_norm_snap_q == 3'd0);

  // the window is offered only once a job with code OK has been taken since reset
  logic taken_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_any_q <= 1'b0;
    else if (accept && jobq_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK) taken_any_q <= 1'b1;
  end

  a_window_for_job :
  assert property (@(posedge clk) disable iff (!rst_n) prep_snap_valid_o |-> taken_any_q);

  a_fill_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n) prep_fill_busy |-> !prep_ctx_ready_o);

  // a job is taken only when no 2-D job awaits its arm 1
  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> (prep_state_q == StIdle || prep_state_q == StPair) && !prep_fill_busy);

  // arm 1 waits until arm 0 has left the chain, and never follows a stop
  a_arm1_after_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
    prep_state_q == StArm && (own_i != 5'd0 || prep_fill_busy) |=> prep_state_q == StArm);

  a_arm1_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    prep_state_q == StArm && spec_arm0_stop_i |=> prep_state_q == StArm || prep_state_q == StIdle);

  a_arm1_from_arm0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    prep_state_q == StArm |-> !prep_own_o && prep_ctx_o[EJ_X_ARM_LSB] == 1'b0 &&
        prep_ctx_o[EJ_X_ALT_M_LSB+:EJ_M_W] != '0 &&
        prep_ctx_o[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK);

  // arm 1 carries the geometry of arm 0 swapped
  logic [CTX_W-1:0] arm0_ctx_q;
  always_ff @(posedge clk) begin
    if (handoff && !prep_ctx_o[EJ_X_ARM_LSB]) arm0_ctx_q <= prep_ctx_o;
  end

  a_arm1_swapped :
  assert property (@(posedge clk) disable iff (!rst_n)
    handoff && prep_ctx_o[EJ_X_ARM_LSB] |->
        prep_ctx_o[EJ_X_TAG_LSB+:32] == arm0_ctx_q[EJ_X_TAG_LSB+:32] &&
        prep_ctx_o[EJ_X_L_LSB+:EJ_L_W] == arm0_ctx_q[EJ_X_ALT_L_LSB+:EJ_L_W] &&
        prep_ctx_o[EJ_X_ALT_L_LSB+:EJ_L_W] == arm0_ctx_q[EJ_X_L_LSB+:EJ_L_W] &&
        prep_ctx_o[EJ_X_M_LSB+:EJ_M_W] == arm0_ctx_q[EJ_X_ALT_M_LSB+:EJ_M_W] &&
        prep_ctx_o[EJ_X_ALT_M_LSB+:EJ_M_W] == arm0_ctx_q[EJ_X_M_LSB+:EJ_M_W] &&
        prep_ctx_o[EJ_X_START_LSB+:EJ_Q15_W] == arm0_ctx_q[EJ_X_ALT_START_LSB+:EJ_Q15_W] &&
        prep_ctx_o[EJ_X_STEP_LSB+:EJ_Q15_W] == arm0_ctx_q[EJ_X_ALT_STEP_LSB+:EJ_Q15_W] &&
        prep_ctx_o[EJ_X_JOB_EXP_LSB+:EJ_EXP_W] == arm0_ctx_q[EJ_X_JOB_EXP_LSB+:EJ_EXP_W]);

  // pairing fills only while the 2-D job is held after the handoff of arm 1
  a_pair_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    spec_pair_next_i |-> prep_state_q == StPair && prep_snap_valid_o);

  a_pair_drops_valid :
  assert property (@(posedge clk) disable iff (!rst_n) spec_pair_next_i |=> !prep_snap_valid_o);

  a_clear_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) prep_sat_clear_o |-> $past(accept));

  // one buffer release for every job taken with code OK; ej_jobq frees the others
  logic released_q;
  logic taken_ok_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
      taken_ok_q <= 1'b0;
    end else if (accept) begin
      released_q <= 1'b0;
      taken_ok_q <= jobq_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK;
    end else if (prep_buf_release_o) begin
      released_q <= 1'b1;
    end
  end

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) prep_buf_release_o |-> taken_ok_q && !released_q);

  a_release_before_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    handoff && taken_ok_q |-> released_q || prep_buf_release_o);

endmodule

bind ej_prep ej_prep_chk #(.CTX_W(EJ_CTX_W)) u_prep_chk (.*);
