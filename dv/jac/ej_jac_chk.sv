module ej_jac_chk (
    input logic clk,
    input logic rst_n,
    input logic jac_ctx_valid_o,
    input logic mdl_ctx_ready_i,
    input logic jac_esp_valid_o,
    input logic esp_jac_ready_i,
    input logic [511:0] jac_ctx_o,
    input logic jac_own_o,
    input logic jac_rot_valid_o,
    input logic jac_cor_valid_o,
    input logic jac_ms_a_rd_en_o,
    input logic jac_ms_a_wr_en_o,
    input logic jac_ms_v_rd_en_o,
    input logic jac_ms_v_wr_en_o,
    input logic [3:0] jac_state_q,
    input logic step_ready,
    input logic jobq_abort_i,
    input logic [4:0] jac_m_q,
    input logic [3:0] jac_next_step_q,
    input logic [3:0] jac_last_step_q,
    input logic [31:0] nxt_p,
    input logic [31:0] nxt_q,
    input logic [7:0] nxt_valid,
    input logic ap_active_q,
    input logic vp_active_q,
    input logic jac_perr_q,
    input logic ms_perr_valid_i
);

  localparam logic [3:0] S_OFF = 4'd6;
  localparam logic [3:0] S_STEP = 4'd8;
  localparam logic [3:0] S_DRAIN = 4'd9;

  ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_ctx_valid_o && !mdl_ctx_ready_i |=> jac_ctx_valid_o && $stable(
      jac_ctx_o
  ));

  no_request_without_own :
  assert property (@(posedge clk) disable iff (!rst_n) !jac_own_o |-> !(jac_rot_valid_o ||
      jac_cor_valid_o || jac_ms_a_rd_en_o || jac_ms_a_wr_en_o || jac_ms_v_rd_en_o ||
      jac_ms_v_wr_en_o));

  own_until_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      jac_own_o
  ) |-> $past(
      jac_ctx_valid_o && mdl_ctx_ready_i || jac_esp_valid_o && esp_jac_ready_i
  ));

  // pairs of each step as it starts; a sweep covers every pair once
  logic [15:0] seen_q[16];
  logic sweep_done_q;
  logic sweep_ok_q;
  logic advance;

  assign advance = jac_state_q == S_STEP && step_ready && !jobq_abort_i && !jac_perr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) seen_q[i] <= '0;
      sweep_done_q <= 1'b0;
      sweep_ok_q   <= 1'b1;
    end else begin
      sweep_done_q <= 1'b0;
      // an aborted job leaves its sweep unfinished, so the count restarts with each job
      if (!jac_own_o) begin
        for (int i = 0; i < 16; i++) seen_q[i] <= '0;
      end
      if (advance) begin
        logic [15:0] seen[16];
        logic ok;
        int size;
        seen = seen_q;
        ok   = 1'b1;
        for (int k = 0; k < 8; k++) begin
          if (nxt_valid[k]) begin
            if (seen[nxt_p[4*k+:4]][nxt_q[4*k+:4]] || nxt_p[4*k+:4] >= nxt_q[4*k+:4]) ok = 1'b0;
            seen[nxt_p[4*k+:4]][nxt_q[4*k+:4]] = 1'b1;
          end
        end
        if (jac_next_step_q == jac_last_step_q) begin
          size = int'(jac_m_q) + int'(jac_m_q[0]);
          for (int i = 0; i < 16; i++)
          for (int j = 0; j < 16; j++) if ((i < j && j < size) != seen[i][j]) ok = 1'b0;
          for (int i = 0; i < 16; i++) seen[i] = '0;
          sweep_done_q <= 1'b1;
        end
        seen_q <= seen;
        sweep_ok_q <= ok;
      end
    end
  end

  every_pair_once_per_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done_q |-> sweep_ok_q);

  // A read's parity report reaches the mark three cycles after the request, so
  // no read of the last two cycles may be pending when a boundary decides.
  logic decide;
  logic [1:0] reads_q;
  logic reading;

  assign reading = jac_ms_a_rd_en_o || jac_ms_v_rd_en_o;
  assign decide = ((jac_state_q == S_STEP || jac_state_q == S_DRAIN) && step_ready) ||
      (jac_state_q == S_OFF && !ap_active_q && !vp_active_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= {reads_q[0], reading};
    end
  end

  report_before_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !reading && reads_q == '0);

  // a report never arrives once the job has been decided
  no_late_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      jac_own_o && jac_state_q > S_DRAIN |-> !ms_perr_valid_i);

  // nothing is owned while idle
  always @(posedge clk) begin
    if (rst_n && jac_state_q == 4'd0 && jac_own_o) $error("own while idle");
  end

endmodule

bind ej_jac ej_jac_chk u_jac_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .jac_ctx_valid_o (jac_ctx_valid_o),
    .mdl_ctx_ready_i (mdl_ctx_ready_i),
    .jac_esp_valid_o (jac_esp_valid_o),
    .esp_jac_ready_i (esp_jac_ready_i),
    .jac_ctx_o       (512'(jac_ctx_o)),
    .jac_own_o       (jac_own_o),
    .jac_rot_valid_o (jac_rot_valid_o),
    .jac_cor_valid_o (jac_cor_valid_o),
    .jac_ms_a_rd_en_o(jac_ms_a_rd_en_o),
    .jac_ms_a_wr_en_o(jac_ms_a_wr_en_o),
    .jac_ms_v_rd_en_o(jac_ms_v_rd_en_o),
    .jac_ms_v_wr_en_o(jac_ms_v_wr_en_o),
    .jac_state_q     (jac_state_q),
    .step_ready      (step_ready),
    .jobq_abort_i    (jobq_abort_i),
    .jac_m_q         (jac_m_q),
    .jac_next_step_q (jac_next_step_q),
    .jac_last_step_q (jac_last_step_q),
    .nxt_p           (nxt_p),
    .nxt_q           (nxt_q),
    .nxt_valid       (nxt_valid),
    .ap_active_q     (ap_active_q),
    .vp_active_q     (vp_active_q),
    .jac_perr_q      (jac_perr_q),
    .ms_perr_valid_i (ms_perr_valid_i)
);
