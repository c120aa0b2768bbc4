module ej_chain_chk_tb;

  localparam int CtxW = 128;
  localparam int TagLsb = 0;
  localparam int RingLsb = 32;
  localparam int IndexLsb = 33;
  localparam int CodeLsb = 43;
  localparam int PassLsb = 46;
  localparam int LoopBit = TagLsb + 2;
  localparam int Units = 6;
  localparam int PosJac = 2;
  localparam int PosEsp = 4;
  localparam int RotLat = 4;

  // fault to inject, 0 for none
  localparam int FaultNone = 0;
  localparam int FaultTwoOwners = 1;
  localparam int FaultStrayRequest = 2;
  localparam int FaultLostJob = 3;
  localparam int FaultSwappedJob = 4;
  localparam int FaultEarlyHandoff = 5;
  localparam int FaultSecondRecord = 6;
  localparam int FaultStrayDone = 7;
  localparam int FaultErrorJobWorks = 8;
  localparam int FaultCtxChanged = 9;
  localparam int FaultCodeForged = 10;
  localparam int FaultLoopToMdl = 11;
  localparam int FaultLoopLost = 12;
  localparam int FaultEspStray = 13;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int fault = FaultNone;
  int jobs = 200;
  int fault_at = 40;

  // chain model
  logic [Units:0] hop_valid;
  logic [Units:0] hop_ready;
  logic [Units:0] hop_take;
  logic [CtxW-1:0] hop_ctx[Units+1];
  logic [Units-1:0] own;
  logic [Units-1:0] own_q;
  logic [Units-1:0] unit_in;
  logic [Units-1:0] unit_out;
  logic [CtxW-1:0] in_ctx[Units];
  logic loop_valid_q;
  logic ret_valid_q;
  logic esp_wait_q;
  logic esp_jac_take;
  logic jac_esp_take;
  logic stray_esp;
  logic [Units-1:0] out_valid_q;
  logic [CtxW-1:0] ctx_q[Units];
  int work_q[Units];
  logic [Units-1:0] coin_q;
  logic [Units-1:0] req;
  logic [Units-1:0] ok;

  logic jobq_valid_q;
  logic [CtxW-1:0] jobq_ctx_q;
  int job_count;
  int jobs_done;

  logic [RotLat-1:0] rot_pipe_q;
  logic rot_req_valid;
  logic rot_valid;
  int rot_open;

  logic res_busy_q;
  logic rec_valid_q;
  logic rec_ready;
  int rec_wait_q;
  logic rec_done_q;
  logic res_rec_done_q;
  logic [511:0] rec_data_q;

  logic stray_own;
  logic stray_req;
  logic stray_rec;
  logic stray_done;

  // units in chain order prep, cov, jac, mdl, esp, spec; the loop goes from
  // esp to jac and back
  assign hop_valid[0] = jobq_valid_q;
  assign hop_ctx[0]   = jobq_ctx_q;
  for (genvar u = 0; u < Units; u++) begin : g_hop
    assign hop_valid[u+1] = out_valid_q[u];
    assign hop_ctx[u+1] = ctx_q[u];
    assign hop_ready[u] = (u == 0) ? (own_q == '0) : (u == PosEsp) ? !own_q[u] && !esp_wait_q : !own_q[u];
    assign ok[u] = ctx_q[u][CodeLsb+:3] == 3'd0 || (fault == FaultErrorJobWorks);
    assign req[u] = own_q[u] && work_q[u] > 0 && coin_q[u] && ok[u];
  end
  assign hop_ready[Units] = !res_busy_q;
  assign hop_take = hop_valid & hop_ready;
  assign esp_jac_take = loop_valid_q && !own_q[PosJac];
  assign jac_esp_take = ret_valid_q && esp_wait_q;
  for (genvar u = 0; u < Units; u++) begin : g_take
    assign unit_in[u] = hop_take[u] || (u == PosJac && esp_jac_take) || (u == PosEsp && jac_esp_take);
    assign unit_out[u] = hop_take[u+1] || (u == PosJac && jac_esp_take) || (u == PosEsp && esp_jac_take);
    assign in_ctx[u] = (u == PosJac && esp_jac_take) ? ctx_q[PosEsp] :
        (u == PosEsp && jac_esp_take) ? ctx_q[PosJac] : hop_ctx[u];
  end
  assign own = {own_q[4], own_q[5], own_q[3:0]} | {5'd0, stray_own};
  assign rot_req_valid = |req;
  assign rot_valid = rot_pipe_q[RotLat-1];
  assign rec_ready = rec_wait_q == 0;

  function automatic logic [CtxW-1:0] new_ctx(int n);
    logic [CtxW-1:0] c = '0;
    c[TagLsb+:32] = 32'(n);
    c[RingLsb] = 1'($urandom);
    c[IndexLsb+:10] = 10'(n);
    c[CodeLsb+:3] = ($urandom % 4 == 0) ? 3'(1 + $urandom % 4) : 3'd0;
    return c;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= '0;
      out_valid_q <= '0;
      coin_q <= '0;
      jobq_valid_q <= 1'b0;
      jobq_ctx_q <= '0;
      job_count <= 0;
      jobs_done <= 0;
      rot_pipe_q <= '0;
      rot_open <= 0;
      res_busy_q <= 1'b0;
      rec_valid_q <= 1'b0;
      rec_wait_q <= 0;
      rec_done_q <= 1'b0;
      res_rec_done_q <= 1'b0;
      loop_valid_q <= 1'b0;
      ret_valid_q <= 1'b0;
      esp_wait_q <= 1'b0;
      for (int u = 0; u < Units; u++) begin
        work_q[u] <= 0;
        ctx_q[u]  <= '0;
      end
    end else begin
      coin_q <= Units'($urandom);
      rot_pipe_q <= {rot_pipe_q[RotLat-2:0], rot_req_valid};
      rot_open <= rot_open + int'(rot_req_valid) - int'(rot_valid);

      // jobq
      if (hop_take[0]) jobq_valid_q <= 1'b0;
      if ((!jobq_valid_q || hop_take[0]) && job_count < jobs && $urandom % 3 == 0) begin
        jobq_valid_q <= 1'b1;
        jobq_ctx_q <= new_ctx(job_count);
        job_count <= job_count + 1;
      end

      // chain units
      for (int u = 0; u < Units; u++) begin
        if (unit_in[u]) begin
          own_q[u] <= 1'b1;
          ctx_q[u] <= in_ctx[u];
          // an OK job may end ABORTED anywhere and STORE_ERROR in jac, esp or spec
          if (in_ctx[u][CodeLsb+:3] == 3'd0) begin
            case ($urandom % 16)
              0: ctx_q[u][CodeLsb+:3] <= 3'd4;
              1: if (u == PosJac || u == PosEsp || u == 5) ctx_q[u][CodeLsb+:3] <= 3'd5;
              2: if (fault == FaultCodeForged && u == 1 && job_count > fault_at) ctx_q[u][CodeLsb+:3] <= 3'd5;
              default: ;
            endcase
          end
          // ej_esp keeps its own copy and takes only the code from ej_jac
          if (u == PosEsp && jac_esp_take) begin
            ctx_q[u] <= ctx_q[PosEsp];
            ctx_q[u][PassLsb] <= 1'b0;
            ctx_q[u][CodeLsb+:3] <= in_ctx[u][CodeLsb+:3];
          end
          work_q[u] <= 1 + $urandom % 12;
          out_valid_q[u] <= 1'b0;
        end else if (unit_out[u]) begin
          own_q[u] <= 1'b0;
          out_valid_q[u] <= 1'b0;
        end else if (own_q[u] && work_q[u] > 0) begin
          work_q[u] <= work_q[u] - 1;
        end else if (own_q[u] && !out_valid_q[u] && !(u == PosEsp && loop_valid_q) &&
                     !(u == PosJac && ret_valid_q) &&
                     (rot_open - int'(rot_valid) == 0 || fault == FaultEarlyHandoff)) begin
          // the second solve of a job with the loop bit, once
          if (u == PosEsp && ctx_q[u][LoopBit] && !ctx_q[u][PassLsb] && ctx_q[u][CodeLsb+:3] == 3'd0 &&
              !esp_wait_q && !ctx_q[u][PassLsb+1]) begin
            loop_valid_q <= 1'b1;
            ctx_q[u][PassLsb] <= 1'b1;
            ctx_q[u][PassLsb+1] <= 1'b1;
          end else if (u == PosJac && ctx_q[u][PassLsb] &&
                       !(fault == FaultLoopToMdl && job_count > fault_at)) begin
            ret_valid_q <= 1'b1;
          end else begin
            out_valid_q[u] <= 1'b1;
          end
        end
        if (fault == FaultCtxChanged && out_valid_q[u] && !hop_ready[u+1] && job_count > fault_at)
          ctx_q[u][TagLsb] <= !ctx_q[u][TagLsb];
      end
      if (esp_jac_take) begin
        loop_valid_q <= 1'b0;
        esp_wait_q <= 1'b1;
      end
      if (jac_esp_take) begin
        ret_valid_q <= 1'b0;
        esp_wait_q <= 1'b0;
      end
      if (fault == FaultLoopLost && esp_jac_take && job_count > fault_at) begin
        own_q[PosJac] <= 1'b0;
        own_q[PosEsp] <= 1'b1;
        esp_wait_q <= 1'b0;
        ctx_q[PosEsp][PassLsb] <= 1'b0;
        work_q[PosEsp] <= 2;
      end
      if (fault == FaultLostJob && hop_take[2] && job_count == fault_at) begin
        own_q[1] <= 1'b0;
        own_q[2] <= 1'b0;
      end
      if (fault == FaultSwappedJob && hop_take[3] && job_count > fault_at)
        ctx_q[3][TagLsb+5] <= 1'b1;

      // res and dma
      rec_done_q <= 1'b0;
      res_rec_done_q <= rec_done_q;
      if (hop_take[Units]) begin
        res_busy_q  <= 1'b1;
        rec_valid_q <= 1'b1;
        rec_data_q  <= {4{hop_ctx[Units]}};
        rec_wait_q  <= $urandom % 3;
        jobs_done   <= jobs_done + 1;
      end else if (rec_valid_q) begin
        if (rec_ready) begin
          rec_valid_q <= 1'b0;
          rec_wait_q  <= 2 + $urandom % 80;
        end else begin
          rec_wait_q <= rec_wait_q - 1;
        end
      end else if (res_busy_q && !rec_done_q && !res_rec_done_q) begin
        if (rec_wait_q == 0) begin
          rec_done_q <= 1'b1;
          res_busy_q <= 1'b0;
        end else begin
          rec_wait_q <= rec_wait_q - 1;
        end
      end
    end
  end

  // one-cycle faults
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_own  <= 1'b0;
      stray_req  <= 1'b0;
      stray_rec  <= 1'b0;
      stray_done <= 1'b0;
      stray_esp  <= 1'b0;
    end else begin
      stray_esp <= fault == FaultEspStray && esp_wait_q && job_count > fault_at;
      stray_own <= fault == FaultTwoOwners && own_q[2] && job_count == fault_at;
      stray_req <= fault == FaultStrayRequest && own_q[3] && job_count == fault_at;
      stray_rec <= fault == FaultSecondRecord && res_busy_q && !rec_valid_q && job_count == fault_at;
      stray_done <= fault == FaultStrayDone && !res_busy_q && job_count == fault_at;
    end
  end

  ej_chain_chk #(
      .CTX_W(CtxW),
      .TAG_LSB(TagLsb),
      .RING_LSB(RingLsb),
      .INDEX_LSB(IndexLsb),
      .IDX_W(10),
      .CODE_LSB(CodeLsb),
      .CODE_W(3),
      .CODE_OK(0),
      .CODE_ABORTED(4),
      .CODE_STORE_ERROR(5),
      .PASS_LSB(PassLsb),
      .REC_W(512),
      .ADDR_W(40)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .own(own),
      .prep_own(own[0]),
      .cov_own(own[1]),
      .jac_own(own[2]),
      .mdl_own(own[3]),
      .spec_own(own[4]),
      .esp_own(own[5]),
      .jobq_ctx_valid(hop_valid[0]),
      .prep_ctx_ready(hop_ready[0]),
      .jobq_ctx(hop_ctx[0]),
      .prep_ctx_valid(hop_valid[1]),
      .cov_ctx_ready(hop_ready[1]),
      .prep_ctx(hop_ctx[1]),
      .cov_ctx_valid(hop_valid[2]),
      .jac_ctx_ready(hop_ready[2]),
      .cov_ctx(hop_ctx[2]),
      .jac_ctx_valid(hop_valid[3]),
      .mdl_ctx_ready(hop_ready[3]),
      .jac_ctx(ctx_q[PosJac]),
      .mdl_ctx_valid(hop_valid[4]),
      .esp_ctx_ready(hop_ready[4]),
      .mdl_ctx(hop_ctx[4]),
      .esp_ctx_valid(hop_valid[5]),
      .spec_ctx_ready(hop_ready[5]),
      .esp_ctx(hop_ctx[5]),
      .spec_ctx_valid(hop_valid[6]),
      .res_ctx_ready(hop_ready[6]),
      .spec_ctx(hop_ctx[6]),
      .esp_jac_valid(loop_valid_q),
      .esp_jac_ctx(ctx_q[PosEsp]),
      .jac_esp_valid(ret_valid_q),
      .esp_jac_ready(esp_wait_q),
      .prep_rot_valid(req[0]),
      .prep_snap_rd_en(1'b0),
      .prep_cal_rd_en(1'b0),
      .cov_rot_valid(req[1]),
      .cov_ms_a_wr_en(1'b0),
      .cov_ms_v_wr_en(1'b0),
      .jac_rot_valid(req[2]),
      .jac_cor_valid(1'b0),
      .jac_ms_a_rd_en(1'b0),
      .jac_ms_a_wr_en(1'b0),
      .jac_ms_v_rd_en(1'b0),
      .jac_ms_v_wr_en(1'b0),
      .mdl_rot_valid(req[3]),
      .spec_rot_valid(req[5] | stray_req),
      .spec_cor_valid(1'b0),
      .spec_ms_v_rd_en(1'b0),
      .esp_rot_valid(req[4] | stray_esp),
      .esp_cor_valid(1'b0),
      .esp_ms_v_rd_en(1'b0),
      .esp_ms_a_wr_en(1'b0),
      .esp_ms_v_wr_en(1'b0),
      .rot_req_valid(rot_req_valid),
      .rot_valid(rot_valid),
      .cor_req_valid(1'b0),
      .cor_valid(1'b0),
      .res_rec_valid(rec_valid_q | stray_rec),
      .dma_rec_ready(rec_ready),
      .res_rec_addr(40'd0),
      .res_rec_data(rec_data_q),
      .dma_rec_done_valid(rec_done_q | stray_done),
      .res_rec_done(res_rec_done_q | stray_done)
  );

  initial begin
    void'($value$plusargs("fault=%d", fault));
    void'($value$plusargs("jobs=%d", jobs));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      wait (jobs_done == jobs);
      begin
        repeat (100000) @(negedge clk);
        $display("FAIL ej_chain_chk_tb: %0d of %0d jobs reached res", jobs_done, jobs);
        $finish;
      end
    join_any
    // the last record write takes up to 83 cycles to complete
    wait (!res_busy_q && !res_rec_done_q);
    repeat (20) @(negedge clk);
    $display("PASS ej_chain_chk_tb fault %0d", fault);
    $finish;
  end

endmodule
