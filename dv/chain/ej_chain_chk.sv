module ej_chain_chk #(
    parameter int CTX_W = 463,
    parameter int TAG_LSB = 0,
    parameter int RING_LSB = 95,
    parameter int INDEX_LSB = 96,
    parameter int IDX_W = 10,
    parameter int CODE_LSB = 107,
    parameter int CODE_W = 3,
    parameter int CODE_OK = 0,
    parameter int CODE_ABORTED = 4,
    parameter int CODE_STORE_ERROR = 5,
    parameter int REC_W = 512,
    parameter int ADDR_W = 40,
    parameter bit HAS_ARMS = 1'b0,
    parameter int ARM_LSB = 0,
    parameter int ALT_M_LSB = 0,
    parameter int ALT_M_W = 1,
    parameter int ZERO_SIGNAL_BIT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [4:0] own,
    input logic prep_own,
    input logic cov_own,
    input logic jac_own,
    input logic mdl_own,
    input logic spec_own,

    input logic jobq_ctx_valid,
    input logic prep_ctx_ready,
    input logic [CTX_W-1:0] jobq_ctx,
    input logic prep_ctx_valid,
    input logic cov_ctx_ready,
    input logic [CTX_W-1:0] prep_ctx,
    input logic cov_ctx_valid,
    input logic jac_ctx_ready,
    input logic [CTX_W-1:0] cov_ctx,
    input logic jac_ctx_valid,
    input logic mdl_ctx_ready,
    input logic [CTX_W-1:0] jac_ctx,
    input logic mdl_ctx_valid,
    input logic spec_ctx_ready,
    input logic [CTX_W-1:0] mdl_ctx,
    input logic spec_ctx_valid,
    input logic res_ctx_ready,
    input logic [CTX_W-1:0] spec_ctx,

    input logic prep_rot_valid,
    input logic prep_snap_rd_en,
    input logic prep_cal_rd_en,
    input logic cov_rot_valid,
    input logic cov_ms_a_wr_en,
    input logic cov_ms_v_wr_en,
    input logic jac_rot_valid,
    input logic jac_cor_valid,
    input logic jac_ms_a_rd_en,
    input logic jac_ms_a_wr_en,
    input logic jac_ms_v_rd_en,
    input logic jac_ms_v_wr_en,
    input logic mdl_rot_valid,
    input logic spec_rot_valid,
    input logic spec_cor_valid,
    input logic spec_ms_v_rd_en,

    input logic rot_req_valid,
    input logic rot_valid,
    input logic cor_req_valid,
    input logic cor_valid,

    input logic res_rec_valid,
    input logic dma_rec_ready,
    input logic [ADDR_W-1:0] res_rec_addr,
    input logic [REC_W-1:0] res_rec_data,
    input logic dma_rec_done_valid,
    input logic res_rec_done
);

  localparam int OwnPrep = 0;
  localparam int OwnCov = 1;
  localparam int OwnJac = 2;
  localparam int OwnMdl = 3;
  localparam int OwnSpec = 4;
  localparam int Units = 5;
  localparam int KeyW = 32 + 1 + IDX_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // requests of each unit
  logic [Units-1:0] unit_req;

  assign unit_req[OwnPrep] = prep_rot_valid | prep_snap_rd_en | prep_cal_rd_en;
  assign unit_req[OwnCov] = cov_rot_valid | cov_ms_a_wr_en | cov_ms_v_wr_en;
  assign unit_req[OwnJac] = jac_rot_valid | jac_cor_valid | jac_ms_a_rd_en | jac_ms_a_wr_en |
      jac_ms_v_rd_en | jac_ms_v_wr_en;
  assign unit_req[OwnMdl] = mdl_rot_valid;
  assign unit_req[OwnSpec] = spec_rot_valid | spec_cor_valid | spec_ms_v_rd_en;

  // hops of the chain, hop u enters unit u and hop u + 1 leaves it
  logic [Units:0] hop_valid;
  logic [Units:0] hop_ready;
  logic [Units:0][CTX_W-1:0] hop_ctx;

  assign hop_valid = {
    spec_ctx_valid, mdl_ctx_valid, jac_ctx_valid, cov_ctx_valid, prep_ctx_valid, jobq_ctx_valid
  };
  assign hop_ready = {
    res_ctx_ready, spec_ctx_ready, mdl_ctx_ready, jac_ctx_ready, cov_ctx_ready, prep_ctx_ready
  };
  assign hop_ctx[0] = jobq_ctx;
  assign hop_ctx[1] = prep_ctx;
  assign hop_ctx[2] = cov_ctx;
  assign hop_ctx[3] = jac_ctx;
  assign hop_ctx[4] = mdl_ctx;
  assign hop_ctx[5] = spec_ctx;

  logic [Units:0] hop_take;
  assign hop_take = hop_valid & hop_ready;

  // ownership
  a_own_onehot :
  assert property ($onehot0(own))
  else $error("ej_chain_chk: owner vector %b", own);

  a_own_wiring :
  assert property (own == {spec_own, mdl_own, jac_own, cov_own, prep_own})
  else $error("ej_chain_chk: owner vector does not match the unit outputs");

  a_prep_takes_when_free :
  assert property (hop_take[0] |-> own == '0)
  else $error("ej_chain_chk: prep took a job while %b owns the chain", own);

  for (genvar u = 0; u < Units; u++) begin : g_unit
    a_no_req_without_own :
    assert property (!own[u] |-> !unit_req[u])
    else $error("ej_chain_chk: unit %0d requests without owning the chain", u);

    a_own_after_take :
    assert property (hop_take[u] |=> own[u])
    else $error("ej_chain_chk: unit %0d did not take ownership after its input handshake", u);

    a_own_until_give :
    assert property (own[u] && !hop_take[u+1] |=> own[u])
    else $error("ej_chain_chk: unit %0d dropped ownership before its output handshake", u);

    a_own_ends :
    assert property (hop_take[u+1] |=> !own[u] || hop_take[u])
    else $error("ej_chain_chk: unit %0d kept ownership after its output handshake", u);

    a_give_while_own :
    assert property (hop_take[u+1] |-> own[u])
    else $error("ej_chain_chk: unit %0d handed on a context it does not own", u);

    // a job that arrives with an error code uses no shared resource
    logic [CODE_W-1:0] code_q;
    always_ff @(posedge clk) begin
      if (hop_take[u]) code_q <= hop_ctx[u][CODE_LSB+:CODE_W];
    end

    a_error_job_idle :
    assert property (own[u] && code_q != CODE_W'(CODE_OK) |-> !unit_req[u])
    else $error("ej_chain_chk: unit %0d uses a shared resource for a job with code %0d", u, code_q);

    // A code other than OK passes unchanged. An OK job leaves OK or ABORTED, or
    // STORE_ERROR from the two units that read the matrix store.
    logic [CODE_W-1:0] code_out;
    assign code_out = hop_ctx[u+1][CODE_LSB+:CODE_W];

    a_code_outcome :
    assert property (hop_take[u+1] |-> code_out == code_q || code_q == CODE_W'(CODE_OK) &&
        (code_out == CODE_W'(CODE_ABORTED) ||
         code_out == CODE_W'(CODE_STORE_ERROR) && (u == OwnJac || u == OwnSpec)))
    else $error("ej_chain_chk: unit %0d turns code %0d into %0d", u, code_q, code_out);
  end

  for (genvar h = 0; h <= Units; h++) begin : g_hop
    a_ctx_hold :
    assert property (hop_valid[h] && !hop_ready[h] |=> hop_valid[h] && $stable(hop_ctx[h]))
    else $error("ej_chain_chk: context on hop %0d changed or dropped before its handshake", h);
  end

  // lane and cordic results all return before the owner changes
  int rot_out;
  int cor_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_out <= 0;
      cor_out <= 0;
    end else begin
      rot_out <= rot_out + int'(rot_req_valid) - int'(rot_valid);
      cor_out <= cor_out + int'(cor_req_valid) - int'(cor_valid);
    end
  end

  a_rot_result_expected :
  assert property (rot_valid |-> rot_out > 0 || rot_req_valid)
  else $error("ej_chain_chk: lane result with no request outstanding");

  a_cor_result_expected :
  assert property (cor_valid |-> cor_out > 0 || cor_req_valid)
  else $error("ej_chain_chk: cordic result with no request outstanding");

  a_rot_drained_at_handoff :
  assert property (|hop_take[Units:1] |-> rot_out - int'(rot_valid) == 0)
  else $error("ej_chain_chk: context handed on with %0d lane results outstanding", rot_out);

  a_cor_drained_at_handoff :
  assert property (|hop_take[Units:1] |-> cor_out - int'(cor_valid) == 0)
  else $error("ej_chain_chk: context handed on with %0d cordic results outstanding", cor_out);

  // every job leaves the chain once and in order
  logic [KeyW-1:0] job_queue[$];
  logic [KeyW-1:0] job_key_in;
  logic [KeyW-1:0] job_key_out;
  logic job_order_ok;
  int jobs_in;
  int jobs_out;

  function automatic logic [KeyW-1:0] job_key(logic [CTX_W-1:0] ctx);
    return {ctx[TAG_LSB+:32], ctx[RING_LSB], ctx[INDEX_LSB+:IDX_W]};
  endfunction

  assign job_key_in  = job_key(jobq_ctx);
  assign job_key_out = job_key(spec_ctx);

  // arm 0 of a 2-D job that goes on to arm 1 reaches res without ending its job
  logic job_held;
  logic job_ends;

  assign job_held = HAS_ARMS && spec_ctx[ALT_M_LSB+:ALT_M_W] != '0 && !spec_ctx[ARM_LSB] &&
      spec_ctx[CODE_LSB+:CODE_W] == CODE_W'(CODE_OK) && !spec_ctx[ZERO_SIGNAL_BIT];
  assign job_ends = hop_take[Units] && !job_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_queue.delete();
      job_order_ok <= 1'b1;
      jobs_in <= 0;
      jobs_out <= 0;
    end else begin
      if (hop_take[0]) begin
        job_queue.push_back(job_key_in);
        jobs_in <= jobs_in + 1;
      end
      if (hop_take[Units] && job_held) begin
        if (job_queue.size() == 0 || job_queue[0] != job_key_out) begin
          job_order_ok <= 1'b0;
          $error("ej_chain_chk: arm 0 of job %h reached res out of order", job_key_out);
        end
      end
      if (job_ends) begin
        jobs_out <= jobs_out + 1;
        if (job_queue.size() == 0) begin
          job_order_ok <= 1'b0;
          $error("ej_chain_chk: job %h reached res but was never accepted", job_key_out);
        end else begin
          if (job_queue[0] != job_key_out) begin
            job_order_ok <= 1'b0;
            $error("ej_chain_chk: job %h reached res, expected %h", job_key_out, job_queue[0]);
          end
          void'(job_queue.pop_front());
        end
      end
    end
  end

  a_job_order :
  assert property (job_order_ok)
  else $error("ej_chain_chk: job order or count broken");

  // every record request completes once
  int rec_formatting;
  int rec_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_formatting <= 0;
      rec_out <= 0;
    end else begin
      rec_formatting <= rec_formatting + int'(job_ends) - int'(res_rec_valid && dma_rec_ready);
      rec_out <= rec_out + int'(res_rec_valid && dma_rec_ready) - int'(dma_rec_done_valid);
    end
  end

  a_rec_req_has_job :
  assert property (res_rec_valid && dma_rec_ready |-> rec_formatting > 0)
  else $error("ej_chain_chk: record request without a job");

  a_rec_one_in_flight :
  assert property (res_rec_valid && dma_rec_ready |-> rec_out == 0)
  else $error("ej_chain_chk: second record request while one is in flight");

  a_rec_done_expected :
  assert property (dma_rec_done_valid |-> rec_out == 1)
  else $error("ej_chain_chk: record done with no record in flight");

  a_rec_done_reported :
  assert property (dma_rec_done_valid |=> res_rec_done)
  else $error("ej_chain_chk: record done not passed on by res");

  a_rec_done_once :
  assert property (res_rec_done |-> $past(dma_rec_done_valid))
  else $error("ej_chain_chk: res reported a record done that dma did not");

  a_rec_req_hold :
  assert property (res_rec_valid && !dma_rec_ready |=> res_rec_valid && $stable(
      {res_rec_addr, res_rec_data}
  ))
  else $error("ej_chain_chk: record request changed before its handshake");

  // dma picks the write beats from res_rec_data after the handshake
  a_rec_data_held :
  assert property (rec_out > 0 |-> $stable(res_rec_data))
  else $error("ej_chain_chk: record data changed while its write is in flight");

  final begin
    if ($test$plusargs(
            "chain_drained"
        ) && (job_queue.size() != 0 || rec_formatting != 0 || rec_out != 0))
      $error(
          "ej_chain_chk: %0d jobs, %0d records unwritten, %0d writes open at the end",
          job_queue.size(),
          rec_formatting,
          rec_out
      );
    $display("ej_chain_chk: %0d jobs accepted, %0d reached res", jobs_in, jobs_out);
  end

endmodule

bind ej_top ej_chain_chk #(
    .CTX_W(EJ_CTX_W),
    .TAG_LSB(EJ_X_TAG_LSB),
    .RING_LSB(EJ_X_RING_LSB),
    .INDEX_LSB(EJ_X_INDEX_LSB),
    .IDX_W(EJ_RING_IDX_W),
    .CODE_LSB(EJ_X_CODE_LSB),
    .CODE_W(EJ_CODE_W),
    .CODE_OK(int'(EJ_CODE_OK)),
    .CODE_ABORTED(int'(EJ_CODE_ABORTED)),
    .CODE_STORE_ERROR(int'(EJ_CODE_STORE_ERROR)),
    .REC_W(EJ_REC_W),
    .ADDR_W(EJ_ADDR_W),
    .HAS_ARMS(1'b1),
    .ARM_LSB(EJ_X_ARM_LSB),
    .ALT_M_LSB(EJ_X_ALT_M_LSB),
    .ALT_M_W(EJ_M_W),
    .ZERO_SIGNAL_BIT(EJ_X_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL)
) u_chain_chk (
    .clk(clk),
    .rst_n(rst_n_sync),
    .own(own),
    .prep_own(prep_own),
    .cov_own(cov_own),
    .jac_own(jac_own),
    .mdl_own(mdl_own),
    .spec_own(spec_own),
    .jobq_ctx_valid(jobq_ctx_valid),
    .prep_ctx_ready(prep_ctx_ready),
    .jobq_ctx(jobq_ctx),
    .prep_ctx_valid(prep_ctx_valid),
    .cov_ctx_ready(cov_ctx_ready),
    .prep_ctx(prep_ctx),
    .cov_ctx_valid(cov_ctx_valid),
    .jac_ctx_ready(jac_ctx_ready),
    .cov_ctx(cov_ctx),
    .jac_ctx_valid(jac_ctx_valid),
    .mdl_ctx_ready(mdl_ctx_ready),
    .jac_ctx(jac_ctx),
    .mdl_ctx_valid(mdl_ctx_valid),
    .spec_ctx_ready(spec_ctx_ready),
    .mdl_ctx(mdl_ctx),
    .spec_ctx_valid(spec_ctx_valid),
    .res_ctx_ready(res_ctx_ready),
    .spec_ctx(spec_ctx),
    .prep_rot_valid(prep_rot_valid),
    .prep_snap_rd_en(prep_snap_rd_en),
    .prep_cal_rd_en(prep_cal_rd_en),
    .cov_rot_valid(cov_rot_valid),
    .cov_ms_a_wr_en(cov_ms_a_wr_en),
    .cov_ms_v_wr_en(cov_ms_v_wr_en),
    .jac_rot_valid(jac_rot_valid),
    .jac_cor_valid(jac_cor_valid),
    .jac_ms_a_rd_en(jac_ms_a_rd_en),
    .jac_ms_a_wr_en(jac_ms_a_wr_en),
    .jac_ms_v_rd_en(jac_ms_v_rd_en),
    .jac_ms_v_wr_en(jac_ms_v_wr_en),
    .mdl_rot_valid(mdl_rot_valid),
    .spec_rot_valid(spec_rot_valid),
    .spec_cor_valid(spec_cor_valid),
    .spec_ms_v_rd_en(spec_ms_v_rd_en),
    .rot_req_valid(rot_req_valid),
    .rot_valid(rot_valid),
    .cor_req_valid(u_cor_mux.cor_req_valid),
    .cor_valid(cor_valid),
    .res_rec_valid(res_rec_valid),
    .dma_rec_ready(dma_rec_ready),
    .res_rec_addr(res_rec_addr),
    .res_rec_data(res_rec_data),
    .dma_rec_done_valid(dma_rec_done_valid),
    .res_rec_done(res_rec_done)
);
