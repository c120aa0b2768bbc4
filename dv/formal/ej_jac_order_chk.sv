module ej_jac_order_chk (
    input logic clk,
    input logic rst_n,
    input logic [4:0] ord_m_i,
    input logic [3:0] ord_step_i,
    input logic [8*4-1:0] ord_p_o,
    input logic [8*4-1:0] ord_q_o,
    input logic [7:0] ord_valid_o,
    input logic ord_phantom_o,
    input logic [16*3-1:0] ord_col_pair_o,
    input logic [15:0] ord_col_side_o
);

  localparam PAIRS = 8;
  localparam IDX_W = 4;
  localparam PAIR_W = 3;
  localparam M_MIN = 4;
  localparam M_MAX = 16;

  // inputs behind each output
  logic live_q;
  logic [4:0] m_q;
  logic [3:0] step_q;
  logic col_live_q;
  logic [4:0] col_m_q;
  logic [8*4-1:0] col_p_q;
  logic [8*4-1:0] col_q_q;
  logic [7:0] col_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      m_q <= '0;
      step_q <= '0;
      col_live_q <= 1'b0;
      col_m_q <= '0;
    end else begin
      live_q <= 1'b1;
      m_q <= ord_m_i;
      step_q <= ord_step_i;
      col_live_q <= live_q;
      col_m_q <= m_q;
    end
  end

  always_ff @(posedge clk) begin
    col_p_q <= ord_p_o;
    col_q_q <= ord_q_o;
    col_valid_q <= ord_valid_o;
  end

  logic [4:0] size;
  logic [3:0] last_step;
  logic in_range;

  assign size = m_q + {4'd0, m_q[0]};
  assign last_step = size[3:0] - 4'd2;
  assign in_range = live_q && m_q >= M_MIN && m_q <= M_MAX && step_q <= last_step;

  function automatic logic [IDX_W-1:0] p_of(logic [PAIRS*IDX_W-1:0] p, int k);
    return p[IDX_W*k+:IDX_W];
  endfunction

  // disjoint pairs of one step
  function automatic logic step_well_formed();
    step_well_formed = (ord_phantom_o == m_q[0]);
    if (m_q[0] && {1'b0, p_of(ord_q_o, 0)} != m_q) step_well_formed = 1'b0;
    for (int k = 0; k < PAIRS; k++) begin
      if (ord_valid_o[k] != (k < int'(size[4:1]))) step_well_formed = 1'b0;
      if (ord_valid_o[k]) begin
        if (p_of(ord_p_o, k) >= p_of(ord_q_o, k)) step_well_formed = 1'b0;
        if ({1'b0, p_of(ord_q_o, k)} >= size) step_well_formed = 1'b0;
        if (k > 0 && {1'b0, p_of(ord_q_o, k)} >= m_q) step_well_formed = 1'b0;
        for (int l = k + 1; l < PAIRS; l++) begin
          if (ord_valid_o[l] && (p_of(
                  ord_p_o, k
              ) == p_of(
                  ord_p_o, l
              ) || p_of(
                  ord_p_o, k
              ) == p_of(
                  ord_q_o, l
              ) || p_of(
                  ord_q_o, k
              ) == p_of(
                  ord_p_o, l
              ) || p_of(
                  ord_q_o, k
              ) == p_of(
                  ord_q_o, l
              ))) begin
            step_well_formed = 1'b0;
          end
        end
      end
    end
  endfunction

  // column tables
  function automatic logic columns_match();
    columns_match = 1'b1;
    for (int k = 0; k < PAIRS; k++) begin
      if (col_valid_q[k]) begin
        if (ord_col_pair_o[PAIR_W*p_of(col_p_q, k)+:PAIR_W] != k[PAIR_W-1:0]) columns_match = 1'b0;
        if (ord_col_pair_o[PAIR_W*p_of(col_q_q, k)+:PAIR_W] != k[PAIR_W-1:0]) columns_match = 1'b0;
        if (ord_col_side_o[p_of(col_p_q, k)] || !ord_col_side_o[p_of(col_q_q, k)]) begin
          columns_match = 1'b0;
        end
      end
    end
  endfunction

  pairs_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) in_range |-> step_well_formed());

  column_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_live_q && col_m_q >= M_MIN && col_m_q <= M_MAX |-> columns_match());

  // pairs seen in this sweep
  logic new_step;
  logic [4:0] prev_m_q;
  logic [3:0] prev_step_q;
  logic prev_live_q;
  logic in_sweep_q;
  logic [255:0] seen_q;
  logic [255:0] step_pairs;
  logic [255:0] all_pairs;

  assign new_step = in_range && (!prev_live_q || m_q != prev_m_q || step_q != prev_step_q);

  always_comb begin
    step_pairs = '0;
    for (int k = 0; k < PAIRS; k++) begin
      if (ord_valid_o[k] && {1'b0, p_of(ord_q_o, k)} < m_q) begin
        step_pairs[{p_of(ord_p_o, k), p_of(ord_q_o, k)}] = 1'b1;
      end
    end
    all_pairs = '0;
    for (int p = 0; p < M_MAX; p++) begin
      for (int q = p + 1; q < M_MAX; q++) begin
        if (q < m_q) all_pairs[p*16+q] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_live_q <= 1'b0;
      prev_m_q <= '0;
      prev_step_q <= '0;
      in_sweep_q <= 1'b0;
      seen_q <= '0;
    end else begin
      prev_live_q <= in_range;
      prev_m_q <= m_q;
      prev_step_q <= step_q;
      if (new_step) begin
        if (step_q == 0) begin
          in_sweep_q <= 1'b1;
          seen_q <= step_pairs;
        end else if (in_sweep_q && m_q == prev_m_q && step_q == prev_step_q + 1'b1) begin
          seen_q <= seen_q | step_pairs;
        end else begin
          in_sweep_q <= 1'b0;
        end
      end
    end
  end

  // first cycle of each step
  logic [255:0] seen_now;
  logic in_order;

  assign in_order = (step_q == 0) || (in_sweep_q && m_q == prev_m_q &&
      step_q == prev_step_q + 1'b1);
  assign seen_now = (step_q == 0) ? step_pairs : (seen_q | step_pairs);

  // steps in order
  step_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_step && prev_live_q && m_q == prev_m_q |-> in_order);

  pair_once_per_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_step && in_order && step_q != 0 |-> (seen_q & step_pairs) == '0);

  every_pair_per_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_step && in_order && step_q == last_step |-> seen_now == all_pairs);

  whole_sweep :
  cover property (@(posedge clk) disable iff (!rst_n)
      new_step && in_order && step_q == last_step && m_q == 5'd16);

endmodule

bind ej_jac_order ej_jac_order_chk u_jac_order_chk (.*);

module ej_jac_pass_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] state,
    input logic [4:0] m,
    input logic wide,
    input logic [3:0] groups,
    input logic ap_active,
    input logic vp_active,
    input logic angles_done,
    input logic abort,
    input logic parity_error
);

  localparam ROT_LAT = 4;
  localparam OFF_STAGES = ROT_LAT + 5;
  localparam [3:0] S_APASS = 4'd4;
  localparam [3:0] S_OFF_WAIT = 4'd7;
  localparam [3:0] S_STEP = 4'd8;

  // Pass lengths of the row schedule. An A pass covers 16 row-pair slots per
  // group of four pairs, and a V pass one row, or half a row above M = 8, a
  // cycle. Above M = 8 the V pass starts when the A reads end.
  int unsigned rows;
  int unsigned a_cycles;
  int unsigned v_cycles;
  int unsigned v_offset;

  assign rows = wide ? 2 * m : m;
  assign a_cycles = 16 * groups + (wide ? 19 : 15);
  assign v_cycles = rows + (wide ? 15 : 13);
  assign v_offset = wide ? 16 * groups + 8 : a_cycles;

  int unsigned a_age_q;
  int unsigned v_age_q;
  int unsigned step_age_q;
  int unsigned off_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_age_q <= 0;
      v_age_q <= 0;
      step_age_q <= 0;
      off_age_q <= 0;
    end else begin
      a_age_q <= ap_active ? a_age_q + 1 : 0;
      v_age_q <= vp_active ? v_age_q + 1 : 0;
      step_age_q <= (ap_active || vp_active) ? step_age_q + 1 : 0;
      off_age_q <= (state == S_OFF_WAIT) ? off_age_q + 1 : 0;
    end
  end

  pass_step_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == S_STEP && !ap_active && !vp_active && angles_done && !abort && !parity_error |=>
      state == S_APASS && ap_active);
  pass_a_length :
  assert property (@(posedge clk) disable iff (!rst_n) ap_active |-> a_age_q < a_cycles);
  pass_v_length :
  assert property (@(posedge clk) disable iff (!rst_n) vp_active |-> v_age_q < v_cycles);
  pass_step_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      ap_active || vp_active |-> step_age_q < v_offset + v_cycles);
  pass_norm_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == S_OFF_WAIT |-> off_age_q < rows + OFF_STAGES);

  pass_whole_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      vp_active && step_age_q == v_offset + v_cycles - 1);

endmodule

bind ej_jac ej_jac_pass_chk u_jac_pass_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (jac_state_q),
    .m           (jac_m_q),
    .wide        (jac_wide_q),
    .groups      (jac_groups_q),
    .ap_active   (ap_active_q),
    .vp_active   (vp_active_q),
    .angles_done (ang_done),
    .abort       (jobq_abort_i),
    .parity_error(jac_perr_q)
);
