module ej_esp_chk (
    clk,
    rst_n,
    mdl_ctx_valid_i,
    esp_ctx_ready_o,
    esp_ctx_valid_o,
    spec_ctx_ready_i,
    esp_jac_valid_o,
    jac_ctx_ready_i,
    esp_jac_ctx_o,
    jac_esp_valid_i,
    esp_jac_ready_o,
    esp_own_o,
    esp_rot_valid_o,
    esp_rot_op_o,
    esp_rot_b0_o,
    esp_rot_b1_o,
    rot_valid_i,
    esp_cor_valid_o,
    cor_valid_i,
    esp_ms_v_rd_en_o,
    esp_ms_a_wr_en_o,
    esp_ms_a_wr_col_o,
    esp_ms_a_wr_line_o,
    esp_ms_a_wr_half_o,
    esp_ms_a_wr_mask_o,
    esp_ms_a_wr_data_o,
    esp_ms_v_wr_en_o,
    esp_ms_v_wr_line_o,
    esp_ms_v_wr_half_o,
    esp_ms_v_wr_mask_o,
    esp_ms_v_wr_data_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input logic clk;
  input logic rst_n;
  input logic mdl_ctx_valid_i;
  input logic esp_ctx_ready_o;
  input logic esp_ctx_valid_o;
  input logic spec_ctx_ready_i;
  input logic esp_jac_valid_o;
  input logic jac_ctx_ready_i;
  input logic [EJ_CTX_W-1:0] esp_jac_ctx_o;
  input logic jac_esp_valid_i;
  input logic esp_jac_ready_o;
  input logic esp_own_o;
  input logic esp_rot_valid_o;
  input logic [EJ_ROT_OP_W-1:0] esp_rot_op_o;
  input logic [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b0_o;
  input logic [EJ_LANES*EJ_LANE_B_W-1:0] esp_rot_b1_o;
  input logic rot_valid_i;
  input logic esp_cor_valid_o;
  input logic cor_valid_i;
  input logic esp_ms_v_rd_en_o;
  input logic esp_ms_a_wr_en_o;
  input logic esp_ms_a_wr_col_o;
  input logic [EJ_IDX_W-1:0] esp_ms_a_wr_line_o;
  input logic esp_ms_a_wr_half_o;
  input logic [EJ_BANKS-1:0] esp_ms_a_wr_mask_o;
  input logic [EJ_BANKS*EJ_A_W-1:0] esp_ms_a_wr_data_o;
  input logic esp_ms_v_wr_en_o;
  input logic [EJ_IDX_W-1:0] esp_ms_v_wr_line_o;
  input logic esp_ms_v_wr_half_o;
  input logic [EJ_BANKS-1:0] esp_ms_v_wr_mask_o;
  input logic [EJ_BANKS*EJ_V_W-1:0] esp_ms_v_wr_data_o;

  localparam N = 16;
  localparam [EJ_V_W-1:0] V_ONE = (1 << (EJ_V_W - 1)) - 1;

  // Largest 1 - cos operand. A remainder of at most 45 degrees with the CORDIC
  // error limit of 1.5 LSB gives at most 153,561, and the arithmetic document
  // bounds c' by 0.293 x 2^19 (153,616), so the check sits between the two.
  localparam int C_PRIME_MAX = 153600;

  // sin 45 degrees in the lane format, rnd((2^22 sin 45 + 1.5) / 2^5)
  localparam int SINE_MAX = 92682;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic job_in;
  logic to_jac;
  logic to_spec;
  logic from_jac;
  logic any_req;

  assign job_in = mdl_ctx_valid_i && esp_ctx_ready_o;
  assign to_jac = esp_jac_valid_o && jac_ctx_ready_i;
  assign to_spec = esp_ctx_valid_o && spec_ctx_ready_i;
  assign from_jac = jac_esp_valid_i && esp_jac_ready_o;
  assign any_req = esp_rot_valid_o || esp_cor_valid_o || esp_ms_v_rd_en_o || esp_ms_a_wr_en_o ||
      esp_ms_v_wr_en_o;

  // requests only while owning
  a_esp_req_owned :
  assert property (any_req |-> esp_own_o)
  else $error("ej_esp_chk: request while ej_esp does not own the chain");

  a_esp_one_output :
  assert property (!(esp_jac_valid_o && esp_ctx_valid_o))
  else $error("ej_esp_chk: context offered to ej_jac and ej_spec at once");

  a_esp_offer_owned :
  assert property (esp_jac_valid_o || esp_ctx_valid_o |-> esp_own_o)
  else $error("ej_esp_chk: context offered while ej_esp does not own the chain");

  // rotation operands of every lane
  function automatic logic rotate_in_range(logic [71:0] c_prime, logic [71:0] sine);
    rotate_in_range = 1'b1;
    for (int l = 0; l < EJ_LANES; l++) begin
      if (int'(c_prime[l*EJ_LANE_B_W+:EJ_LANE_B_W]) > C_PRIME_MAX) rotate_in_range = 1'b0;
      if (int'($signed(sine[l*EJ_LANE_B_W+:EJ_LANE_B_W])) > SINE_MAX ||
          int'($signed(sine[l*EJ_LANE_B_W+:EJ_LANE_B_W])) < -SINE_MAX) begin
        rotate_in_range = 1'b0;
      end
    end
  endfunction

  a_esp_rotate_range :
  assert property (esp_rot_valid_o && esp_rot_op_o == EJ_ROT_OP_ROTATE |->
      rotate_in_range(esp_rot_b0_o, esp_rot_b1_o))
  else $error("ej_esp_chk: ROTATE operands c' %h, s %h beyond 45 degrees", esp_rot_b0_o, esp_rot_b1_o);

  // results outstanding, counted from the requests of ej_esp only
  int rot_open;
  int cor_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_open <= 0;
      cor_open <= 0;
    end else begin
      rot_open <= rot_open + int'(esp_rot_valid_o) - int'(rot_valid_i && rot_open > 0);
      cor_open <= cor_open + int'(esp_cor_valid_o) - int'(cor_valid_i && cor_open > 0);
    end
  end

  a_esp_drained :
  assert property (to_jac || to_spec |->
      !esp_rot_valid_o && !esp_cor_valid_o &&
      rot_open == int'(rot_valid_i && rot_open > 0) && cor_open == int'(cor_valid_i && cor_open > 0))
  else $error("ej_esp_chk: context handed on with %0d lane and %0d CORDIC results outstanding",
              rot_open, cor_open);

  // A and V of the second solve as ej_esp wrote them in this job
  logic [EJ_A_W-1:0] a_q[N][N];
  logic [EJ_V_W-1:0] v_q[N][N];
  logic [N-1:0] a_written_q[N];
  logic [N-1:0] v_written_q[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        a_written_q[i] <= '0;
        v_written_q[i] <= '0;
      end
    end else if (job_in) begin
      for (int i = 0; i < N; i++) begin
        a_written_q[i] <= '0;
        v_written_q[i] <= '0;
      end
    end else begin
      for (int t = 0; t < EJ_BANKS; t++) begin
        automatic int along = int'({esp_ms_a_wr_half_o, 3'(t)});
        automatic int line = int'(esp_ms_a_wr_line_o);
        automatic int row = esp_ms_a_wr_col_o ? along : line;
        automatic int col = esp_ms_a_wr_col_o ? line : along;
        if (esp_ms_a_wr_en_o && esp_ms_a_wr_mask_o[t]) begin
          a_q[row][col] <= esp_ms_a_wr_data_o[t*EJ_A_W+:EJ_A_W];
          a_written_q[row][col] <= 1'b1;
        end
        if (esp_ms_v_wr_en_o && esp_ms_v_wr_mask_o[t]) begin
          v_q[esp_ms_v_wr_line_o][{esp_ms_v_wr_half_o, 3'(t)}] <= esp_ms_v_wr_data_o[t*EJ_V_W+:EJ_V_W];
          v_written_q[esp_ms_v_wr_line_o][{esp_ms_v_wr_half_o, 3'(t)}] <= 1'b1;
        end
      end
    end
  end

  // the context of the second solve
  int size;
  logic [EJ_K_W-1:0] sources;
  logic [EJ_X_TRACE_W-1:0] trace;

  assign size = int'(esp_jac_ctx_o[EJ_X_M_LSB+:EJ_M_W]);
  assign sources = esp_jac_ctx_o[EJ_X_K_LSB+:EJ_K_W];
  assign trace = esp_jac_ctx_o[EJ_X_TRACE_LSB+:EJ_X_TRACE_W];

  function automatic logic solve_ready();
    logic [EJ_X_TRACE_W-1:0] sum;
    solve_ready = 1'b1;
    sum = '0;
    for (int i = 0; i < N; i++) begin
      if (i < size) sum = sum + {{(EJ_X_TRACE_W - EJ_A_W) {a_q[i][i][EJ_A_W-1]}}, a_q[i][i]};
      for (int j = 0; j < N; j++) begin
        if (i < size && j < size) begin
          if (!a_written_q[i][j] || !v_written_q[i][j]) solve_ready = 1'b0;
          else if (a_q[i][j] != a_q[j][i]) solve_ready = 1'b0;
          else if (v_q[i][j] != ((i == j) ? V_ONE : '0)) solve_ready = 1'b0;
        end
      end
    end
    if (sum != trace) solve_ready = 1'b0;
  endfunction

  a_esp_solve_context :
  assert property (esp_jac_valid_o |-> esp_jac_ctx_o[EJ_X_PASS_LSB] &&
      sources >= 2 && sources <= EJ_K_MAX && size == 2 * int'(sources))
  else $error("ej_esp_chk: second solve with PASS %b, K %0d, M %0d", esp_jac_ctx_o[EJ_X_PASS_LSB],
              sources, size);

  a_esp_solve_symmetric :
  assert property (to_jac |-> solve_ready())
  else $error("ej_esp_chk: A of the second solve not symmetric, not fully written, V not the identity or TRACE not its trace");

  // one return for each context handed to ej_jac
  logic solving_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) solving_q <= 1'b0;
    else if (to_jac) solving_q <= 1'b1;
    else if (from_jac) solving_q <= 1'b0;
  end

  a_esp_return_expected :
  assert property (from_jac |-> solving_q)
  else $error("ej_esp_chk: context returned by ej_jac that ej_esp did not hand over");

  a_esp_no_own_while_solving :
  assert property (solving_q |-> !esp_own_o && !to_spec)
  else $error("ej_esp_chk: ej_esp owns the chain or hands on while ej_jac solves its matrix");

  c_esp_solve :
  cover property (to_jac);
  c_esp_rotate :
  cover property (esp_rot_valid_o && esp_rot_op_o == EJ_ROT_OP_ROTATE);

endmodule

bind ej_esp ej_esp_chk u_esp_chk (.*);
