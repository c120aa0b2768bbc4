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
    parameter int PASS_LSB = 462,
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

    input logic [5:0] own,
    input logic prep_own,
    input logic cov_own,
    input logic jac_own,
    input logic mdl_own,
    input logic spec_own,
    input logic esp_own,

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
    input logic esp_ctx_ready,
    input logic [CTX_W-1:0] mdl_ctx,
    input logic esp_ctx_valid,
    input logic spec_ctx_ready,
    input logic [CTX_W-1:0] esp_ctx,
    input logic spec_ctx_valid,
    input logic res_ctx_ready,
    input logic [CTX_W-1:0] spec_ctx,
    input logic esp_jac_valid,
    input logic [CTX_W-1:0] esp_jac_ctx,
    input logic jac_esp_valid,
    input logic esp_jac_ready,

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
    input logic esp_rot_valid,
    input logic esp_cor_valid,
    input logic esp_ms_v_rd_en,
    input logic esp_ms_a_wr_en,
    input logic esp_ms_v_wr_en,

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
  localparam int OwnEsp = 5;
  localparam int Units = 6;
  localparam int KeyW = 32 + 1 + IDX_W;

  // hops, with the loop through ej_jac last
  localparam int HopJobq = 0;
  localparam int HopPrep = 1;
  localparam int HopCov = 2;
  localparam int HopJac = 3;
  localparam int HopMdl = 4;
  localparam int HopEsp = 5;
  localparam int HopSpec = 6;
  localparam int HopEspJac = 7;
  localparam int HopJacEsp = 8;
  localparam int Hops = 9;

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
  assign unit_req[OwnEsp] = esp_rot_valid | esp_cor_valid | esp_ms_v_rd_en | esp_ms_a_wr_en |
      esp_ms_v_wr_en;

  logic [Hops-1:0] hop_valid;
  logic [Hops-1:0] hop_ready;
  logic [Hops-1:0][CTX_W-1:0] hop_ctx;

  assign hop_valid = {
    jac_esp_valid, esp_jac_valid, spec_ctx_valid, esp_ctx_valid, mdl_ctx_valid, jac_ctx_valid,
    cov_ctx_valid, prep_ctx_valid, jobq_ctx_valid
  };
  assign hop_ready = {
    esp_jac_ready, jac_ctx_ready, res_ctx_ready, spec_ctx_ready, esp_ctx_ready, mdl_ctx_ready,
    jac_ctx_ready, cov_ctx_ready, prep_ctx_ready
  };
  assign hop_ctx[HopJobq] = jobq_ctx;
  assign hop_ctx[HopPrep] = prep_ctx;
  assign hop_ctx[HopCov] = cov_ctx;
  assign hop_ctx[HopJac] = jac_ctx;
  assign hop_ctx[HopMdl] = mdl_ctx;
  assign hop_ctx[HopEsp] = esp_ctx;
  assign hop_ctx[HopSpec] = spec_ctx;
  assign hop_ctx[HopEspJac] = esp_jac_ctx;
  assign hop_ctx[HopJacEsp] = jac_ctx;

  logic [Hops-1:0] hop_take;
  assign hop_take = hop_valid & hop_ready;

  // input and output handshakes of each unit
  logic [Units-1:0] unit_in;
  logic [Units-1:0] unit_out;
  logic [Units-1:0][CTX_W-1:0] in_ctx;
  logic [Units-1:0][CTX_W-1:0] out_ctx;

  assign unit_in[OwnPrep] = hop_take[HopJobq];
  assign unit_in[OwnCov] = hop_take[HopPrep];
  assign unit_in[OwnJac] = hop_take[HopCov] | hop_take[HopEspJac];
  assign unit_in[OwnMdl] = hop_take[HopJac];
  assign unit_in[OwnSpec] = hop_take[HopEsp];
  assign unit_in[OwnEsp] = hop_take[HopMdl] | hop_take[HopJacEsp];

  assign unit_out[OwnPrep] = hop_take[HopPrep];
  assign unit_out[OwnCov] = hop_take[HopCov];
  assign unit_out[OwnJac] = hop_take[HopJac] | hop_take[HopJacEsp];
  assign unit_out[OwnMdl] = hop_take[HopMdl];
  assign unit_out[OwnSpec] = hop_take[HopSpec];
  assign unit_out[OwnEsp] = hop_take[HopEsp] | hop_take[HopEspJac];

  assign in_ctx[OwnPrep] = jobq_ctx;
  assign in_ctx[OwnCov] = prep_ctx;
  assign in_ctx[OwnJac] = hop_take[HopEspJac] ? esp_jac_ctx : cov_ctx;
  assign in_ctx[OwnMdl] = jac_ctx;
  assign in_ctx[OwnSpec] = esp_ctx;
  assign in_ctx[OwnEsp] = hop_take[HopJacEsp] ? jac_ctx : mdl_ctx;

  assign out_ctx[OwnPrep] = prep_ctx;
  assign out_ctx[OwnCov] = cov_ctx;
  assign out_ctx[OwnJac] = jac_ctx;
  assign out_ctx[OwnMdl] = mdl_ctx;
  assign out_ctx[OwnSpec] = spec_ctx;
  assign out_ctx[OwnEsp] = hop_take[HopEspJac] ? esp_jac_ctx : esp_ctx;

  // ownership
  a_own_onehot :
  assert property ($onehot0(own))
  else $error("ej_chain_chk: owner vector %b", own);

  a_own_wiring :
  assert property (own == {esp_own, spec_own, mdl_own, jac_own, cov_own, prep_own})
  else $error("ej_chain_chk: owner vector does not match the unit outputs");

  a_prep_takes_when_free :
  assert property (hop_take[HopJobq] |-> own == '0)
  else $error("ej_chain_chk: prep took a job while %b owns the chain", own);

  for (genvar u = 0; u < Units; u++) begin : g_unit
    a_no_req_without_own :
    assert property (!own[u] |-> !unit_req[u])
    else $error("ej_chain_chk: unit %0d requests without owning the chain", u);

    a_own_after_take :
    assert property (unit_in[u] |=> own[u])
    else $error("ej_chain_chk: unit %0d did not take ownership after its input handshake", u);

    a_own_until_give :
    assert property (own[u] && !unit_out[u] |=> own[u])
    else $error("ej_chain_chk: unit %0d dropped ownership before its output handshake", u);

    a_own_ends :
    assert property (unit_out[u] |=> !own[u] || unit_in[u])
    else $error("ej_chain_chk: unit %0d kept ownership after its output handshake", u);

    a_give_while_own :
    assert property (unit_out[u] |-> own[u])
    else $error("ej_chain_chk: unit %0d handed on a context it does not own", u);

    // a job that arrives with an error code uses no shared resource
    logic [CODE_W-1:0] code_q;
    always_ff @(posedge clk) begin
      if (unit_in[u]) code_q <= in_ctx[u][CODE_LSB+:CODE_W];
    end

    a_error_job_idle :
    assert property (own[u] && code_q != CODE_W'(CODE_OK) |-> !unit_req[u])
    else $error("ej_chain_chk: unit %0d uses a shared resource for a job with code %0d", u, code_q);

    // A code other than OK passes unchanged. An OK job leaves OK or ABORTED, or
    // STORE_ERROR from the units that read the matrix store.
    logic [CODE_W-1:0] code_out;
    assign code_out = out_ctx[u][CODE_LSB+:CODE_W];

    a_code_outcome :
    assert property (unit_out[u] |-> code_out == code_q || code_q == CODE_W'(CODE_OK) &&
        (code_out == CODE_W'(CODE_ABORTED) ||
         code_out == CODE_W'(CODE_STORE_ERROR) && (u == OwnJac || u == OwnSpec || u == OwnEsp)))
    else $error("ej_chain_chk: unit %0d turns code %0d into %0d", u, code_q, code_out);
  end

  for (genvar h = 0; h < Hops; h++) begin : g_hop
    a_ctx_hold :
    assert property (hop_valid[h] && !hop_ready[h] |=> hop_valid[h] && $stable(hop_ctx[h]))
    else $error("ej_chain_chk: context on hop %0d changed or dropped before its handshake", h);

    // PASS is set only on the way into and out of the second solve
    a_pass_only_in_loop :
    assert property (hop_valid[h] |-> hop_ctx[h][PASS_LSB] == (h == HopEspJac || h == HopJacEsp))
    else $error("ej_chain_chk: context on hop %0d with PASS %b", h, hop_ctx[h][PASS_LSB]);
  end

  // the loop through ej_jac
  a_jac_one_offer :
  assert property (!(cov_ctx_valid && esp_jac_valid))
  else $error("ej_chain_chk: ej_cov and ej_esp both offer ej_jac a context");

  a_jac_one_output :
  assert property (!(jac_ctx_valid && jac_esp_valid))
  else $error("ej_chain_chk: ej_jac offers its context to ej_mdl and ej_esp at once");

  a_esp_one_output :
  assert property (!(esp_ctx_valid && esp_jac_valid))
  else $error("ej_chain_chk: ej_esp offers its context to ej_spec and ej_jac at once");

  logic loop_open_q;
  logic [KeyW:0] loop_key_q;
  logic loop_ok_q;

  function automatic logic [KeyW:0] loop_key(logic [CTX_W-1:0] ctx);
    return {ctx[TAG_LSB+:32], ctx[RING_LSB], ctx[INDEX_LSB+:IDX_W], HAS_ARMS && ctx[ARM_LSB]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_open_q <= 1'b0;
      loop_ok_q <= 1'b1;
    end else begin
      if (hop_take[HopEspJac]) begin
        loop_open_q <= 1'b1;
        loop_key_q  <= loop_key(esp_jac_ctx);
        if (loop_open_q) begin
          loop_ok_q <= 1'b0;
          $error("ej_chain_chk: second solve handed to ej_jac while one is open");
        end
      end
      if (hop_take[HopJacEsp]) begin
        loop_open_q <= 1'b0;
        if (!loop_open_q || loop_key_q != loop_key(jac_ctx)) begin
          loop_ok_q <= 1'b0;
          $error("ej_chain_chk: ej_jac returned %h, open %b with %h", loop_key(jac_ctx), loop_open_q,
                 loop_key_q);
        end
      end
      if (loop_open_q && (hop_take[HopJobq] || hop_take[HopCov] || hop_take[HopJac] ||
                          hop_take[HopMdl] || hop_take[HopEsp])) begin
        loop_ok_q <= 1'b0;
        $error("ej_chain_chk: a context moved outside the loop while ej_jac solves for ej_esp");
      end
    end
  end

  a_loop_order :
  assert property (loop_ok_q)
  else $error("ej_chain_chk: second solve lost, duplicated or reordered");

  a_loop_owner :
  assert property (loop_open_q |-> !esp_own && !cov_ctx_valid && !jac_ctx_valid)
  else $error("ej_chain_chk: ej_esp owns the chain or ej_jac serves another context during the second solve");

  c_loop :
  cover property (hop_take[HopJacEsp]);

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
  assert property (|unit_out |-> rot_out - int'(rot_valid) == 0)
  else $error("ej_chain_chk: context handed on with %0d lane results outstanding", rot_out);

  a_cor_drained_at_handoff :
  assert property (|unit_out |-> cor_out - int'(cor_valid) == 0)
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
  assign job_ends = hop_take[HopSpec] && !job_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_queue.delete();
      job_order_ok <= 1'b1;
      jobs_in <= 0;
      jobs_out <= 0;
    end else begin
      if (hop_take[HopJobq]) begin
        job_queue.push_back(job_key_in);
        jobs_in <= jobs_in + 1;
      end
      if (hop_take[HopSpec] && job_held) begin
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
    .PASS_LSB(EJ_X_PASS_LSB),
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
    .esp_own(esp_own),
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
    .esp_ctx_ready(esp_ctx_ready),
    .mdl_ctx(mdl_ctx),
    .esp_ctx_valid(esp_ctx_valid),
    .spec_ctx_ready(spec_ctx_ready),
    .esp_ctx(esp_ctx),
    .spec_ctx_valid(spec_ctx_valid),
    .res_ctx_ready(res_ctx_ready),
    .spec_ctx(spec_ctx),
    .esp_jac_valid(esp_jac_valid),
    .esp_jac_ctx(esp_jac_ctx),
    .jac_esp_valid(jac_esp_valid),
    .esp_jac_ready(esp_jac_ready),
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
    .esp_rot_valid(esp_rot_valid),
    .esp_cor_valid(esp_cor_valid),
    .esp_ms_v_rd_en(esp_ms_v_rd_en),
    .esp_ms_a_wr_en(esp_ms_a_wr_en),
    .esp_ms_v_wr_en(esp_ms_v_wr_en),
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
