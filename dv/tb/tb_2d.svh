// 2-D jobs on the L-shaped subarray, included in tb_tests

localparam int StWeakPair = 1 << EJ_ST_WEAK_PAIR_BIT;
localparam int StSweepCap = 1 << (EJ_ST_FLAG_LSB + EJ_FLAG_SWEEP_CAP);
localparam int StFewerPeaks = 1 << (EJ_ST_FLAG_LSB + EJ_FLAG_FEWER_PEAKS);
localparam int StZeroSignal = 1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL);
localparam int StTwoD = 1 << EJ_ST_TWO_D_BIT;

// a job with what the specification gives for its record, so that a test
// cannot pass on a model that does not compute 2-D jobs
typedef struct {
  job_t job;
  int code;
  int set_bits;
  int clear_bits;
  int k;
  string what;
} two_d_probe_t;

function automatic string two_d_name(job_t job);
  return $sformatf(
      "tag %h, L %0d LY %0d M %0d MY %0d K %0d N %0d",
      job.tag,
      job.l,
      job.ly,
      job.m,
      job.my,
      job.k,
      job.nx + 1
  );
endfunction

// virtual channel of element j of the y arm
function automatic int y_channel(job_t job, int j);
  return (j == 0) ? 0 : job.l - 1 + j;
endfunction

function automatic job_t two_d_find(int unsigned tag);
  foreach (cases[i]) if (cases[i].tag == tag) return cases[i];
  fail($sformatf("no case with tag %h", tag));
  return cases[0];
endfunction

// Y_ARM is configuration, so the engine is disabled and idle while it changes
task automatic two_d_set_ly(input int ly);
  if (cfg[CfgYArm] == ly) return;
  enable(0);
  wait_idle(4_000_000);
  set_y_arm(ly);
  enable(1);
endtask

function automatic void two_d_add(ref two_d_probe_t probes[$], input job_t job, input int code,
                                  input int set_bits, input int clear_bits, input int k,
                                  input string what = "");
  two_d_probe_t probe;
  probe.job = job;
  probe.code = code;
  probe.set_bits = set_bits;
  probe.clear_bits = clear_bits;
  probe.k = k;
  probe.what = (what == "") ? two_d_name(job) : {what, ", ", two_d_name(job)};
  probes.push_back(probe);
endfunction

// the model's record against the case: code, status bits that must be set and
// clear, and K when it is not -1
function automatic void two_d_check_model(two_d_probe_t probe);
  rec_t rec = probe.job.expect_rec;
  int   status = int'(rec[4]);
  if (rec_code(rec) != probe.code) begin
    fail($sformatf(
         "model gives code %0d for %s, the specification %0d", rec_code(rec), probe.what, probe.code
         ));
    return;
  end
  if ((status & probe.set_bits) != probe.set_bits || (status & probe.clear_bits) != 0)
    fail($sformatf(
         "model gives STATUS %02h for %s, with %02h set and %02h clear expected",
         status,
         probe.what,
         probe.set_bits,
         probe.clear_bits
         ));
  if (probe.k >= 0 && int'(rec[5]) != probe.k)
    fail($sformatf("model gives K %0d for %s, the specification %0d", rec[5], probe.what, probe.k));
endfunction

// places a batch on one ring behind one doorbell, checks the model's records
// against the cases, every record against the model and the snapshot bursts
task automatic two_d_run(ref two_d_probe_t probes[$], input bit urgent, input string what);
  probe_t bursts[$];
  int unsigned from = u_mem.ar_count();
  int unsigned taken;
  foreach (probes[i]) begin
    place_job(probes[i].job, urgent);
    sb.expect_record(probes[i].job.expect_rec, probes[i].what);
    two_d_check_model(probes[i]);
    add_probe(bursts, probes[i].job, -1, probes[i].what);
  end
  doorbell(urgent);
  collect(probes.size(), 64'd200_000 * probes.size(), taken);
  check_snap_reads(bursts, from, what);
endtask

// every job of the loaded set, grouped by the LY it was drawn for
task automatic two_d_run_set(input int set_bits, input int clear_bits, input bit split,
                             input string what);
  two_d_probe_t probes[$];
  int lys[$];
  foreach (cases[i]) begin
    bit seen = 1'b0;
    foreach (lys[g]) if (lys[g] == cases[i].ly) seen = 1'b1;
    if (!seen) lys.push_back(cases[i].ly);
  end
  foreach (lys[g]) begin
    probes.delete();
    two_d_set_ly(lys[g]);
    foreach (cases[i]) begin
      job_t job = cases[i];
      if (job.ly != lys[g]) continue;
      if (split && i % 3 == 1)
        job.snap_addr = alloc_split(job.nx, job.stride, job.nx / 2, 1 + i % 5);
      two_d_add(probes, job, CodeOk, set_bits, clear_bits, -1);
    end
    two_d_run(probes, g % 2 == 1, $sformatf("%s, LY %0d", what, lys[g]));
  end
endtask

// geometries over their ranges, twice under different waits

task automatic test_two_d_basic();
  rec_t first [$];
  rec_t second[$];
  int   from;
  watchdog_limit = 64'd60_000_000;
  start_env("cfg_cal.hex", 16, 64, 64);
  load_cases("two_d.hex");
  enable(1);
  for (int pattern = 0; pattern < 2; pattern++) begin
    from = sb.history.size();
    u_mem.set_waits(32'h2D00 + pattern, 45 * pattern, 10 * pattern);
    two_d_run_set(StTwoD, 0, 1'b1, $sformatf("pattern %0d", pattern));
    for (int i = from; i < sb.history.size(); i++)
    if (pattern == 0) first.push_back(sb.history[i]);
    else second.push_back(sb.history[i]);
  end
  compare_runs("2-D jobs under waits", first, second);
endtask

// sources and arm levels

function automatic void two_d_fill(ref job_t job, input int from, input int upto, input int re,
                                   input int im);
  for (int n = 0; n < 8; n++)
  for (int ch = from; ch <= upto; ch++) set_cell_channel(job, n, ch, re, im);
endfunction

function automatic void two_d_random_cells(ref job_t job, input int from, input int upto,
                                           input int shift);
  for (int n = 0; n < 8; n++)
  for (int ch = from; ch <= upto; ch++)
  set_cell_channel(job, n, ch, int'($signed(16'(tb_rand()))) >>> shift, int'($signed(16'(tb_rand())
                   )) >>> shift);
endfunction

task automatic two_d_corners();
  two_d_probe_t probes[$];
  job_t base;
  job_t job;
  int loads[2] = '{0, 4};

  load_cases("two_d_three.hex");
  base   = cases[0];
  base.k = 2;
  two_d_set_ly(16);

  // ZERO_SIGNAL in arm 0: the x arm and the corner zero
  job = base;
  two_d_random_cells(job, 16, 30, 2);
  two_d_fill(job, 0, 15, 0, 0);
  two_d_add(probes, job, CodeOk, StTwoD | StZeroSignal, StWeakPair, 0, "x arm zero");
  job = base;
  job.nx = 7;
  job.stride = 128;
  two_d_random_cells(job, 16, 30, 5);
  two_d_fill(job, 0, 15, 0, 0);
  two_d_add(probes, job, CodeOk, StTwoD | StZeroSignal, StWeakPair, 0, "x arm zero, N 8");

  // ZERO_SIGNAL in arm 1: the y arm and the corner zero
  job = base;
  two_d_random_cells(job, 1, 15, 3);
  two_d_fill(job, 16, 30, 0, 0);
  two_d_fill(job, 0, 0, 0, 0);
  two_d_add(probes, job, CodeOk, StTwoD | StZeroSignal, StWeakPair, 0, "y arm zero");

  // an arm 90 dB under the other, each arm with its own shift
  job = base;
  two_d_fill(job, 0, 15, 0, 0);
  two_d_fill(job, 16, 30, -32768, -32768);
  set_channel(job, 8, 1, 0);
  two_d_add(probes, job, CodeOk, StTwoD, 0, -1, "y arm at -32768, x arm zero but channel 8 at 1");

  // fewer minima than K on one arm, from a grid of one value
  job = base;
  job.step = 0;
  two_d_add(probes, job, CodeOk, StTwoD | StFewerPeaks, 0, -1, "STEP 0");
  job = base;
  job.step_y = 0;
  two_d_add(probes, job, CodeOk, StTwoD | StFewerPeaks, 0, -1, "STEP_Y 0");
  two_d_run(probes, 1'b0, "zero arms and single-valued grids");

  // every input at -32768, at 31 and 32 channels, with and without loading
  foreach (loads[i]) begin
    reconfigure(16, loads[i]);
    for (int ly = 16; ly <= 17; ly++) begin
      probes.delete();
      two_d_set_ly(ly);
      for (int cells = 1; cells <= 8; cells += 7) begin
        job = base;
        job.ly = ly;
        job.nx = cells - 1;
        job.stride = 128;
        for (int n = 0; n < 8; n++) fill_snaps(job, n, -32768, -32768);
        two_d_add(probes, job, CodeOk, StTwoD, 0, -1, $sformatf(
                  "every input -32768, LOAD %0d", loads[i]));
      end
      two_d_run(probes, 1'b1, $sformatf("full scale, LY %0d, LOAD %0d", ly, loads[i]));
    end
  end
  reconfigure(16, 0);
endtask

task automatic test_two_d_sources();
  two_d_probe_t probes[$];
  job_t job;
  watchdog_limit = 64'd60_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  enable(1);

  // three sources on two v, and two sources at one u
  load_cases("two_d_three.hex");
  two_d_run_set(StTwoD, StZeroSignal, 1'b0, "three sources on two v");
  load_cases("two_d_same_u.hex");
  two_d_run_set(StTwoD, StZeroSignal, 1'b0, "two sources at one u");

  // one arm 15 dB and 90 dB under the other, and an arm of noise alone,
  // whose automatic K of 0 leaves no pair
  load_cases("two_d_arms.hex");
  foreach (cases[i]) begin
    two_d_set_ly(cases[i].ly);
    probes.delete();
    job = cases[i];
    if (job.tag >= 32'h2D30_000C)
      two_d_add(probes, job, CodeOk, StTwoD | StFewerPeaks, StZeroSignal, 0, "y arm of noise");
    else two_d_add(probes, job, CodeOk, StTwoD, StZeroSignal, -1, "arm levels");
    two_d_run(probes, 1'b0, "arm levels");
  end

  two_d_corners();
endtask

// aborts in every phase of both arms and in pairing, at N = 8

task automatic test_two_d_abort();
  job_t jobs[$];
  job_t first;
  job_t second;
  int spread[5] = '{12, 900, 4000, 20, 1200};
  int pairing[5] = '{0, 150, 400, 800, 1300};
  string wanted[$] = '{
      "prep",
      "cov arm 0",
      "jac arm 0",
      "mdl arm 0",
      "spec arm 0",
      "prep arm 1",
      "cov arm 1",
      "jac arm 1",
      "mdl arm 1",
      "spec arm 1",
      "pairing"
  };

  watchdog_limit = 64'd60_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("speed_2d_n8.hex");
  set_y_arm(16);
  reg_write(EJ_REG_IRQ_ENABLE, IrqAbortDone);
  first  = cases[0];
  second = cases[1];
  for (int pattern = 0; pattern < 2; pattern++) begin
    u_mem.set_waits(32'h2DAB + pattern, 35 * pattern, 6 * pattern);
    for (int arm_index = 0; arm_index < 2; arm_index++) begin
      for (int unit = 0; unit < 5; unit++) begin
        for (int d = 0; d < 2; d++) begin
          jobs.delete();
          first.tag  = 32'h2DA0_0000 + 256 * arm_index + 16 * unit + 2 * d;
          second.tag = first.tag + 1;
          jobs.push_back(first);
          jobs.push_back(second);
          land_abort($sformatf("arm %0d %s +%0d", arm_index, unit_names[unit], d * spread[unit]),
                     jobs, (arm_index == 0) ? EvOwn : EvOwnArm1, unit, d * spread[unit], pattern);
        end
      end
    end
    foreach (pairing[d]) begin
      jobs.delete();
      first.tag  = 32'h2DA1_0000 + 2 * d;
      second.tag = first.tag + 1;
      jobs.push_back(first);
      jobs.push_back(second);
      land_abort($sformatf("pairing +%0d", pairing[d]), jobs, EvPairing, 0, pairing[d], pattern);
    end
    report_phases(pattern, wanted);
  end
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone);
endtask

// matrix-store parity in arm 1, and the injection taken by arm 0

// A bit of arm 1's store words flipped after its last write before the read
// aimed at: the first read of element (0, 0) in arm 1's Jacobi, or the last
// V read of arm 1's scan.
task automatic two_d_flip(input job_t job, input bit spectrum, input string what);
  int k;
  int sweeps;
  int idx[16];
  int index = -1;
  int pos = -1;
  int flip_after;
  int bit_index;
  int phase = spectrum ? EJ_MS_PHASE_SPEC : EJ_MS_PHASE_APASS;
  int unsigned taken;
  bit cause_before;
  longint unsigned rise_before;
  longint unsigned from_at;
  int flips_before;
  logic [31:0] status;
  store_elem_t elem;
  rec_t bare;

  store_reference(job, k, sweeps, idx);
  if (rec_code(job.expect_rec) != CodeOk || !job.expect_rec[4][EJ_ST_TWO_D_BIT] || k == 0) begin
    fail($sformatf("%s: the model gives STATUS %02h and K %0d", what, job.expect_rec[4], k));
    return;
  end
  from_at = spectrum ? arm1_spec_at : arm1_cov_at;
  if (!spectrum) begin
    elem  = store_elem(0, 0);
    index = store_index(elem);
    foreach (store_log[index][p])
    if (pos < 0 && store_log[index][p].kind == StoreRead && store_log[index][p].at > from_at)
      pos = p;
  end else begin
    for (int i = 0; i < StoreWords && index < 0; i++)
    for (int p = store_log[i].size() - 1; p >= 0; p--)
    if (store_log[i][p].kind == StoreRead && store_log[i][p].at > from_at) begin
      index = i;
      pos   = p;
      break;
    end
    elem.bank = index / EJ_BANK_DEPTH;
    elem.word = index % EJ_BANK_DEPTH;
  end
  if (pos < 0) begin
    fail($sformatf("%s: no read in arm 1 after cycle %0d", what, from_at));
    return;
  end
  flip_after = store_write_before(index, pos, spectrum ? StoreWriteV : StoreWriteA) + 1;
  if (flip_after == 0) begin
    fail($sformatf("%s: no write before the aimed read (log %s)", what, store_log_text(index)));
    return;
  end

  job.tag = store_tag++;
  place_job(job, 1'b0);
  bare_record(bare, job.tag, EJ_CODE_STORE_ERROR);
  sb.expect_record(bare, $sformatf("%s, tag %h", what, job.tag));
  bit_index = store_random_bit(spectrum);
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
  what = $sformatf("%s, bank %0d word %0d bit %0d", what, elem.bank, elem.word, bit_index);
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
  store_expect_error(store_fault_value(spectrum, elem.bank, elem.word, phase), 1);
  store_check_regs(what, 1'b1);
  store_clear(1'b1);
endtask

task automatic test_two_d_store();
  job_t job;
  watchdog_limit = 64'd40_000_000;
  store_env("cfg_default.hex");
  load_cases("two_d_three.hex");
  set_y_arm(16);
  enable(1);
  job   = cases[0];
  job.k = 2;
  two_d_flip(job, 1'b0, "A bit in arm 1's first Jacobi pass");
  two_d_flip(job, 1'b1, "V bit in arm 1's scan");
  job = cases[4];
  two_d_flip(job, 1'b0, "A bit in arm 1's first Jacobi pass, N 2");

  // the injection ends the job in arm 0, and the next 2-D job is clean
  job = cases[0];
  store_doppler_inject(job, InjectA, 1'b1, "inject A, 2-D job");
  store_doppler_clean(cases[1], "2-D job after the injection");
  job = cases[7];
  store_doppler_inject(job, InjectV, 1'b1, "inject V, 2-D job of 4 snapshots");
  store_doppler_clean(cases[2], "2-D job after the injection");
endtask

// reset in each arm and in pairing

localparam int TwoDResetArm0 = 0;
localparam int TwoDResetArm1 = 1;
localparam int TwoDResetPairing = 2;

task automatic two_d_reset_at(input string what, input int kind, input int unit, input int delay,
                              input job_t first_job, input job_t second_job, input int pattern);
  two_d_probe_t probes[$];
  logic [31:0] value;
  logic err;
  longint unsigned start;
  longint unsigned took;
  string parts[$];

  enable(0);
  wait_idle(4_000_000);
  restart_env();
  set_y_arm(16);
  u_mem.set_waits(32'h2DE5 + pattern, 30 * pattern, 8 * pattern);
  enable(1);
  place_job(first_job, 1'b0);
  place_job(second_job, 1'b0);
  doorbell(1'b0);

  start = cycle;
  forever begin
    @(negedge clk);
    if (cycle - start > 4_000_000) begin
      fail($sformatf("%s: the reset event never came", what));
      break;
    end
    if (kind == TwoDResetArm0 && u_dut.own[unit] && !chain_arm) break;
    if (kind == TwoDResetArm1 && u_dut.own[unit] && chain_arm) break;
    if (kind == TwoDResetPairing && chain_pairing) break;
  end
  repeat (delay) @(posedge clk);
  #(HalfPeriod / 3);
  phase_parts(parts);
  $display("%s: reset with %s", what, join_parts(parts));
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  if (u_mem.rd_pending() != 0 || u_mem.wr_pending() != 0)
    fail($sformatf("%s: bursts left in memory in reset", what));
  #(HalfPeriod / 2);
  rst_n = 1'b1;
  reset_shadow();
  sb.pending.delete();
  b_okay  = 0;
  b_error = 0;

  // an access whose setup phase is the first cycle after reset
  @(posedge clk);
  @(posedge clk);
  start = cycle;
  apb(1'b0, EJ_REG_Y_ARM, '0, 4'h0, 3'b000, value, err);
  took = cycle - start;
  if (err || value != 0)
    fail($sformatf("%s: Y_ARM after reset reads %h, PSLVERR %b", what, value, err));
  start = cycle;
  apb(1'b0, EJ_REG_STATUS, '0, 4'h0, 3'b000, value, err);
  if (cycle - start != took)
    fail($sformatf(
         "%s: first access after reset took %0d cycles, the next %0d", what, took, cycle - start));
  if (err || value != 0)
    fail($sformatf("%s: STATUS after reset reads %h, PSLVERR %b", what, value, err));
  reg_check(EJ_REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, {what, ": IRQ_STATUS after reset"});
  reg_check(EJ_REG_NRM_CONS, 32'hFFFF_FFFF, 0, {what, ": NRM_CONS after reset"});

  // the same jobs against the model
  restart_env();
  set_y_arm(16);
  u_mem.set_waits(32'h5A2D + pattern, 20 * pattern, 4 * pattern);
  enable(1);
  first_job.tag = first_job.tag + 32'h100;
  second_job.tag = second_job.tag + 32'h100;
  first_job.snap_addr = 0;
  second_job.snap_addr = 0;
  two_d_add(probes, first_job, CodeOk, StTwoD, 0, -1, what);
  two_d_add(probes, second_job, CodeOk, StTwoD, 0, -1, what);
  two_d_run(probes, 1'b0, {what, ", after the reset"});
endtask

task automatic test_two_d_reset();
  job_t first_job;
  job_t second_job;
  watchdog_limit = 64'd40_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("speed_2d_n8.hex");
  first_job = cases[0];
  first_job.tag = 32'h2DE0_0000;
  second_job = cases[1];
  second_job.tag = 32'h2DE0_0001;
  for (int pattern = 0; pattern < 2; pattern++) begin
    two_d_reset_at($sformatf("reset in cov, arm 0, pattern %0d", pattern), TwoDResetArm0,
                   EJ_OWN_COV, 300, first_job, second_job, pattern);
    two_d_reset_at($sformatf("reset in jac, arm 0, pattern %0d", pattern), TwoDResetArm0,
                   EJ_OWN_JAC, 1500, first_job, second_job, pattern);
    two_d_reset_at($sformatf("reset in prep, arm 1, pattern %0d", pattern), TwoDResetArm1,
                   EJ_OWN_PREP, 5, first_job, second_job, pattern);
    two_d_reset_at($sformatf("reset in jac, arm 1, pattern %0d", pattern), TwoDResetArm1,
                   EJ_OWN_JAC, 800, first_job, second_job, pattern);
    two_d_reset_at($sformatf("reset in spec, arm 1, pattern %0d", pattern), TwoDResetArm1,
                   EJ_OWN_SPEC, 100, first_job, second_job, pattern);
    two_d_reset_at($sformatf("reset in pairing, pattern %0d", pattern), TwoDResetPairing, 0, 60,
                   first_job, second_job, pattern);
  end
endtask

// result ring full while ej_res holds arm 0, and 1-D and 2-D jobs in every order

task automatic test_two_d_flow();
  job_t one_d[$];
  job_t two_d[$];
  job_t order[$];
  job_t urgent[$];
  job_t normal[$];
  job_t job;
  probe_t bursts[$];
  longint unsigned start;
  int unsigned taken;
  int unsigned from;
  int streak = 0;
  int u = 0;
  int n = 0;
  // 1-D (0) and 2-D (1) jobs in a row, so that every order of two follows
  bit kinds[$] = '{0, 1, 1, 0, 0, 1, 0, 1, 1};

  watchdog_limit = 64'd40_000_000;
  start_env("cfg_default.hex", 16, 64, 2);
  load_cases("every_m.hex");
  one_d.push_back(find_case(4, 0));
  one_d.push_back(find_case(9, 1));
  one_d.push_back(find_case(16, 2));
  one_d.push_back(doppler_job(12, 28, 7, 128));
  load_cases("two_d_three.hex");
  two_d.push_back(cases[0]);
  two_d.push_back(cases[4]);
  two_d.push_back(cases[7]);
  load_cases("two_d_same_u.hex");
  two_d.push_back(cases[5]);
  set_y_arm(16);
  enable(1);

  // one slot of the result ring is taken by the first record, so ej_res
  // holds the 2-D job's arm 0 while arm 1 computes and then waits at spec
  for (int i = 0; i < 3; i++) begin
    job = (i == 1) ? two_d[0] : one_d[i];
    job.tag = 32'h2DF0_0000 + i;
    place_job(job, 1'b0);
    sb.expect_record(job.expect_rec, $sformatf("ring full, job %0d", i));
  end
  doorbell(1'b0);
  start = cycle;
  while (!(u_dut.spec_ctx_valid && !u_dut.res_ctx_ready && chain_arm) && cycle - start < 4_000_000)
    @(posedge clk);
  if (!(u_dut.spec_ctx_valid && chain_arm)) fail("arm 1 never waited at spec with the ring full");
  idle_cycles(2000);
  if (b_okay != 1) fail($sformatf("%0d records written into a ring of 2", b_okay));
  reg_check(EJ_REG_RES_PROD, 32'h3FF, 1, "RES_PROD with the ring full");
  collect(3, 4_000_000, taken);

  // every order of two on each ring
  enable(0);
  wait_idle(4_000_000);
  setup_ring(RingRes, ResBase, 64);
  enable(1);
  for (int ring = 0; ring < 2; ring++) begin
    order.delete();
    foreach (kinds[i]) begin
      job = kinds[i] ? two_d[i%two_d.size()] : one_d[i%one_d.size()];
      job.tag = 32'h2DF1_0000 + 256 * ring + i;
      order.push_back(job);
    end
    run_jobs(order, ring == 0, 4_000_000);
  end

  // both rings waiting before ENABLE, the urgent one limited to one job in a row
  enable(0);
  wait_idle(4_000_000);
  reg_write(EJ_REG_STARVE_LIMIT, 1);
  order.delete();
  for (int i = 0; i < 3; i++) begin
    job = (i == 1) ? one_d[3] : two_d[i];
    job.tag = 32'h2DF2_0000 + i;
    place_job(job, 1'b1);
    urgent.push_back(job);
  end
  for (int i = 0; i < 3; i++) begin
    job = (i == 1) ? two_d[3] : one_d[i];
    job.tag = 32'h2DF2_0010 + i;
    place_job(job, 1'b0);
    normal.push_back(job);
  end
  while (u < urgent.size() || n < normal.size()) begin
    bit waiting = n < normal.size();
    if (u < urgent.size() && !(waiting && streak >= 1)) begin
      order.push_back(urgent[u++]);
      streak = waiting ? streak + 1 : 0;
    end else begin
      order.push_back(normal[n++]);
      streak = 0;
    end
  end
  foreach (order[i]) begin
    sb.expect_record(order[i].expect_rec, $sformatf(
                     "both rings, choice %0d, tag %h", i, order[i].tag));
    add_probe(bursts, order[i], -1, $sformatf("tag %h", order[i].tag));
  end
  from = u_mem.ar_count();
  doorbell(1'b1);
  doorbell(1'b0);
  enable(1);
  collect(order.size(), 4_000_000, taken);
  check_snap_reads(bursts, from, "both rings");
endtask

// descriptor checks of 2-D jobs on both sides of each limit

function automatic job_t two_d_limit(job_t base, int l, int m, int my, int k);
  job_t job = base;
  job.l = l;
  job.m = m;
  job.my = my;
  job.k = k;
  job.snap_addr = 0;
  if (my == 0) begin
    job.start_y = 0;
    job.step_y  = 0;
  end
  return job;
endfunction

task automatic test_two_d_malformed();
  probe_t probes[$];
  job_t base;
  job_t job;
  logic [31:0] value;
  longint unsigned top = AddrSpan;
  int reserved[4] = '{28, 29, 30, 31};

  start_env("cfg_default.hex", 16, 64, 64);

  // Y_ARM: 29 is the largest LY, a larger one is refused and changes nothing
  reg_write_expect(EJ_REG_Y_ARM, 29, 1'b0);
  cfg[CfgYArm] = 29;
  reg_check(EJ_REG_Y_ARM, 32'hFFFF_FFFF, 29, "Y_ARM after a write of 29");
  reg_write_expect(EJ_REG_Y_ARM, 30, 1'b1);
  reg_check(EJ_REG_Y_ARM, 32'hFFFF_FFFF, 29, "Y_ARM after a refused write of 30");
  reg_write_expect(EJ_REG_Y_ARM, 63, 1'b1);
  reg_check(EJ_REG_Y_ARM, 32'hFFFF_FFFF, 29, "Y_ARM after a refused write of 63");
  enable(1);
  reg_write_expect(EJ_REG_Y_ARM, 16, 1'b1);
  reg_check(EJ_REG_Y_ARM, 32'hFFFF_FFFF, 29, "Y_ARM after a write while enabled");
  enable(0);
  wait_idle(100_000);
  reg_write_expect(EJ_REG_Y_ARM, 16, 1'b0);
  cfg[CfgYArm] = 16;
  enable(1);

  load_cases("two_d_three.hex");
  base   = cases[0];
  base.k = 2;
  for (int n = 1; n < 8; n++) base.extra[n-1] = base.snap;

  // MY, and K against MY
  add_probe(probes, two_d_limit(base, 16, 12, 3, 2), CodeMalformed, "MY 3");
  add_probe(probes, two_d_limit(base, 16, 12, 4, 2), CodeOk, "MY 4");
  add_probe(probes, two_d_limit(base, 16, 12, 16, 2), CodeOk, "MY 16, LY 16");
  add_probe(probes, two_d_limit(base, 16, 12, 17, 2), CodeMalformed, "MY 17");
  add_probe(probes, two_d_limit(base, 16, 12, 4, 3), CodeOk, "K 3, MY 4");
  add_probe(probes, two_d_limit(base, 16, 12, 4, 4), CodeMalformed, "K 4, MY 4");
  add_probe(probes, two_d_limit(base, 16, 12, 5, 4), CodeOk, "K 4, MY 5");
  add_probe(probes, two_d_limit(base, 16, 4, 12, 4), CodeMalformed, "K 4, M 4, MY 12");

  // L + LY - 1 against 32
  add_probe(probes, two_d_limit(base, 17, 12, 12, 2), CodeOk, "L 17, LY 16");
  add_probe(probes, two_d_limit(base, 18, 12, 12, 2), CodeMalformed, "L 18, LY 16");

  // y grid span
  job = base;
  job.count = 257;
  job.step = 100;
  job.step_y = 255;
  add_probe(probes, job, CodeOk, "COUNT 257, STEP_Y 255");
  job.step_y = 256;
  add_probe(probes, job, CodeMalformed, "COUNT 257, STEP_Y 256");
  job.count  = 2;
  job.step_y = 65535;
  add_probe(probes, job, CodeOk, "COUNT 2, STEP_Y 65535");

  // bytes 28 to 31 in a 1-D job
  job = base;
  job.my = 0;
  job.start_y = 0;
  job.step_y = 0;
  add_probe(probes, job, CodeOk, "MY 0, bytes 28 to 31 zero");
  foreach (reserved[i])
    add_probe(probes, raw_job(job, reserved[i], 8'h01 << (2 * i)), CodeMalformed, $sformatf(
              "MY 0, byte %0d not zero", reserved[i]));

  run_batch(probes, "2-D descriptor checks, LY 16");

  // The reach check with 4 (L + LY - 1) bytes. These snapshots share the last bytes of the
  // address space, so the job that is read is placed last in a batch of its own.
  probes.delete();
  job = base;
  job.snap_addr = top - 112;
  add_probe(probes, job, CodeMalformed, "31 channels at 2^40 - 112");
  job.snap_addr = top - 64;
  add_probe(probes, job, CodeMalformed, "31 channels at 2^40 - 64, in reach for L alone");
  job.snap_addr = top - 128;
  add_probe(probes, job, CodeOk, "31 channels ending at 2^40 - 5");
  run_batch(probes, "2-D reach check, one snapshot");
  probes.delete();
  job.nx = 1;
  job.stride = 128;
  job.snap_addr = top - 240;
  add_probe(probes, job, CodeMalformed, "N 2, last snapshot past 2^40 - 1");
  job.snap_addr = top - 256;
  add_probe(probes, job, CodeOk, "N 2, last snapshot ending at 2^40 - 5");
  run_batch(probes, "2-D reach check, two snapshots");

  // LY below MY, and the smallest LY
  probes.delete();
  two_d_set_ly(15);
  add_probe(probes, two_d_limit(base, 16, 12, 16, 2), CodeMalformed, "MY 16, LY 15");
  add_probe(probes, two_d_limit(base, 16, 12, 15, 2), CodeOk, "MY 15, LY 15");
  run_batch(probes, "2-D descriptor checks, LY 15");
  probes.delete();
  two_d_set_ly(3);
  add_probe(probes, two_d_limit(base, 16, 12, 4, 2), CodeMalformed, "MY 4, LY 3");
  add_probe(probes, two_d_limit(base, 16, 12, 0, 2), CodeOk, "1-D job with LY 3");
  run_batch(probes, "2-D descriptor checks, LY 3");

  // map entries of all C = L + LY - 1 channels, which replace the check of L
  probes.delete();
  two_d_set_ly(16);
  enable(0);
  wait_idle(100_000);
  set_map(30, 31);
  enable(1);
  add_probe(probes, two_d_limit(base, 16, 12, 12, 2), CodeMalformed, "map entry 30 at 31");
  add_probe(probes, two_d_limit(base, 16, 12, 0, 2), CodeOk, "1-D job, map entry 30 at 31");
  run_batch(probes, "2-D map check, entry 30 at 31");
  probes.delete();
  enable(0);
  wait_idle(100_000);
  set_map(30, 30);
  set_map(5, 30);
  set_map(30, 5);
  enable(1);
  add_probe(probes, two_d_limit(base, 16, 12, 12, 2), CodeOk, "map entry 5 at 30");
  add_probe(probes, two_d_limit(base, 16, 12, 0, 2), CodeMalformed, "1-D job, map entry 5 at 30");
  run_batch(probes, "2-D map check, entry 5 at 30");
endtask

// cycles per 2-D job in the scenario of the 2-D figures, without a target

task automatic test_speed_2d(input string file);
  job_t job;
  int unsigned jobs = 200;
  int unsigned first_aw;
  int unsigned taken;
  longint unsigned start;
  longint unsigned interval;
  longint unsigned worst = 0;
  real mean;
  real steady;

  if ($value$plusargs("jobs=%d", jobs)) $display("speed 2-D: %0d jobs", jobs);
  watchdog_limit = 64'd40_000_000;
  start_env("cfg_default.hex", 16, 256, 256);
  set_y_arm(16);
  load_cases(file);
  if (jobs > cases.size()) jobs = cases.size();
  for (int n = 0; n < jobs; n++) begin
    job = cases[n];
    place_job(job, 1'b0);
    sb.expect_record(job.expect_rec, $sformatf("tag %h", job.tag));
    if (rec_code(job.expect_rec) != CodeOk || !job.expect_rec[4][EJ_ST_TWO_D_BIT])
      fail($sformatf(
           "model gives STATUS %02h for tag %h, a computed 2-D job expected",
           job.expect_rec[4],
           job.tag
           ));
  end
  doorbell(1'b0);
  first_aw = aw_times.size();
  start = cycle;
  enable(1);
  wait_records(jobs, 64'd60_000 * jobs);
  collect(jobs, 1_000_000, taken);
  if (aw_times.size() < first_aw + jobs) begin
    fail($sformatf("%0d record writes for %0d jobs", aw_times.size() - first_aw, jobs));
    return;
  end
  for (int n = 1; n < jobs; n++) begin
    interval = aw_times[first_aw+n] - aw_times[first_aw+n-1];
    if (interval > worst) worst = interval;
  end
  mean   = real'(aw_times[first_aw+jobs-1] - start) / jobs;
  steady = real'(aw_times[first_aw+jobs-1] - aw_times[first_aw]) / (jobs - 1);
  $display(
      "speed 2-D %s: mean %0.1f cycles per job over %0d jobs, %0.1f after the first, worst %0d",
      file, mean, jobs, steady, worst);
endtask
