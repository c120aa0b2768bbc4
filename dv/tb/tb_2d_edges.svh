// 2-D jobs at the limits of their fields, with the result ring full while
// ej_res holds arm 0, and with parity errors in arm 0, included in tb_top

// cycle in which spec takes arm 0 of a 2-D job
longint unsigned arm0_spec_at = 0;

always @(posedge clk) begin
  if (rst_n && u_dut.u_spec.spec_accept &&
      u_dut.u_spec.mdl_ctx_i[EJ_X_ALT_M_LSB+:EJ_M_W] != 0 &&
      !u_dut.u_spec.mdl_ctx_i[EJ_X_ARM_LSB])
    arm0_spec_at = cycle;
end

// point sources at (u, v) in sine, each with a phase of its own in every
// snapshot, and uniform noise, quantized to int16
function automatic job_t source_job(input int unsigned tag, input int l, input int ly, input int m,
                                  input int my, input int k, input int nx, input real us[$],
                                  input real vs[$], input real amp, input real noise);
  job_t job;
  job.tag = tag;
  job.l = l;
  job.ly = ly;
  job.m = m;
  job.my = my;
  job.k = k;
  job.calset = 0;
  job.start = -32768;
  job.step = 128;
  job.count = 512;
  job.start_y = -30720;
  job.step_y = 120;
  job.nx = nx;
  job.stride = (nx == 0) ? 0 : 128;
  job.snap_addr = 0;
  job.urgent = 1'b0;
  job.index = 0;
  job.desc_err = 1'b0;
  job.snap_err = 1'b0;
  job.raw_desc = 1'b0;
  foreach (job.desc[i]) job.desc[i] = 8'h00;
  foreach (job.expect_rec[i]) job.expect_rec[i] = 8'h00;
  foreach (job.snap[i]) job.snap[i] = 8'h00;
  for (int n = 0; n < 7; n++) for (int i = 0; i < 128; i++) job.extra[n][i] = 8'h00;

  for (int n = 0; n < 8; n++) begin
    real re[32];
    real im[32];
    foreach (re[c]) begin
      re[c] = 0.0;
      im[c] = 0.0;
    end
    foreach (us[s]) begin
      real start = 6.283185307179586 * real'(tb_rand() % 65536) / 65536.0;
      for (int c = 0; c < l + ly - 1; c++) begin
        int x = (c < l) ? c : 0;
        int y = (c < l) ? 0 : c - l + 1;
        real phase = start + 3.141592653589793 * (real'(x) * us[s] + real'(y) * vs[s]);
        re[c] += amp * $cos(phase);
        im[c] += amp * $sin(phase);
      end
    end
    for (int c = 0; c < l + ly - 1; c++) begin
      int part_re = $rtoi($floor(re[c] + noise * (real'(tb_rand() % 2001) / 1000.0 - 1.0) + 0.5));
      int part_im = $rtoi($floor(im[c] + noise * (real'(tb_rand() % 2001) / 1000.0 - 1.0) + 0.5));
      set_cell_channel(job, n, c, part_re, part_im);
    end
  end
  return job;
endfunction

// limits of the geometry, the snapshots, K and the grid

task automatic test_two_d_limits();
  two_d_probe_t probes[$];
  job_t job;
  real four_u[$] = '{-0.62, -0.13, 0.34, 0.79};
  real four_v[$] = '{0.48, -0.71, 0.12, -0.33};
  real shared_v[$] = '{0.48, -0.71, 0.12, 0.12};
  real shared_u[$] = '{-0.62, -0.13, 0.34, 0.34};
  // L, LY, M, MY, K, N - 1, sources (0 four, 1 two on one v, 2 two on one u)
  int geometry[11][7] = '{
      '{29, 4, 16, 4, 3, 7, 0},
      '{4, 29, 4, 16, 3, 7, 0},
      '{16, 17, 16, 16, 4, 7, 0},
      '{17, 16, 9, 15, 4, 7, 0},
      '{5, 28, 5, 13, 4, 7, 0},
      '{28, 5, 13, 5, 4, 7, 0},
      '{13, 20, 12, 7, 0, 7, 0},
      '{16, 17, 15, 16, 4, 7, 1},
      '{16, 17, 16, 15, 4, 7, 2},
      '{20, 13, 16, 13, 4, 0, 0},
      '{12, 21, 12, 16, 4, 0, 1}
  };

  watchdog_limit = 64'd80_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("two_d_three.hex");
  enable(1);
  foreach (geometry[g]) begin
    real us[$];
    real vs[$];
    case (geometry[g][6])
      0: begin
        us = four_u;
        vs = four_v;
      end
      1: begin
        us = four_u;
        vs = shared_v;
      end
      default: begin
        us = shared_u;
        vs = four_v;
      end
    endcase
    job = source_job(32'h2DE6_0000 + g, geometry[g][0], geometry[g][1], geometry[g][2],
                   geometry[g][3], geometry[g][4], geometry[g][5], us, vs, 6000.0, 800.0);

    // the full circle of the x grid on every second job, a shorter y grid otherwise
    if (g % 2 == 1) begin
      job.start_y = -32768;
      job.step_y  = 128;
    end
    probes.delete();
    two_d_set_ly(job.ly);
    two_d_add(probes, job, CodeOk, StTwoD, StZeroSignal, -1, "limits");
    two_d_run(probes, g % 2 == 1, $sformatf("limits, case %0d", g));
  end
endtask

// The result ring holds one record, so ej_res holds arm 0 of the 2-D job
// while its arm 1 computes. ABORT is written at the event, and the records
// are then read. A 2-D and a 1-D job follow and must give the model's
// records, so nothing held from the aborted job reaches them.

localparam int HoldAtSpec = 0;
localparam int HoldAtJac = 1;
localparam int HoldAtPairing = 2;
localparam int HoldNoAbort = 3;

string hold_names[4] = '{
    "arm 1 waiting at spec",
    "arm 1 in jac",
    "pairing",
    "no abort, arm 1 without signal"
};

task automatic two_d_hold_case(input int event_kind, input job_t first, input job_t pair_job,
                               input job_t last, input job_t clean_two_d,
                               input job_t clean_one_d);
  job_t jobs[3];
  int unsigned prod_start = nrm_prod;
  int unsigned accepted;
  int unsigned taken;
  longint unsigned start;
  longint unsigned took;
  logic [31:0] value;
  string what = hold_names[event_kind];

  enable(0);
  wait_idle(4_000_000);
  setup_ring(RingRes, ResBase, 2);
  enable(1);
  jobs[0] = first;
  jobs[1] = pair_job;
  jobs[2] = last;
  foreach (jobs[i]) begin
    jobs[i].tag = 32'h2DE7_0000 + 256 * event_kind + i;
    jobs[i].snap_addr = 0;
    place_job(jobs[i], 1'b0);
    sb.expect_record(jobs[i].expect_rec, $sformatf("%s, job %0d", what, i),
                     event_kind != HoldNoAbort && i > 0);
  end
  doorbell(1'b0);

  // arm 1 must wait at spec with the ring full, whatever the event
  start = cycle;
  if (event_kind == HoldAtJac) begin
    while (!(u_dut.own[EJ_OWN_JAC] && chain_arm) && cycle - start < 4_000_000) @(posedge clk);
  end else if (event_kind == HoldAtPairing) begin
    while (!chain_pairing && cycle - start < 4_000_000) @(posedge clk);
  end else begin
    while (!(u_dut.spec_ctx_valid && !u_dut.res_ctx_ready && chain_arm) &&
           cycle - start < 4_000_000)
    @(posedge clk);
  end
  if (cycle - start >= 4_000_000) begin
    fail($sformatf("%s: the event never came", what));
    return;
  end
  if (b_okay == 0) fail($sformatf("%s: the first record was not written", what));
  if (!u_dut.u_res.held_q) fail($sformatf("%s: ej_res does not hold arm 0", what));

  if (event_kind == HoldNoAbort) begin
    idle_cycles(2000);
    collect(3, 4_000_000, taken);
  end else begin
    reg_write(EJ_REG_CTRL, CtrlEnable | CtrlAbort);
    idle_cycles(3000);
    reg_check(EJ_REG_IRQ_STATUS, IrqAbortDone, 0, {what, ": ABORT_DONE with the ring full"});
    reg_check(EJ_REG_STATUS, StatusAborting, StatusAborting, {
              what, ": ABORTING with the ring full"});
    reg_read(EJ_REG_NRM_CONS, value);
    accepted = (value[9:0] + ring_size[RingNrm] - prod_start) % ring_size[RingNrm];
    collect(accepted, 4_000_000, taken);
    wait_abort_done(100_000, took);
    if (u_dut.u_res.held_q) fail($sformatf("%s: ej_res still holds arm 0 after the abort", what));
    $display("%s: %0d jobs accepted, abort done %0d cycles after the last record", what,
             accepted, took);
    sb.pending.delete();
    enable(0);
    wait_idle(4_000_000);
    setup_ring(RingNrm, NrmBase, 64);
  end

  // clean jobs after it
  enable(0);
  wait_idle(4_000_000);
  setup_ring(RingRes, ResBase, 64);
  enable(1);
  jobs[0] = clean_two_d;
  jobs[1] = clean_one_d;
  for (int i = 0; i < 2; i++) begin
    jobs[i].tag = 32'h2DE7_0080 + 256 * event_kind + i;
    jobs[i].snap_addr = 0;
    place_job(jobs[i], 1'b0);
    sb.expect_record(jobs[i].expect_rec, $sformatf("%s, clean job %0d after it", what, i));
  end
  doorbell(1'b0);
  collect(2, 4_000_000, taken);
endtask

task automatic test_two_d_hold_abort();
  job_t one_d[$];
  job_t two_d[$];
  job_t quiet_y;

  watchdog_limit = 64'd60_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  one_d.push_back(find_case(4, 0));
  one_d.push_back(find_case(9, 1));
  one_d.push_back(find_case(16, 2));
  load_cases("two_d_three.hex");
  two_d.push_back(cases[0]);
  two_d.push_back(cases[4]);
  two_d.push_back(cases[7]);
  two_d[0].k = 2;
  set_y_arm(16);

  // the y arm and the corner zero, so arm 1 ends with ZERO_SIGNAL
  quiet_y = cases[0];
  two_d_random_cells(quiet_y, 1, 15, 3);
  two_d_fill(quiet_y, 16, 30, 0, 0);
  two_d_fill(quiet_y, 0, 0, 0, 0);

  two_d_hold_case(HoldAtSpec, one_d[0], two_d[0], one_d[1], two_d[1], one_d[2]);
  two_d_hold_case(HoldAtJac, one_d[1], two_d[1], one_d[2], two_d[2], one_d[0]);
  two_d_hold_case(HoldAtPairing, one_d[2], two_d[2], one_d[0], two_d[0], one_d[1]);
  two_d_hold_case(HoldNoAbort, one_d[0], quiet_y, one_d[1], two_d[1], one_d[2]);
endtask

// matrix-store parity in arm 0. An A bit of element (0, 0) flipped after its
// last write before the first Jacobi read, and an A or a V bit of a word
// that arm 0's column load reads last, flipped just before that read. A
// clean 2-D job follows each.

localparam int Arm0AtPivot = 0;
localparam int Arm0AtSpecA = 1;
localparam int Arm0AtSpecV = 2;

task automatic two_d_flip_arm0(input job_t job, input job_t clean, input int aim,
                               input string what);
  int k;
  int sweeps;
  int idx[16];
  int index = -1;
  int pos = -1;
  int flip_after;
  int bit_index;
  int phase = (aim == Arm0AtPivot) ? EJ_MS_PHASE_APASS : EJ_MS_PHASE_SPEC;
  bit field_v = aim == Arm0AtSpecV;
  int unsigned taken;
  bit cause_before;
  longint unsigned rise_before;
  longint unsigned last_at = 0;
  longint unsigned spec_from;
  longint unsigned spec_to;
  int flips_before;
  logic [31:0] status;
  store_elem_t elem;
  rec_t bare;
  two_d_probe_t probes[$];

  store_reference(job, k, sweeps, idx);
  if (rec_code(job.expect_rec) != CodeOk || !job.expect_rec[4][EJ_ST_TWO_D_BIT] || k == 0) begin
    fail($sformatf("%s: the model gives STATUS %02h and K %0d", what, job.expect_rec[4], k));
    return;
  end
  spec_from = arm0_spec_at;
  spec_to   = arm1_cov_at;
  if (spec_to <= spec_from) begin
    fail($sformatf("%s: arm 1 never followed arm 0 (%0d, %0d)", what, spec_from, spec_to));
    return;
  end

  if (aim == Arm0AtPivot) begin
    elem  = store_elem(0, 0);
    index = store_index(elem);
    foreach (store_log[index][p]) if (pos < 0 && store_log[index][p].kind == StoreRead) pos = p;
    flip_after = (pos < 0) ? -1 : store_write_before(index, pos, StoreWriteA) + 1;
  end else begin
    // the word of a kept element that the column load of arm 0 reads last
    for (int i = 0; i < StoreWords; i++) begin
      int bank = i / EJ_BANK_DEPTH;
      int word = i % EJ_BANK_DEPTH;
      int row = word / 2;
      int col = 8 * (word % 2) + (bank - row + 8) % 8;
      if (row >= job.m || col >= job.m) continue;
      foreach (store_log[i][p])
      if (store_log[i][p].kind == StoreRead && store_log[i][p].at > spec_from &&
          store_log[i][p].at < spec_to && store_log[i][p].at >= last_at) begin
        last_at = store_log[i][p].at;
        index = i;
        pos = p;
      end
    end
    elem.bank = index / EJ_BANK_DEPTH;
    elem.word = index % EJ_BANK_DEPTH;
    elem.row = elem.word / 2;
    elem.col = 8 * (elem.word % 2) + (elem.bank - elem.row + 8) % 8;
    flip_after = field_v ? store_write_before(index, pos, StoreWriteV) + 1 : pos;
  end
  if (pos < 0 || flip_after <= 0) begin
    fail($sformatf("%s: no read aimed at in arm 0 (index %0d, pos %0d)", what, index, pos));
    return;
  end

  job.tag = store_tag++;
  place_job(job, 1'b0);
  bare_record(bare, job.tag, EJ_CODE_STORE_ERROR);
  sb.expect_record(bare, $sformatf("%s, tag %h", what, job.tag));
  bit_index = store_random_bit(field_v);
  reg_read(EJ_REG_IRQ_STATUS, status);
  cause_before = status[EJ_IRQ_STORE_FAULT];
  store_log_clear();
  store_flips.delete();
  store_arm_flip(elem.bank, elem.word, flip_after, bit_index);
  flips_before  = store_flip_total();
  rise_before   = store_irq_rise_at;
  store_logging = 1'b1;
  doorbell(1'b0);
  collect(1, 4_000_000, taken);
  store_logging = 1'b0;
  what = $sformatf("%s, %s bit %0d", what, store_elem_name(elem), bit_index);
  if (!store_flips[0].done || store_flip_total() != flips_before + 1) begin
    fail($sformatf("%s: the flip never landed", what));
    return;
  end
  if (store_log[index].size() <= pos) begin
    fail($sformatf("%s: the job ended before the aimed read (log %s)", what, store_log_text(index)
         ));
    return;
  end
  if (!cause_before) store_check_latency(what, rise_before, store_log[index][pos].at);
  store_expect_error(store_fault_value(field_v, elem.bank, elem.word, phase), 1);
  store_check_regs(what, 1'b1);
  store_clear(1'b1);

  clean.tag = store_tag++;
  clean.snap_addr = 0;
  two_d_add(probes, clean, CodeOk, StTwoD, StZeroSignal, -1, {what, ", clean job after it"});
  two_d_run(probes, 1'b0, {what, ", clean job after it"});
  store_check_regs({what, ", clean job after it"}, 1'b0);
endtask

task automatic test_two_d_store_arm0();
  job_t job;
  watchdog_limit = 64'd40_000_000;
  store_env("cfg_default.hex");
  load_cases("two_d_three.hex");
  set_y_arm(16);
  enable(1);
  job   = cases[0];
  job.k = 2;
  two_d_flip_arm0(job, cases[1], Arm0AtPivot, "A bit in arm 0's first Jacobi pass");
  two_d_flip_arm0(job, cases[2], Arm0AtSpecA, "A bit read by arm 0's column load");
  two_d_flip_arm0(job, cases[1], Arm0AtSpecV, "V bit read by arm 0's column load");
  job = cases[4];
  two_d_flip_arm0(job, cases[0], Arm0AtSpecA, "A bit read by arm 0's column load, N 2");
endtask

// aborts in pairing with four angles on each arm at C = 32 and N = 8, where a
// pairing snapshot takes the most steering requests
task automatic test_two_d_abort_wide();
  job_t jobs[$];
  job_t first;
  job_t second;
  real four_u[$] = '{-0.62, -0.13, 0.34, 0.79};
  real four_v[$] = '{0.48, -0.71, 0.12, -0.33};
  int pairing[6] = '{0, 40, 110, 180, 260, 700};
  string wanted[$] = '{"pairing"};

  watchdog_limit = 64'd60_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("two_d_three.hex");
  set_y_arm(17);
  reg_write(EJ_REG_IRQ_ENABLE, IrqAbortDone);
  first  = source_job(32'h2DE8_0000, 16, 17, 16, 16, 4, 7, four_u, four_v, 6000.0, 800.0);
  second = source_job(32'h2DE8_0001, 15, 17, 15, 16, 4, 7, four_u, four_v, 6000.0, 800.0);
  for (int pattern = 0; pattern < 2; pattern++) begin
    u_mem.set_waits(32'h2DE8 + pattern, 35 * pattern, 6 * pattern);
    foreach (pairing[d]) begin
      jobs.delete();
      first.tag  = 32'h2DE8_0100 + 2 * d;
      second.tag = first.tag + 1;
      first.snap_addr = 0;
      second.snap_addr = 0;
      jobs.push_back(first);
      jobs.push_back(second);
      land_abort($sformatf("wide pairing +%0d", pairing[d]), jobs, EvPairing, 0, pairing[d],
                 pattern);
    end
    report_phases(pattern, wanted);
  end
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone);
endtask

// ABORT written as the map search ranks or formats the chosen pairs, after
// the last check of the search and before spec offers the context to ej_res.
// The job is still in the chain, so it must end ABORTED.
task automatic two_d_abort_late(input job_t job, input int state, input int delay,
                                input string what);
  rec_t aborted;
  int unsigned taken;
  longint unsigned start;
  longint unsigned took;
  int spec_state = -1;
  int map_state = -1;

  enable(1);
  job.snap_addr = 0;
  place_job(job, 1'b0);
  bare_record(aborted, job.tag, CodeAborted);
  sb.expect_record(aborted, what);
  doorbell(1'b0);
  start = cycle;
  while (int'(u_dut.u_spec.u_pair.u_map.map_state_q) != state && cycle - start < 4_000_000)
    @(negedge clk);
  if (cycle - start >= 4_000_000) begin
    fail($sformatf("%s: the search never reached state %0d", what, state));
    return;
  end
  repeat (delay) @(negedge clk);
  fork
    reg_write(EJ_REG_CTRL, CtrlEnable | CtrlAbort);
    begin
      while (!u_dut.jobq_abort) @(negedge clk);
      spec_state = int'(u_dut.u_spec.spec_state_q);
      map_state  = int'(u_dut.u_spec.u_pair.u_map.map_state_q);
    end
  join
  $display("%s: abort reached the chain with spec in state %0d and the search in state %0d", what,
           spec_state, map_state);
  if (spec_state == 8) fail($sformatf("%s: spec had already offered the context", what));
  collect(1, 1_000_000, taken);
  wait_abort_done(100_000, took);
endtask

task automatic test_two_d_abort_search();
  job_t job;
  real two_u[$] = '{-0.41, 0.27};
  real two_v[$] = '{0.36, -0.52};

  watchdog_limit = 64'd20_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("two_d_three.hex");
  set_y_arm(16);
  reg_write(EJ_REG_IRQ_ENABLE, IrqAbortDone);
  job = source_job(32'h2DE9_0000, 16, 16, 12, 12, 2, 0, two_u, two_v, 8000.0, 400.0);
  two_d_abort_late(job, 6, 0, "abort as the search ranks the pairs");
  job.tag++;
  two_d_abort_late(job, 6, 6, "abort six cycles into the ranking of the pairs");
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone);
endtask
