module ej_cov_chk (
    input logic clk,
    input logic rst_n,
    input logic prep_ctx_valid_i,
    input logic cov_ctx_ready_o,
    input logic cov_ctx_valid_o,
    input logic jac_ctx_ready_i,
    input logic [465:0] cov_ctx_o,
    input logic cov_own_o,
    input logic cov_rot_valid_o,
    input logic [1:0] cov_rot_op_o,
    input logic [7:0] cov_rot_tag_o,
    input logic [5:0] cov_rot_shift_o,
    input logic cov_rot_vsat_o,
    input logic [95:0] cov_rot_a0_o,
    input logic [95:0] cov_rot_a1_o,
    input logic [71:0] cov_rot_b0_o,
    input logic [71:0] cov_rot_b1_o,
    input logic [71:0] cov_rot_b2_o,
    input logic [71:0] cov_rot_b3_o,
    input logic cov_ms_a_wr_en_o,
    input logic cov_ms_a_wr_col_o,
    input logic [3:0] cov_ms_a_wr_line_o,
    input logic cov_ms_a_wr_half_o,
    input logic [7:0] cov_ms_a_wr_mask_o,
    input logic [191:0] cov_ms_a_wr_data_o,
    input logic cov_ms_v_wr_en_o,
    input logic cov_ms_v_wr_col_o,
    input logic [3:0] cov_flight_q,
    input logic cov_group_go,
    input logic cov_abort_q,
    input logic prep_snap_valid_i,
    input logic cov_snap_next_o,
    input logic cov_res,
    input logic cov_req_valid_q,
    input logic cov_exp_valid,
    input logic cov_zero,
    input logic [4:0] cov_sh,
    input logic cov_accept,
    input logic cov_handoff,
    input logic cov_in_ok,
    input logic jobq_abort_i,
    input logic [1:0] reg_inject_i,
    input logic cov_ms_a_wr_inject_o,
    input logic cov_ms_v_wr_inject_o,
    input logic cov_inject_done_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_ctx_valid_o && !jac_ctx_ready_i |=> cov_ctx_valid_o && $stable(
      cov_ctx_o
  ));

  a_requests_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cov_rot_valid_o || cov_ms_a_wr_en_o || cov_ms_v_wr_en_o) |-> cov_own_o);

  // the owner multiplexers need zero requests from a unit that does not own the chain
  a_idle_lane_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cov_own_o |-> {cov_rot_op_o, cov_rot_tag_o, cov_rot_shift_o, cov_rot_vsat_o} == '0 &&
        {cov_rot_a0_o, cov_rot_a1_o} == '0 &&
        {cov_rot_b0_o, cov_rot_b1_o, cov_rot_b2_o, cov_rot_b3_o} == '0);

  a_idle_store_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cov_own_o |-> !cov_ms_a_wr_en_o && !cov_ms_a_wr_col_o && !cov_ms_v_wr_en_o &&
        !cov_ms_v_wr_col_o);

  // window protocol with prep
  logic [2:0] pulses_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pulses_q <= 3'd0;
    else if (cov_accept) pulses_q <= 3'd0;
    else if (cov_snap_next_o) pulses_q <= pulses_q + 3'd1;
  end

  a_group_with_window :
  assert property (@(posedge clk) disable iff (!rst_n) cov_group_go |-> prep_snap_valid_i);

  a_next_single :
  assert property (@(posedge clk) disable iff (!rst_n) cov_snap_next_o |=> !cov_snap_next_o);

  a_next_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_snap_next_o |-> pulses_q < cov_ctx_o[EJ_X_NX_LSB+:EJ_SNAP_IDX_W]);

  a_next_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_snap_next_o |-> cov_own_o && !cov_abort_q && prep_snap_valid_i);

  a_next_every_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_handoff && cov_ctx_o[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK |->
        pulses_q == cov_ctx_o[EJ_X_NX_LSB+:EJ_SNAP_IDX_W]);

  a_result_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cov_res |-> cov_flight_q != 0);

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cov_flight_q <= 4'd8);

  // every A code is written with the shared exponent, row then column
  a_write_after_exp :
  assert property (@(posedge clk) disable iff (!rst_n) cov_ms_a_wr_en_o |-> cov_exp_valid);

  a_write_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_ms_a_wr_en_o |-> cov_ms_a_wr_mask_o != 8'd0);

  a_column_follows_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_ms_a_wr_en_o && !cov_ms_a_wr_col_o |=> cov_ms_a_wr_en_o && cov_ms_a_wr_col_o &&
        $stable(
      cov_ms_a_wr_line_o
  ) && $stable(
      cov_ms_a_wr_half_o
  ) && $stable(
      cov_ms_a_wr_mask_o
  ) && $stable(
      cov_ms_a_wr_data_o
  ));

  a_column_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_ms_a_wr_en_o && cov_ms_a_wr_col_o |-> $past(
      cov_ms_a_wr_en_o && !cov_ms_a_wr_col_o
  ));

  // A and V of an element share one write port in the matrix store
  a_v_apart_from_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(cov_ms_a_wr_en_o && cov_ms_v_wr_en_o));

  // parity injection belongs to a job that entered the pass with code OK
  logic took_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) took_ok_q <= 1'b0;
    else if (cov_accept) took_ok_q <= cov_in_ok && !jobq_abort_i;
  end

  a_inject_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_ms_a_wr_inject_o || cov_ms_v_wr_inject_o |-> cov_own_o && took_ok_q);

  a_inject_a_from_register :
  assert property (@(posedge clk) disable iff (!rst_n) cov_ms_a_wr_inject_o |-> reg_inject_i[0]);

  a_inject_v_from_register :
  assert property (@(posedge clk) disable iff (!rst_n) cov_ms_v_wr_inject_o |-> reg_inject_i[1]);

  // the done flag is registered, so it is high in the cycle after the handoff
  a_inject_done_after_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) cov_inject_done_o |-> $past(cov_handoff));

  a_inject_done_every_ok_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_handoff |=> cov_inject_done_o == $past(took_ok_q));

  // STORE_INJECT is still set while the done flag is high, and the job taken then must not use it
  a_inject_not_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_accept && cov_inject_done_o |=> !cov_ms_a_wr_inject_o && !cov_ms_v_wr_inject_o);

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cov_exp_valid && !cov_zero |-> cov_sh >= 5'd7 && cov_sh <= 5'd25);

endmodule

bind ej_cov ej_cov_chk u_cov_chk (.*);

module ej_cov_group_chk (
    input logic clk,
    input logic rst_n,
    input logic [4:0] group_final_q,
    input logic [4:0] group_pop_word_q,
    input logic [4:0] group_wr_word_q,
    input logic [4:0] group_cap_word_q,
    input logic group_cap_first_q,
    input logic group_pre,
    input logic group_cap_rd,
    input logic group_capture,
    input logic group_pop,
    input logic group_hold,
    input logic group_buf_rd_en,
    input logic [4:0] group_buf_rd_addr,
    input logic group_wr_take
);

  localparam logic [4:0] BufGroups = 5'd18;

  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_final_q <= BufGroups && group_pop_word_q <= group_final_q);

  a_buf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_capture |-> group_cap_word_q < BufGroups);

  a_buf_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_pop |-> group_pop_word_q < group_final_q);

  // the word of a group is read in the cycle before its sums arrive, except in the first snapshot
  a_buf_capture_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) group_capture == $past(group_pre));

  a_buf_sum_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_capture && !group_cap_first_q |->
        $past(group_buf_rd_en && group_buf_rd_addr == group_cap_word_q));

  // the macro word is read again in every cycle that takes one of its values
  a_buf_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) group_wr_take |-> $past(group_buf_rd_en));

  a_buf_same_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_wr_take |-> $past(group_buf_rd_addr) == group_wr_word_q);

  a_buf_hold_not_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(group_hold && group_pop));

  a_buf_capture_read_first :
  assert property (@(posedge clk) disable iff (!rst_n) group_cap_rd |-> !group_hold && !group_pop);

  a_buf_no_write_to_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_capture && group_buf_rd_en |-> group_cap_word_q != group_buf_rd_addr);

endmodule

bind ej_cov_group ej_cov_group_chk u_group_chk (.*);
