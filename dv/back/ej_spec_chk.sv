module ej_spec_chk #(
    parameter int CTX_W = 463,
    parameter int PEND_W = 6,
    parameter int K_W = 3,
    parameter int SLOTS = 4,
    parameter int KEY_W = 32,
    parameter int CODE_LSB = 107,
    parameter int CODE_W = 3,
    parameter int CODE_STORE_ERROR = 5,
    parameter int M_W = 5,
    parameter int BANKS = 8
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
    input logic cor_valid,
    input logic rd_en,
    input logic [PEND_W-1:0] cor_pend,
    input logic [PEND_W-1:0] rot_pend,
    input logic [K_W-1:0] found,
    input logic [K_W-1:0] k,
    input logic [SLOTS-1:0] min_used,
    input logic [SLOTS*KEY_W-1:0] min_key,
    input logic [SLOTS-1:0] out_used,
    input logic rd_half,
    input logic [BANKS-1:0] rd_keep,
    input logic [M_W-1:0] m,
    input logic [CODE_W-1:0] held_code,
    input logic perr_mark,
    input logic worked
);

  // ownership
  assert property (@(posedge clk) disable iff (!rst_n) !own |-> !rot_valid && !cor_valid && !rd_en)
  else $error("spec requests a shared resource without owning the chain");

  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid |-> own)
  else $error("spec offers a context it does not hold");

  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !own)
  else $error("spec ready while holding a job");

  // output handshake, with nothing outstanding
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctx_valid && !ctx_ready |=> ctx_valid && $stable(
      ctx
  ))
  else $error("spec context changed while waiting: %h", ctx ^ $past(ctx));

  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid |-> cor_pend == 0 && rot_pend == 0)
  else $error("spec hands on a job with results outstanding");

  // outstanding counts stay within the pipeline depths
  assert property (@(posedge clk) disable iff (!rst_n) cor_pend <= 20 && rot_pend <= 8)
  else $error("spec outstanding count out of range");

  // kept minima: at most K, packed from slot 0 and ordered by (D, bin)
  assert property (@(posedge clk) disable iff (!rst_n) own |-> found <= k)
  else $error("more minima kept than sources");

  // parity check of column reads: the elements below M, read or not
  for (genvar t = 0; t < BANKS; t++) begin : g_keep
    a_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rd_keep[t] == (rd_en && (BANKS * int'(rd_half) + t < int'(m))))
    else $error("spec keep bit %0d wrong for half %0d at M = %0d", t, rd_half, m);
  end

  // STORE_ERROR comes only from a parity report on the job, and a reported job never ends OK
  a_store_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctx_valid && ctx[CODE_LSB+:CODE_W] == CODE_W'(CODE_STORE_ERROR) |->
                   perr_mark || held_code == CODE_W'(CODE_STORE_ERROR))
  else $error("spec ends a job STORE_ERROR without a parity report");

  a_reported_not_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctx_valid && perr_mark && worked |-> ctx[CODE_LSB+:CODE_W] == CODE_W'(CODE_STORE_ERROR))
  else $error("spec ends a job with code %0d after a parity report", ctx[CODE_LSB+:CODE_W]);

  for (genvar s = 1; s < SLOTS; s++) begin : g_order
    assert property (@(posedge clk) disable iff (!rst_n)
                     min_used[s] |-> min_used[s-1] &&
                     (min_key[(s-1)*KEY_W+:KEY_W] < min_key[s*KEY_W+:KEY_W]))
    else $error("kept minima out of order");
    assert property (@(posedge clk) disable iff (!rst_n) out_used[s] |-> out_used[s-1])
    else $error("reported peaks not packed");
  end

endmodule

bind ej_spec ej_spec_chk #(
    .CTX_W(EJ_CTX_W),
    .PEND_W(SPEC_PEND_W),
    .K_W(EJ_K_W),
    .SLOTS(EJ_K_MAX),
    .KEY_W(SPEC_D_W + EJ_BIN_W),
    .CODE_LSB(EJ_X_CODE_LSB),
    .CODE_W(EJ_CODE_W),
    .CODE_STORE_ERROR(int'(EJ_CODE_STORE_ERROR)),
    .M_W(EJ_M_W),
    .BANKS(EJ_BANKS)
) u_spec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .own(spec_own_o),
    .ctx_valid(spec_ctx_valid_o),
    .ctx_ready(res_ctx_ready_i),
    .ctx(spec_ctx_o),
    .in_valid(mdl_ctx_valid_i),
    .in_ready(spec_ctx_ready_o),
    .rot_valid(spec_rot_valid_o),
    .cor_valid(spec_cor_valid_o),
    .rd_en(spec_ms_v_rd_en_o),
    .cor_pend(u_issue.spec_cor_pend_q),
    .rot_pend(u_issue.spec_rot_pend_q),
    .found(spec_found),
    .k(spec_k),
    .min_used(u_min.min_used_q),
    .min_key({
      u_min.min_d0_q[3*22+:22],
      u_min.min_bin_q[3*10+:10],
      u_min.min_d0_q[2*22+:22],
      u_min.min_bin_q[2*10+:10],
      u_min.min_d0_q[1*22+:22],
      u_min.min_bin_q[1*10+:10],
      u_min.min_d0_q[0*22+:22],
      u_min.min_bin_q[0*10+:10]
    }),
    .out_used(u_peak.u_rank.rank_used_q),
    .rd_half(spec_ms_v_rd_half_o),
    .rd_keep(spec_ms_v_rd_keep_o),
    .m(spec_m),
    .held_code(spec_ctx_q[EJ_X_CODE_LSB+:EJ_CODE_W]),
    .perr_mark(spec_perr_q),
    .worked(spec_worked_q)
);
