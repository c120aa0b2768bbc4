// TLS-ESPRIT jobs, included in tb_top

localparam int EspMethod = 8'h10;
localparam int EspQrCap = EJ_ESP_QR_CAP;
localparam int EspSweepCap = 10;

// case tags written by gen_esprit.py
localparam int unsigned EspTagEveryM = 32'h3E00_0000;
localparam int unsigned EspTagWideK = 32'h3E01_0000;
localparam int unsigned EspTagEndFire = 32'h3E02_0000;
localparam int unsigned EspTagEqualPair = 32'h3E03_0000;
localparam int unsigned EspTagNoiseOnly = 32'h3E04_0000;
localparam int unsigned EspTagFullScale = 32'h3E05_0000;
localparam int unsigned EspTagZero = 32'h3E06_0000;
localparam int unsigned EspTagSingle = 32'h3E07_0000;
localparam int unsigned EspTagComplex = 32'h3E08_0000;
localparam int unsigned EspTagQrCap = 32'h3E09_0000;
localparam int unsigned EspTagTwoD = 32'h3E0A_0000;

// where the chain holds an ESPRIT job: visits of ej_esp (1 before the second
// solve, 2 after it) and the second solve in ej_jac
int esp_visits = 0;
bit esp_in_solve = 1'b0;
longint unsigned esp_rise[2];
longint unsigned esp_fall[2];
longint unsigned esp_solve_rise = 0;
longint unsigned esp_solve_fall = 0;
longint unsigned esp_last_read[2];
logic [EJ_OWN_W-1:0] esp_own_before = '0;

// offsets of the last store read of each visit in a reference run, 0 when unknown
longint unsigned esp_split[2] = '{0, 0};

logic [EJ_BANKS-1:0] esp_bank_read;

for (genvar b = 0; b < EJ_BANKS; b++) begin : g_esp_read
  assign esp_bank_read[b] = u_dut.u_mstore.g_bank[b].u_ram.g_small.u_rf.ren_in;
end

logic [EJ_OWN_W-1:0] esp_own_now;

always @(posedge clk) begin
  esp_own_now = u_dut.own;
  if (!rst_n) begin
    esp_visits = 0;
    esp_in_solve = 1'b0;
    esp_own_before = '0;
  end else begin
    if (esp_own_now[EJ_OWN_COV] && !esp_own_before[EJ_OWN_COV]) begin
      esp_visits   = 0;
      esp_in_solve = 1'b0;
    end
    if (esp_own_now[EJ_OWN_ESP] && !esp_own_before[EJ_OWN_ESP]) begin
      if (esp_visits < 2) begin
        esp_rise[esp_visits] = cycle;
        esp_last_read[esp_visits] = cycle;
      end
      esp_visits++;
      esp_in_solve = 1'b0;
    end
    if (!esp_own_now[EJ_OWN_ESP] && esp_own_before[EJ_OWN_ESP] && esp_visits > 0 && esp_visits <= 2)
      esp_fall[esp_visits-1] = cycle;
    if (esp_own_now[EJ_OWN_JAC] && !esp_own_before[EJ_OWN_JAC] && esp_visits > 0) begin
      esp_in_solve   = 1'b1;
      esp_solve_rise = cycle;
    end
    if (!esp_own_now[EJ_OWN_JAC] && esp_own_before[EJ_OWN_JAC] && esp_in_solve) esp_solve_fall = cycle;
    if (esp_own_now[EJ_OWN_ESP] && |esp_bank_read && esp_visits > 0 && esp_visits <= 2)
      esp_last_read[esp_visits-1] = cycle;
    esp_own_before = esp_own_now;
  end
end

// name of the ESPRIT phase that a unit holds, for the abort tables
function automatic string esp_part(int unit);
  int visit = esp_visits - 1;
  if (unit == EJ_OWN_JAC) return esp_in_solve ? "second solve" : "";
  if (unit != EJ_OWN_ESP || visit < 0 || visit > 1) return "";
  if (esp_split[visit] == 0) return (visit == 0) ? "esp first visit" : "esp second visit";
  if (cycle - esp_rise[visit] <= esp_split[visit]) return (visit == 0) ? "esp subspace" : "esp pencil";
  return (visit == 0) ? "esp G" : "esp QR and angles";
endfunction

// job helpers

function automatic bit esp_is(job_t job);
  return (job.calset & 8'h30) == EspMethod;
endfunction

function automatic int esp_angle(rec_t rec, int n);
  return int'($signed(16'(rec_field(rec, 128 + 16 * n, 16))));
endfunction

// distance of two Q1.15 angles on the circle, in LSB
function automatic int esp_angle_gap(int angle, real u);
  int want = int'($rtoi(u * 32768.0 + ((u < 0) ? -0.5 : 0.5)));
  int gap = int'($signed(16'(angle - want)));
  return (gap < 0) ? -gap : gap;
endfunction

function automatic bit esp_has_angle(rec_t rec, real u, real tolerance);
  for (int n = 0; n < int'(rec[5]) && n < 4; n++)
    if (esp_angle_gap(esp_angle(rec, n), u) <= int'(tolerance * 32768.0)) return 1'b1;
  return 1'b0;
endfunction

// Layout of a record of an ESPRIT job with code OK: angles ascending and
// zero from the angle count on, no peak values in a 1-D record, bytes 36, 37
// and 56 to 63 zero, and SWEEPS2 and QR2 within their caps and zero for K = 1.
function automatic void esp_check_layout(rec_t rec, string what);
  int k = int'(rec[5]);
  bit fewer = rec[4][4+EJ_FLAG_FEWER_PEAKS];
  bit two_d = rec[4][7];
  bit shape_ok = 1'b0;
  if (rec_code(rec) != CodeOk) return;
  if (rec[38] > EspSweepCap || rec[39] > EspQrCap)
    fail($sformatf("%s: SWEEPS2 %0d QR2 %0d above the caps", what, rec[38], rec[39]));
  if (!two_d) begin
    for (int i = 24; i < 38; i++)
      if (rec[i] != 0) fail($sformatf("%s: byte %0d of a 1-D ESPRIT record is %02h", what, i, rec[i]));
    for (int i = 56; i < 64; i++)
      if (rec[i] != 0) fail($sformatf("%s: reserved byte %0d is %02h", what, i, rec[i]));
    if (k <= 1 && (rec[38] != 0 || rec[39] != 0))
      fail($sformatf("%s: K %0d with SWEEPS2 %0d and QR2 %0d", what, k, rec[38], rec[39]));
    if (k > 4) fail($sformatf("%s: K %0d", what, k));

    // the angle count is K, or fewer with a complex pair
    for (int count = fewer ? k - 1 : k; count >= (fewer ? k - 2 : k) && count >= 0; count--) begin
      bit ok = 1'b1;
      for (int n = 1; n < count; n++) if (esp_angle(rec, n) < esp_angle(rec, n - 1)) ok = 1'b0;
      for (int n = count; n < 4; n++) if (esp_angle(rec, n) != 0) ok = 1'b0;
      if (ok) shape_ok = 1'b1;
    end
    if (!shape_ok)
      fail($sformatf(
           "%s: angles %h %h %h %h with K %0d and FEWER_PEAKS %b are not ascending and zero-filled",
           what,
           16'(esp_angle(rec, 0)),
           16'(esp_angle(rec, 1)),
           16'(esp_angle(rec, 2)),
           16'(esp_angle(rec, 3)),
           k,
           fewer
           ));
  end else begin
    for (int i = 52; i < 64; i++)
      if (rec[i] != 0) fail($sformatf("%s: reserved byte %0d of a 2-D record is %02h", what, i, rec[i]));
  end
endfunction

// a MUSIC record of release 1.2 has bytes 38 and 39 zero
function automatic void esp_check_music(rec_t rec, string what);
  if (rec[38] != 0 || rec[39] != 0)
    fail($sformatf("%s: MUSIC record with bytes 38, 39 = %02h %02h", what, rec[38], rec[39]));
endfunction

function automatic void esp_add(ref two_d_probe_t probes[$], input job_t job, input int code,
                                input int set_bits, input int clear_bits, input int k,
                                input string what = "");
  two_d_add(probes, job, code, set_bits, clear_bits, k,
            (what == "") ? (esp_is(job) ? "ESPRIT" : "MUSIC") : what);
endfunction

// places the batch on one ring behind one doorbell and checks every record
// against the model, and the model's records against the case and the layout
task automatic esp_run(ref two_d_probe_t probes[$], input bit urgent, input string what);
  probe_t bursts[$];
  int unsigned from = u_mem.ar_count();
  int unsigned taken;
  foreach (probes[i]) begin
    place_job(probes[i].job, urgent);
    sb.expect_record(probes[i].job.expect_rec, probes[i].what);
    two_d_check_model(probes[i]);
    if (esp_is(probes[i].job)) esp_check_layout(probes[i].job.expect_rec, probes[i].what);
    else esp_check_music(probes[i].job.expect_rec, probes[i].what);
    add_probe(bursts, probes[i].job, -1, probes[i].what);
  end
  doorbell(urgent);
  collect(probes.size(), 64'd400_000 * probes.size(), taken);
  check_snap_reads(bursts, from, what);
endtask

function automatic job_t esp_find(int unsigned tag);
  foreach (cases[i]) if (cases[i].tag == tag) return cases[i];
  fail($sformatf("no ESPRIT case with tag %h", tag));
  return cases[0];
endfunction

function automatic job_t esp_music(job_t job);
  job.calset = job.calset & 3;
  return job;
endfunction

// every M, both rings, twice under different waits

task automatic test_esprit_basic();
  two_d_probe_t probes[$];
  rec_t first[$];
  rec_t second[$];
  job_t again[$];
  int from;
  watchdog_limit = 64'd200_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("esprit_every_m.hex");
  enable(1);

  for (int i = 0; i < cases.size(); i += 12) begin
    probes.delete();
    for (int n = i; n < i + 12 && n < cases.size(); n++) begin
      job_t job = cases[n];
      if (n % 3 == 0) again.push_back(job);
      esp_add(probes, job, CodeOk, 0, StTwoD, (job.k != 0) ? job.k : -1,
              $sformatf("M %0d L %0d K %0d N %0d", job.m, job.l, job.k, job.nx + 1));
    end
    from = sb.history.size();
    esp_run(probes, (i / 12) % 2 == 1, $sformatf("every M, batch %0d", i / 12));
    for (int n = from; n < sb.history.size(); n++) if ((i + n - from) % 3 == 0) first.push_back(
        sb.history[n]);
  end

  // a third of them once more under waits
  u_mem.set_waits(32'hE5B0, 40, 10);
  for (int i = 0; i < again.size(); i += 8) begin
    probes.delete();
    for (int n = i; n < i + 8 && n < again.size(); n++) begin
      job_t job = again[n];
      job.snap_addr = 0;
      esp_add(probes, job, CodeOk, 0, StTwoD, -1, "under waits");
    end
    from = sb.history.size();
    esp_run(probes, (i / 8) % 2 == 0, $sformatf("under waits, batch %0d", i / 8));
    for (int n = from; n < sb.history.size(); n++) second.push_back(sb.history[n]);
  end
  compare_runs("ESPRIT jobs under waits", first, second);
endtask

// directed and searched cases, each with what the model's record must show

function automatic void esp_expect_case(two_d_probe_t probe);
  rec_t rec = probe.job.expect_rec;
  int unsigned kind = probe.job.tag & 32'hFFFF_0000;
  int unsigned low = probe.job.tag & 32'hFFFF;
  int flags = rec_flags(rec);
  string what = probe.what;
  case (kind)
    EspTagWideK:
    if (rec[38] == 0) fail($sformatf("%s: the model ran no second solve (SWEEPS2 0)", what));
    EspTagEndFire: begin
      real end_fire = (low / 16 == 0) ? 1.0 : (low / 16 == 1) ? -1.0 : 1.0 - 1.0 / 32768.0;
      if (!esp_has_angle(rec, 0.3, 0.02))
        fail($sformatf("%s: the model lost the source at 0.3 beside end-fire", what));
      if (!esp_has_angle(rec, end_fire, 0.02))
        fail($sformatf("%s: the model lost the source at %f", what, end_fire));
    end
    EspTagEqualPair: begin
      if (flags != 0 || rec[39] >= EspQrCap)
        fail($sformatf("%s: the model gives flags %0h and QR2 %0d", what, flags, rec[39]));
      if (!esp_has_angle(rec, -0.2, 0.005) || !esp_has_angle(rec, 0.2, 0.005))
        fail($sformatf("%s: the model does not give the pair at -0.2 and 0.2", what));
    end
    EspTagSingle: begin
      real truth[4] = '{0.95, -0.999, 1.0, 0.0};
      if (!esp_has_angle(rec, truth[low%4], 0.01))
        fail($sformatf("%s: the model's angle %h is not %f", what, 16'(esp_angle(rec, 0)),
                       truth[low%4]));
    end
    EspTagNoiseOnly:
    if (flags != 0) fail($sformatf("%s: flags %0h for a noise-only cell", what, flags));
    EspTagZero:
    if (rec[38] != 0 || rec[39] != 0) fail($sformatf("%s: bytes 38, 39 not zero", what));
    EspTagComplex:
    if (!flags[EJ_FLAG_FEWER_PEAKS])
      fail($sformatf("%s: the model record has lost its complex pair (no FEWER_PEAKS)", what));
    EspTagQrCap:
    if (rec[39] != EspQrCap || !flags[EJ_FLAG_SWEEP_CAP])
      fail($sformatf(
           "%s: the model record has lost the QR cap (QR2 %0d, flags %0h)", what, rec[39], flags));
    default: ;
  endcase
endfunction

task automatic esp_edge_probes(ref two_d_probe_t probes[$]);
  foreach (cases[i]) begin
    job_t job = cases[i];
    int unsigned kind = job.tag & 32'hFFFF_0000;
    int set_bits = 0;
    int clear_bits = StTwoD;
    int k = job.k;
    string name;
    case (kind)
      EspTagWideK: name = "2K above M";
      EspTagEndFire: name = "end-fire beside 0.3";
      EspTagEqualPair: name = "equal pair at +-0.2 without noise";
      EspTagSingle: name = "K = 1";
      EspTagFullScale: begin
        name = "every input at -32768";
        if (k == 0) k = -1;
      end
      EspTagZero: begin
        name = "ZERO_SIGNAL";
        set_bits = StZeroSignal;
        k = 0;
      end
      EspTagNoiseOnly: begin
        name = "noise only, automatic K";
        clear_bits = StTwoD | StZeroSignal | StFewerPeaks | StSweepCap;
      end
      EspTagComplex: begin
        name = "complex pair";
        set_bits = StFewerPeaks;
      end
      EspTagQrCap: begin
        name = "QR cap";
        set_bits = StSweepCap;
      end
      default: name = "case";
    endcase
    esp_add(probes, job, CodeOk, set_bits, clear_bits, k, $sformatf(
            "%s, M %0d L %0d K %0d N %0d", name, job.m, job.l, job.k, job.nx + 1));
  end
endtask

task automatic test_esprit_edges();
  two_d_probe_t probes[$];
  two_d_probe_t batch[$];
  rec_t first[$];
  rec_t second[$];
  int from;
  watchdog_limit = 64'd100_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("esprit_edges.hex");
  esp_edge_probes(probes);
  load_cases("esprit_search.hex");
  esp_edge_probes(probes);
  enable(1);
  for (int pattern = 0; pattern < 2; pattern++) begin
    u_mem.set_waits(32'hE5E0 + pattern, 35 * pattern, 9 * pattern);
    from = sb.history.size();
    for (int i = 0; i < probes.size(); i += 10) begin
      batch.delete();
      for (int n = i; n < i + 10 && n < probes.size(); n++) begin
        probes[n].job.snap_addr = 0;
        batch.push_back(probes[n]);
      end
      esp_run(batch, (i / 10 + pattern) % 2 == 1, $sformatf("edges, pattern %0d", pattern));
      foreach (batch[n]) esp_expect_case(batch[n]);
    end
    for (int n = from; n < sb.history.size(); n++)
    if (pattern == 0) first.push_back(sb.history[n]);
    else second.push_back(sb.history[n]);
  end
  compare_runs("ESPRIT edge cases under waits", first, second);
endtask

// 2-D ESPRIT jobs, grouped by the LY they were drawn for

task automatic test_esprit_two_d();
  two_d_probe_t probes[$];
  int lys[$];
  watchdog_limit = 64'd60_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("esprit_2d.hex");
  enable(1);
  foreach (cases[i]) begin
    bit seen = 1'b0;
    foreach (lys[g]) if (lys[g] == cases[i].ly) seen = 1'b1;
    if (!seen) lys.push_back(cases[i].ly);
  end
  for (int pattern = 0; pattern < 2; pattern++) begin
    u_mem.set_waits(32'hE52D + pattern, 30 * pattern, 8 * pattern);
    foreach (lys[g]) begin
      probes.delete();
      two_d_set_ly(lys[g]);
      foreach (cases[i]) begin
        job_t job = cases[i];
        if (job.ly != lys[g]) continue;
        job.snap_addr = 0;
        esp_add(probes, job, CodeOk, StTwoD, 0, -1, $sformatf("2-D ESPRIT, %s", two_d_name(job)));
      end
      esp_run(probes, (g + pattern) % 2 == 1, $sformatf("2-D ESPRIT, LY %0d", lys[g]));
    end
  end
endtask

// MUSIC and ESPRIT, 1-D and 2-D, in every order of two, on both rings

task automatic test_esprit_mixed();
  two_d_probe_t probes[$];
  job_t kinds[4];
  job_t job;
  // every ordered pair of the four kinds follows once
  int order[17] = '{0, 0, 1, 0, 2, 0, 3, 1, 1, 2, 1, 3, 2, 2, 3, 3, 0};
  string names[4] = '{"1-D MUSIC", "1-D ESPRIT", "2-D MUSIC", "2-D ESPRIT"};
  watchdog_limit = 64'd100_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("esprit_2d.hex");
  kinds[3] = esp_find(EspTagTwoD + 1);
  kinds[2] = esp_music(kinds[3]);
  load_cases("esprit_every_m.hex");
  foreach (cases[i]) if (cases[i].m == 12 && cases[i].k == 2 && cases[i].count != 0) kinds[1] = cases[i];
  kinds[0] = esp_music(kinds[1]);
  set_y_arm(kinds[3].ly);
  enable(1);

  // the normal ring in one batch, the urgent ring in two that overlap by one
  // job, and the normal ring again under waits
  for (int pass = 0; pass < 3; pass++) begin
    if (pass == 2) u_mem.set_waits(32'hE5AA, 30, 8);
    for (int n = 0; n < 17; n++) begin
      job = kinds[order[n]];
      job.tag = 32'h3E0F_0000 + 256 * pass + n;
      job.snap_addr = 0;
      esp_add(probes, job, CodeOk, (order[n] >= 2) ? StTwoD : 0, (order[n] >= 2) ? 0 : StTwoD, -1,
              $sformatf("%s, position %0d of pass %0d", names[order[n]], n, pass));
      if (n == 16 || (pass == 1 && n == 8)) begin
        esp_run(probes, pass == 1, $sformatf("mixed, pass %0d", pass));
        probes.delete();
        if (pass == 1 && n == 8) begin
          job.tag += 32'h80;
          job.snap_addr = 0;
          esp_add(probes, job, CodeOk, (order[n] >= 2) ? StTwoD : 0, (order[n] >= 2) ? 0 : StTwoD,
                  -1, $sformatf("%s, position %0d of pass %0d again", names[order[n]], n, pass));
        end
      end
    end
  end
endtask

// malformed cases of the method on both sides of each limit

function automatic job_t esp_raw(job_t job, int offset, int value);
  job.snap_addr = alloc_job_snaps(job);
  pack_desc(job);
  job.desc[offset] = byte'(value);
  job.raw_desc = 1'b1;
  return job;
endfunction

task automatic test_esprit_malformed();
  probe_t probes[$];
  job_t base;
  job_t job;
  job_t two_d;
  int unsigned tag = 32'h3E0E_0000;
  int byte15_bad[8] = '{8'h14, 8'h18, 8'h50, 8'h90, 8'h20, 8'h30, 8'h04, 8'h80};
  int byte15_good[5] = '{8'h10, 8'h13, 8'h00, 8'h03, 8'h12};
  watchdog_limit = 64'd60_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("esprit_every_m.hex");
  foreach (cases[i]) if (cases[i].m == 8 && cases[i].l == 32 && cases[i].k == 2) base = cases[i];
  base.start = -16384;
  base.step = 256;
  base.count = 64;
  enable(1);

  // byte 15
  foreach (byte15_bad[i]) begin
    job = base;
    job.tag = tag++;
    job.calset = byte15_bad[i];
    add_probe(probes, job, CodeMalformed, $sformatf("byte 15 = %02h", byte15_bad[i]));
  end
  foreach (byte15_good[i]) begin
    job = base;
    job.tag = tag++;
    job.calset = byte15_good[i];
    add_probe(probes, job, CodeOk, $sformatf("byte 15 = %02h", byte15_good[i]));
  end

  // grid fields, unchecked with METHOD 1 and checked with METHOD 0
  for (int method = 0; method < 2; method++) begin
    int grids[8][2] = '{
        '{0, 256},
        '{513, 64},
        '{65535, 1},
        '{512, 128},
        '{1, 65535},
        '{257, 256},
        '{257, 255},
        '{2, 65535}
    };
    bit bad[8] = '{1, 1, 1, 0, 0, 1, 0, 0};
    foreach (grids[g]) begin
      job = base;
      job.tag = tag++;
      job.calset = method ? EspMethod : 0;
      job.count = grids[g][0];
      job.step = grids[g][1];
      add_probe(probes, job, (method == 0 && bad[g]) ? CodeMalformed : CodeOk, $sformatf(
                "METHOD %0d, COUNT %0d STEP %0d", method, job.count, job.step));
    end

    // bytes 28 to 31 of a 1-D job
    for (int b = 28; b < 32; b++) begin
      job = base;
      job.tag = tag++;
      job.calset = method ? EspMethod : 0;
      add_probe(probes, esp_raw(job, b, 1 << (b % 8)), CodeMalformed, $sformatf(
                "METHOD %0d, 1-D byte %0d set", method, b));
    end
  end

  // checks that do not depend on the method
  job = base;
  job.tag = tag++;
  job.calset = EspMethod;
  job.k = 8;
  add_probe(probes, job, CodeMalformed, "METHOD 1, K above min(4, M - 1)");
  job = base;
  job.tag = tag++;
  job.calset = EspMethod;
  job.m = 17;
  add_probe(probes, job, CodeMalformed, "METHOD 1, M 17");
  run_probes(probes);
  check_no_snapshot_read(probes);

  // the y grid of a 2-D job
  probes.delete();
  load_cases("esprit_2d.hex");
  two_d = esp_find(EspTagTwoD + 1);
  two_d_set_ly(two_d.ly);
  for (int method = 0; method < 2; method++) begin
    int grids[4][2] = '{'{257, 256}, '{257, 255}, '{0, 0}, '{600, 300}};
    bit bad[4] = '{1, 0, 1, 1};
    foreach (grids[g]) begin
      job = two_d;
      job.tag = tag++;
      job.calset = method ? EspMethod : 0;
      job.count = grids[g][0];
      job.step = (grids[g][0] > 1) ? 65535 / (grids[g][0] - 1) - 1 : 0;
      job.step_y = grids[g][1];
      job.start_y = -32768;
      job.snap_addr = 0;
      if (grids[g][0] == 600) job.step = 1;
      add_probe(probes, job, (method == 0 && bad[g]) ? CodeMalformed : CodeOk, $sformatf(
                "2-D METHOD %0d, COUNT %0d STEP_Y %0d", method, job.count, job.step_y));
    end
  end
  run_probes(probes);
  check_no_snapshot_read(probes);
endtask

// aborts in each ESPRIT phase, placed from the ownership of a reference run

task automatic esp_reference(inout job_t job, output longint unsigned spans[5]);
  job_t jobs[$];
  esp_split = '{0, 0};
  jobs.push_back(job);
  enable(1);
  run_jobs(jobs, 1'b0, 4_000_000);
  if (esp_visits == 0) begin
    fail($sformatf("reference %h: ej_esp never held the job", job.tag));
    spans = '{0, 0, 0, 0, 0};
    return;
  end
  spans[0] = esp_last_read[0] - esp_rise[0];
  spans[1] = esp_fall[0] - esp_rise[0];
  spans[2] = (esp_visits > 1) ? esp_rise[1] - esp_rise[0] : 0;
  spans[3] = (esp_visits > 1) ? esp_last_read[1] - esp_rise[1] : 0;
  spans[4] = (esp_visits > 1) ? esp_fall[1] - esp_rise[1] : 0;
  $display(
      "reference %h: esp %0d cycles (last read +%0d), solve at +%0d for %0d, esp again at +%0d for %0d (last read +%0d)",
      job.tag, spans[1], spans[0], esp_solve_rise - esp_rise[0], esp_solve_fall - esp_solve_rise,
      spans[2], spans[4], spans[3]);
endtask

task automatic esp_abort_landings(input job_t job, input int pattern, input int points);
  job_t jobs[$];
  longint unsigned spans[5];
  int delays[$];
  job.tag = 32'h3E0D_0000 + 32'h1000 * pattern + (job.k << 8);
  esp_reference(job, spans);
  if (spans[1] == 0) return;
  esp_split[0] = spans[0];
  esp_split[1] = spans[3];

  // the first visit, the second solve and the second visit
  for (int i = 0; i < points; i++) delays.push_back(int'(spans[1] * i / points));
  delays.push_back(int'((spans[0] + spans[1]) / 2));
  if (spans[2] != 0) begin
    delays.push_back(int'(spans[2] + (spans[3] + spans[4]) / 2));
    for (int i = 0; i < points; i++)
      delays.push_back(int'(spans[1] + (spans[2] - spans[1]) * (2 * i + 1) / (2 * points)));
    for (int i = 0; i < 2 * points; i++)
      delays.push_back(int'(spans[2] + spans[4] * i / (2 * points)));
  end
  foreach (delays[i]) begin
    jobs.delete();
    job.tag++;
    jobs.push_back(job);
    land_abort($sformatf("esprit K %0d +%0d", job.k, delays[i]), jobs, EvOwn, EJ_OWN_ESP,
               delays[i], pattern);
  end
  esp_split = '{0, 0};
endtask

task automatic test_esprit_abort();
  job_t kinds[$];
  string wanted[$] = '{"esp subspace", "esp G", "second solve", "esp pencil", "esp QR and angles"};
  watchdog_limit = 64'd200_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("esprit_every_m.hex");
  foreach (cases[i])
  if (cases[i].m == 16 && cases[i].l == 32 && cases[i].k != 0 && cases[i].k != 3)
    kinds.push_back(cases[i]);
  reg_write(EJ_REG_IRQ_ENABLE, IrqAbortDone);
  for (int pattern = 0; pattern < 2; pattern++) begin
    u_mem.set_waits(32'hE5AB + pattern, 30 * pattern, 8 * pattern);
    foreach (kinds[i]) if (pattern == 0 || kinds[i].k == 2)
      esp_abort_landings(kinds[i], pattern, (pattern == 0) ? 6 : 3);
    report_phases(pattern, wanted);
  end
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone);
endtask

// parity: an injection, and flips placed by ownership so that each lands
// before the first read of its word in the phase under test

localparam int EspFlipFirstVisit = 0;
localparam int EspFlipSolve = 1;
localparam int EspFlipSecondVisit = 2;

bit esp_flip_armed = 1'b0;
int esp_flip_when = 0;
int esp_flip_bank = 0;
int esp_flip_word = 0;
int esp_flip_bit = 0;
longint unsigned esp_flip_at = 0;

initial begin
  forever begin
    wait (esp_flip_armed);
    @(negedge clk);
    while (esp_flip_armed) begin
      bit hit = 1'b0;
      case (esp_flip_when)
        EspFlipFirstVisit: hit = u_dut.own[EJ_OWN_ESP] && esp_visits == 1;
        EspFlipSolve: hit = u_dut.own[EJ_OWN_JAC] && esp_in_solve;
        default: hit = u_dut.own[EJ_OWN_ESP] && esp_visits == 2;
      endcase
      if (hit) begin
        store_flip(esp_flip_bank, esp_flip_word, esp_flip_bit);
        esp_flip_at = cycle;
        esp_flip_armed = 1'b0;
      end else @(negedge clk);
    end
  end
end

task automatic esp_flip_case(input job_t job, input int when, input bit field_v, input int row,
                             input int col, input int phase, input string what);
  job_t jobs[$];
  rec_t bare;
  store_elem_t elem = store_elem(row, col);
  int unsigned taken;
  longint unsigned rise_before = store_irq_rise_at;
  longint unsigned start = cycle;
  job.tag = store_tag++;
  job.snap_addr = 0;
  esp_flip_when = when;
  esp_flip_bank = elem.bank;
  esp_flip_word = elem.word;
  esp_flip_bit = store_random_bit(field_v);
  esp_flip_armed = 1'b1;
  place_job(job, 1'b0);
  if (rec_code(job.expect_rec) != CodeOk || int'(job.expect_rec[5]) != job.k)
    fail($sformatf("%s: the model gives code %0d and K %0d, K %0d wanted", what,
                   rec_code(job.expect_rec), job.expect_rec[5], job.k));
  bare_record(bare, job.tag, EJ_CODE_STORE_ERROR);
  sb.expect_record(bare, what);
  doorbell(1'b0);
  collect(1, 4_000_000, taken);
  if (esp_flip_armed) begin
    fail($sformatf("%s: the flip never landed", what));
    esp_flip_armed = 1'b0;
  end
  store_check_latency(what, rise_before, start);
  store_expect_error(store_fault_value(field_v, elem.bank, elem.word, phase), 1);
  store_check_regs(what, 1'b1);
  store_clear(1'b1);

  // the next job rewrites the word
  jobs.push_back(job);
  jobs[0].tag = store_tag++;
  jobs[0].snap_addr = 0;
  run_jobs(jobs, 1'b0, 4_000_000);
  store_check_regs({what, ", next job"}, 1'b0);
endtask

task automatic test_esprit_store();
  job_t job;
  job_t jobs[$];
  rec_t rec;
  int unsigned taken;
  int taken_model;
  int fault;
  int count;
  desc_t desc;
  snaps_t snaps;
  watchdog_limit = 64'd100_000_000;
  store_env("cfg_default.hex");
  load_cases("esprit_every_m.hex");
  foreach (cases[i]) if (cases[i].m == 12 && cases[i].k == 3) job = cases[i];
  enable(1);

  // STORE_INJECT taken by an ESPRIT job, the record and registers from the model
  for (int bits = 1; bits < 4; bits++) begin
    store_set_inject(32'(bits));
    job.tag = store_tag++;
    job.snap_addr = 0;
    place_job(job, 1'b0);
    desc  = job.desc;
    snaps = job_snaps(job);
    ej_dpi_job_inject(cfg, desc, snaps, 0, job.index, 0, 0, bits, rec, taken_model, fault, count);
    sb.expect_record(rec, $sformatf("ESPRIT job with inject %0d", bits));
    doorbell(1'b0);
    collect(1, 4_000_000, taken);
    store_expect_error(32'(fault), count);
    store_check_regs($sformatf("ESPRIT job with inject %0d", bits), fault != 0);
    reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, taken_model ? 0 : bits, "STORE_INJECT after the job");
    store_clear(1'b1);
  end

  // flips in the subspace reads, the pencil reads and the second solve
  esp_flip_case(job, EspFlipFirstVisit, 1'b1, 0, 0, EJ_MS_PHASE_ESP_SUB, "V flip, subspace reads");
  esp_flip_case(job, EspFlipFirstVisit, 1'b1, 11, 9, EJ_MS_PHASE_ESP_SUB,
                "V flip in the second half, subspace reads");
  esp_flip_case(job, EspFlipFirstVisit, 1'b0, 5, 2, EJ_MS_PHASE_ESP_SUB, "A flip, subspace reads");
  esp_flip_case(job, EspFlipSecondVisit, 1'b1, 5, 5, EJ_MS_PHASE_ESP_PEN, "V flip, pencil reads");
  esp_flip_case(job, EspFlipSecondVisit, 1'b0, 3, 1, EJ_MS_PHASE_ESP_PEN, "A flip, pencil reads");
  esp_flip_case(job, EspFlipSolve, 1'b0, 0, 0, EJ_MS_PHASE_APASS, "A flip, second solve");
  esp_flip_case(job, EspFlipSolve, 1'b1, 4, 1, EJ_MS_PHASE_VPASS, "V flip, second solve");

  // 2K above M: the rows and columns past M belong to the second solve
  load_cases("esprit_edges.hex");
  begin
    int shapes[4][3] = '{'{4, 3, 5}, '{5, 4, 7}, '{6, 4, 7}, '{7, 4, 7}};
    foreach (shapes[s]) begin
      job = esp_find(EspTagWideK + 16 * s + 1);
      esp_flip_case(job, EspFlipSolve, 1'b0, shapes[s][2], shapes[s][2] - 1, EJ_MS_PHASE_APASS,
                    $sformatf("A flip at row %0d, M %0d K %0d", shapes[s][2], shapes[s][0],
                              shapes[s][1]));
      esp_flip_case(job, EspFlipSolve, 1'b1, shapes[s][2] - 1, shapes[s][2], EJ_MS_PHASE_VPASS,
                    $sformatf("V flip at column %0d, M %0d K %0d", shapes[s][2], shapes[s][0],
                              shapes[s][1]));
      esp_flip_case(job, EspFlipSecondVisit, 1'b1, shapes[s][2], shapes[s][2] - 2,
                    EJ_MS_PHASE_ESP_PEN, $sformatf("V flip at row %0d in the pencil reads, M %0d K %0d",
                                                   shapes[s][2], shapes[s][0], shapes[s][1]));
    end
  end
endtask

// reset while ej_esp or the second solve holds a job, with an access in the
// first cycle after it

task automatic esp_reset_at(input string what, input int when, input int delay, input job_t first_job,
                            input job_t second_job, input int pattern);
  two_d_probe_t probes[$];
  logic [31:0] value;
  logic err;
  longint unsigned start;
  longint unsigned took;
  string parts[$];

  enable(0);
  wait_idle(4_000_000);
  restart_env();
  u_mem.set_waits(32'hE5C0 + pattern, 30 * pattern, 8 * pattern);
  enable(1);
  place_job(first_job, 1'b0);
  place_job(second_job, 1'b0);
  doorbell(1'b0);

  start = cycle;
  forever begin
    @(negedge clk);
    if (cycle - start > 500_000) begin
      fail($sformatf("%s: the reset event never came", what));
      break;
    end
    if (when == EspFlipFirstVisit && u_dut.own[EJ_OWN_ESP] && esp_visits == 1) break;
    if (when == EspFlipSolve && u_dut.own[EJ_OWN_JAC] && esp_in_solve) break;
    if (when == EspFlipSecondVisit && u_dut.own[EJ_OWN_ESP] && esp_visits == 2) break;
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
  apb(1'b0, EJ_REG_STATUS, '0, 4'h0, 3'b000, value, err);
  took = cycle - start;
  if (err || value != 0)
    fail($sformatf("%s: STATUS after reset reads %h, PSLVERR %b", what, value, err));
  start = cycle;
  apb(1'b0, EJ_REG_ID, '0, 4'h0, 3'b000, value, err);
  if (cycle - start != took)
    fail($sformatf(
         "%s: first access after reset took %0d cycles, the next %0d", what, took, cycle - start));
  if (err || value != IdValue) fail($sformatf("%s: ID after reset reads %h", what, value));
  reg_check(EJ_REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, {what, ": IRQ_STATUS after reset"});
  reg_check(EJ_REG_STORE_FAULT, 32'hFFFF_FFFF, 0, {what, ": STORE_FAULT after reset"});
  reg_check(EJ_REG_NRM_CONS, 32'hFFFF_FFFF, 0, {what, ": NRM_CONS after reset"});

  // the same jobs against the model
  restart_env();
  u_mem.set_waits(32'hE5C8 + pattern, 20 * pattern, 4 * pattern);
  enable(1);
  first_job.tag += 32'h100;
  second_job.tag += 32'h100;
  first_job.snap_addr = 0;
  second_job.snap_addr = 0;
  esp_add(probes, first_job, CodeOk, 0, StTwoD, -1, {what, ", first job"});
  esp_add(probes, second_job, CodeOk, 0, StTwoD, -1, {what, ", second job"});
  esp_run(probes, 1'b0, {what, ", after the reset"});
endtask

task automatic test_esprit_reset();
  job_t first_job;
  job_t second_job;
  watchdog_limit = 64'd60_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("esprit_every_m.hex");
  foreach (cases[i]) begin
    if (cases[i].m == 16 && cases[i].l == 32 && cases[i].k == 2) first_job = cases[i];
    if (cases[i].m == 9 && cases[i].k == 3) second_job = cases[i];
  end
  first_job.tag = 32'h3E0C_0000;
  second_job.tag = 32'h3E0C_0001;
  for (int pattern = 0; pattern < 2; pattern++) begin
    esp_reset_at($sformatf("reset in esp before the solve, pattern %0d", pattern),
                 EspFlipFirstVisit, 20 + 40 * pattern, first_job, second_job, pattern);
    esp_reset_at($sformatf("reset in the second solve, pattern %0d", pattern), EspFlipSolve,
                 100 + 200 * pattern, first_job, second_job, pattern);
    esp_reset_at($sformatf("reset in esp after the solve, pattern %0d", pattern),
                 EspFlipSecondVisit, 30 + 150 * pattern, first_job, second_job, pattern);
  end
endtask
