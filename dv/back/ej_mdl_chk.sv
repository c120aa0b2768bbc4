module ej_mdl_chk #(
    parameter int CTX_W = 463,
    parameter int CODE_LSB = 107,
    parameter int CODE_W = 3,
    parameter int CODE_OK = 0,
    parameter int CODE_ABORTED = 4,
    parameter int L_LSB = 32,
    parameter int L_W = 6,
    parameter int M_LSB = 38,
    parameter int M_W = 5,
    parameter int NX_LSB = 104,
    parameter int NX_W = 3,
    parameter int TAG_W = 8,
    parameter int P1_BIT = 3,
    parameter int P2_BIT = 7,
    parameter int LANES = 4,
    parameter int B_W = 18
) (
    input logic clk,
    input logic rst_n,
    input logic own,
    input logic ctx_valid,
    input logic ctx_ready,
    input logic [CTX_W-1:0] ctx,
    input logic [CTX_W-1:0] in_ctx,
    input logic in_valid,
    input logic in_ready,
    input logic rot_valid,
    input logic [TAG_W-1:0] rot_tag,
    input logic [LANES*B_W-1:0] rot_b0,
    input logic rot_back
);

  // ownership
  assert property (@(posedge clk) disable iff (!rst_n) !own |-> !rot_valid)
  else $error("mdl requests a lane without owning the chain");

  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid |-> own)
  else $error("mdl offers a context it does not hold");

  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !own)
  else $error("mdl ready while holding a job");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |=> own)
  else $error("mdl does not take ownership after its input handshake");

  // output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctx_valid && !ctx_ready |=> ctx_valid && $stable(
      ctx
  ))
  else $error("mdl context changed while waiting");

  // a code other than OK passes unchanged, and an OK job leaves OK or ABORTED
  logic [CODE_W-1:0] in_code_q;
  logic [CODE_W-1:0] out_code;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) in_code_q <= in_ctx[CODE_LSB+:CODE_W];
  end

  assign out_code = ctx[CODE_LSB+:CODE_W];

  assert property (@(posedge clk) disable iff (!rst_n)
                   ctx_valid |-> out_code == in_code_q ||
                   (in_code_q == CODE_W'(CODE_OK) && out_code == CODE_W'(CODE_ABORTED)))
  else $error("mdl turns code %0d into %0d", in_code_q, out_code);

  // observation count of the job held
  int n_obs_q;
  int rank;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      n_obs_q <= 2 * (int'(in_ctx[L_LSB+:L_W]) - int'(in_ctx[M_LSB+:M_W]) + 1) *
          (int'(in_ctx[NX_LSB+:NX_W]) + 1);
    end
  end

  assign rank = (int'(ctx[M_LSB+:M_W]) < n_obs_q) ? int'(ctx[M_LSB+:M_W]) : n_obs_q;

  assert property (@(posedge clk) disable iff (!rst_n)
                   rot_valid && rot_tag[P2_BIT] |-> int'(rot_b0[B_W+:B_W]) == 2 * n_obs_q)
  else $error("mdl W_k operand %0d, expected 2N = %0d", rot_b0[B_W+:B_W], 2 * n_obs_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   rot_valid && rot_tag[P1_BIT] |-> int'(rot_b0[0+:B_W]) inside {[1 : rank]})
  else $error("mdl X_k count %0d outside 1 to r = %0d", rot_b0[0+:B_W], rank);

  // every lane result is taken before the hand-off
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid |-> !rot_back)
  else $error("mdl lane result after its context was offered");

endmodule

bind ej_mdl ej_mdl_chk #(
    .CTX_W(EJ_CTX_W),
    .CODE_LSB(EJ_X_CODE_LSB),
    .CODE_W(EJ_CODE_W),
    .CODE_OK(int'(EJ_CODE_OK)),
    .CODE_ABORTED(int'(EJ_CODE_ABORTED)),
    .L_LSB(EJ_X_L_LSB),
    .L_W(EJ_L_W),
    .M_LSB(EJ_X_M_LSB),
    .M_W(EJ_M_W),
    .NX_LSB(EJ_X_NX_LSB),
    .NX_W(EJ_SNAP_IDX_W),
    .TAG_W(EJ_ROT_TAG_W),
    .P1_BIT(TAG_P1_VALID),
    .P2_BIT(TAG_P2_VALID),
    .LANES(EJ_LANES),
    .B_W(EJ_LANE_B_W)
) u_mdl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .own(mdl_own_o),
    .ctx_valid(mdl_ctx_valid_o),
    .ctx_ready(spec_ctx_ready_i),
    .ctx(mdl_ctx_o),
    .in_ctx(jac_ctx_i),
    .in_valid(jac_ctx_valid_i),
    .in_ready(mdl_ctx_ready_o),
    .rot_valid(mdl_rot_valid_o),
    .rot_tag(mdl_rot_tag_o),
    .rot_b0(mdl_rot_b0_o),
    .rot_back(rot_valid_i && mdl_own_o)
);
