// parity injection taken by one job of several run back to back, included in tb_top

// Handoffs of cov and inverted-parity writes, seen at the ports of ej_cov and
// ej_mstore. A write after the first handoff belongs to a later job.
bit back_watch = 1'b0;
longint unsigned back_done_at[$];
longint unsigned back_take_at[$];
int unsigned back_early_writes = 0;
int unsigned back_late_writes = 0;
longint unsigned back_gap_min = 64'hFFFF_FFFF;

always @(posedge clk) begin
  if (rst_n && back_watch) begin
    if ((u_dut.u_mstore.ms_a_wr_en_i && u_dut.u_mstore.ms_a_wr_inject_i) ||
        (u_dut.u_mstore.ms_v_wr_en_i && u_dut.u_mstore.ms_v_wr_inject_i)) begin
      if (back_done_at.size() == 0 || cycle == back_done_at[0]) back_early_writes++;
      else back_late_writes++;
    end
    if (u_dut.u_cov.cov_inject_done_o) back_done_at.push_back(cycle);
    if (u_dut.u_cov.prep_ctx_valid_i && u_dut.u_cov.cov_ctx_ready_o &&
        u_dut.u_cov.prep_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK)
      back_take_at.push_back(cycle);
  end
end

// Jobs are given as M, 0 for a malformed job (M = 3) and -M for a job of
// zero snapshots. All are rung before ENABLE, so that each is fetched while
// the one before it runs.
task automatic back_run(input logic [31:0] bits, input int kinds[$], input int unsigned stall_pct,
                        input int unsigned delay_max, input string what);
  job_t jobs[$];
  logic [31:0] report;
  int unsigned reads;
  int unsigned taken;
  int injected = -1;
  bit error;
  bit zero;
  longint unsigned next_take = 0;

  enable(0);
  wait_idle(2_000_000);
  u_mem.set_waits(tb_rand(), stall_pct, delay_max);
  reg_write_expect(EJ_REG_STORE_INJECT, bits, 1'b0);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, bits, {what, ": STORE_INJECT after its write"});

  foreach (kinds[n]) begin
    job_t job;
    string name;
    job = find_case((kinds[n] == 0) ? 12 : (kinds[n] < 0 ? -kinds[n] : kinds[n]), 0);
    job.tag = store_tag++;
    if (kinds[n] == 0) job.m = 3;
    if (kinds[n] < 0) fill_snap(job, 0, 0);
    name = $sformatf("%s, job %0d (tag %h)", what, n, job.tag);
    place_job(job, 1'b0);
    if (kinds[n] == 0 && rec_code(job.expect_rec) != CodeMalformed)
      fail($sformatf("%s: the model does not give MALFORMED", name));
    if (injected < 0 && kinds[n] != 0) begin
      injected = n;
      store_model_inject(job, bits, name, report, reads);
    end
    sb.expect_record(job.expect_rec, name);
    jobs.push_back(job);
  end
  if (injected < 0) begin
    fail($sformatf("%s: no computed job", what));
    return;
  end
  error = rec_code(jobs[injected].expect_rec) == CodeStoreError;
  zero  = kinds[injected] < 0;

  back_done_at.delete();
  back_take_at.delete();
  back_early_writes = 0;
  back_late_writes = 0;
  back_watch = 1'b1;
  doorbell(1'b0);
  enable(1);

  // STORE_INJECT is clear once the injected job has its record
  collect(injected + 1, 4_000_000, taken);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, {
            what, ": STORE_INJECT after the record of the injected job"});
  if (injected + 1 < jobs.size()) collect(jobs.size() - injected - 1, 4_000_000, taken);
  wait_idle(1_000_000);
  back_watch = 1'b0;

  if (error) store_expect_error(report, reads);
  store_check_regs(what, error);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, {what, ": STORE_INJECT after the jobs"});
  if (error) store_clear(1'b0);

  // the injection stays with the first computed job
  if (!zero && back_early_writes == 0)
    fail($sformatf("%s: no inverted-parity write before the injected job left cov", what));
  if (back_late_writes != 0)
    fail($sformatf(
         "%s: %0d inverted-parity writes after the injected job left cov", what, back_late_writes
         ));
  if (back_done_at.size() == 0) fail($sformatf("%s: cov gave no handoff pulse", what));
  foreach (back_take_at[i]) begin
    if (back_done_at.size() != 0 && back_take_at[i] >= back_done_at[0]) begin
      next_take = back_take_at[i];
      break;
    end
  end
  if (next_take != 0) begin
    if (next_take - back_done_at[0] < back_gap_min) back_gap_min = next_take - back_done_at[0];
    $display("%s: the next computed job entered cov %0d cycles after the injected job left",
             what, next_take - back_done_at[0]);
  end
  u_mem.set_waits(0, 0, 0);
endtask

task automatic test_store_inject_back();
  watchdog_limit = 64'd20_000_000;
  store_env("cfg_default.hex");

  // computed jobs back to back at zero wait
  back_run(InjectA, '{4, 4, 4, 4}, 0, 0, "A, four jobs of M = 4");
  back_run(InjectV, '{4, 4, 4, 4}, 0, 0, "V, four jobs of M = 4");
  back_run(InjectA | InjectV, '{4, 4, 4}, 0, 0, "A and V, three jobs of M = 4");
  back_run(InjectA, '{16, 4, 4}, 0, 0, "A, M = 16 then M = 4");
  back_run(InjectV, '{5, 5, 16}, 0, 0, "V, M = 5, 5 and 16");

  // malformed jobs before and after the injected one
  back_run(InjectA, '{0, 4, 4, 4}, 0, 0, "A, malformed first");
  back_run(InjectV, '{0, 0, 4, 4}, 0, 0, "V, two malformed first");
  back_run(InjectA, '{4, 0, 4}, 0, 0, "A, malformed after the injected job");
  back_run(InjectA | InjectV, '{0, 12, 0, 4, 4}, 0, 0, "A and V, malformed around M = 12");

  // a zero trace takes the injection with its normal record
  back_run(InjectA, '{-4, 4, 4}, 0, 0, "A, zero snapshot first");
  back_run(InjectV, '{-16, 0, 4}, 0, 0, "V, zero snapshot then malformed");

  // memory waits
  back_run(InjectA, '{4, 4, 4, 4}, 30, 8, "A, four jobs of M = 4, 30 % stalls");
  back_run(InjectV, '{0, 4, 4}, 30, 8, "V, malformed first, 30 % stalls");
  back_run(InjectA, '{0, 5, 4}, 60, 16, "A, malformed first, 60 % stalls");
  back_run(InjectV, '{-4, 4}, 60, 16, "V, zero snapshot first, 60 % stalls");

  $display("inject back to back: the next computed job entered cov at least %0d cycles after",
           back_gap_min);
endtask
