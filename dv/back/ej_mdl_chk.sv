module ej_mdl_chk #(
    parameter int CTX_W = 463
) (
    input logic clk,
    input logic rst_n,
    input logic own,
    input logic ctx_valid,
    input logic ctx_ready,
    input logic [CTX_W-1:0] ctx,
    input logic in_valid,
    input logic in_ready,
    input logic rot_valid,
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

  // every lane result is taken before the hand-off
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid |-> !rot_back)
  else $error("mdl lane result after its context was offered");

endmodule

bind ej_mdl ej_mdl_chk #(
    .CTX_W(EJ_CTX_W)
) u_mdl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .own(mdl_own_o),
    .ctx_valid(mdl_ctx_valid_o),
    .ctx_ready(spec_ctx_ready_i),
    .ctx(mdl_ctx_o),
    .in_valid(jac_ctx_valid_i),
    .in_ready(mdl_ctx_ready_o),
    .rot_valid(mdl_rot_valid_o),
    .rot_back(rot_valid_i && mdl_own_o)
);
