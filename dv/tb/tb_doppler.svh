// doppler-neighbour snapshots, included in tb_tests

localparam longint unsigned AddrSpan = 64'h100_0000_0000;
localparam longint unsigned HugeBase = 64'h80_0000_0000;
localparam int StrideTop = 32'h7FFF_FFF0;
localparam int StrideBottom = 32'h8000_0000;

// snapshot n of a job, n = 0 being job.snap

function automatic byte unsigned snap_byte(job_t job, int n, int i);
  return (n == 0) ? job.snap[i] : job.extra[n-1][i];
endfunction

function automatic void set_snap_byte(ref job_t job, input int n, input int i,
                                      input byte unsigned value);
  if (n == 0) job.snap[i] = value;
  else job.extra[n-1][i] = value;
endfunction

function automatic void fill_snaps(ref job_t job, input int n, input int re, input int im);
  for (int ch = 0; ch < 32; ch++) set_cell_channel(job, n, ch, re, im);
endfunction

function automatic void random_snap(ref job_t job, input int n, input int shift);
  for (int ch = 0; ch < 32; ch++)
  set_cell_channel(job, n, ch, int'($signed(16'(tb_rand()))) >>> shift, int'($signed(16'(tb_rand())
                   )) >>> shift);
endfunction

// Snapshots that overlap in memory must agree on the bytes they share, so
// each later snapshot takes them from the earlier ones.
function automatic void overlay_snaps(ref job_t job, input int bytes = 128);
  byte unsigned image[longint];
  for (int n = 0; n <= job.nx && n < 8; n++) begin
    for (int i = 0; i < bytes; i++) begin
      longint offset = longint'(n) * longint'(job.stride) + longint'(i);
      if (image.exists(offset)) set_snap_byte(job, n, i, image[offset]);
      else image[offset] = snap_byte(job, n, i);
    end
  end
endfunction

// descriptor fields as the engine reads them

function automatic longint desc_addr(job_t job);
  longint unsigned value = 0;
  for (int i = 0; i < 8; i++) value |= longint'(job.desc[i]) << (8 * i);
  return longint'(value);
endfunction

function automatic int desc_nx(job_t job);
  return int'(job.desc[22]);
endfunction

function automatic longint desc_stride(job_t job);
  logic [31:0] value;
  for (int i = 0; i < 4; i++) value[8*i+:8] = job.desc[24+i];
  return longint'($signed(value));
endfunction

function automatic longint snap_at(job_t job, int n);
  return desc_addr(job) + longint'(n) * desc_stride(job);
endfunction

// placement

// room for 32 channels of every snapshot, after the last placement
function automatic longint unsigned alloc_snaps(int nx, int stride);
  longint span = longint'(nx) * longint'(stride);
  longint low = (span < 0) ? span : 0;
  longint high = ((span > 0) ? span : 0) + 128;
  longint start = longint'(snap_next) + 16 * longint'(tb_rand() % 4);
  snap_next = longint'(start + (high - low + 15) / 16 * 16 + 16);
  return longint'(start - low);
endfunction

// as alloc_snaps, with snapshot n split by a 4 KB boundary after the given beats
function automatic longint unsigned alloc_split(int nx, int stride, int n, int beats);
  longint span = longint'(nx) * longint'(stride);
  longint low = (span < 0) ? span : 0;
  longint high = ((span > 0) ? span : 0) + 128;
  longint shift = longint'(n) * longint'(stride) + 16 * longint'(beats);
  longint page = (longint'(snap_next) - low + shift + 4095) / 4096 * 4096;
  longint first = page - shift;
  snap_next = longint'(first + high + 16);
  return longint'(first);
endfunction

// A job of nx + 1 snapshots. Snapshot 0 is the case's, the odd ones come from
// other cases and the even ones are random at a random scale.
function automatic job_t doppler_job(int m, int l, int nx, int stride, int skip = 0);
  job_t job = find_case(m, skip % 3);
  job.l = l;
  job.k = int'(tb_rand() % (traffic_min(4, m - 1) + 1));
  job.nx = nx;
  job.stride = stride;
  for (int n = 1; n < 8; n++) begin
    int unsigned pick = tb_rand() % cases.size();
    if (n % 2 == 1) job.extra[n-1] = cases[pick].snap;
    else random_snap(job, n, int'(tb_rand() % 12));
  end
  job.snap_addr = alloc_snaps(nx, stride);
  overlay_snaps(job);
  return job;
endfunction

// bursts and checks

// the snapshot bursts of a placed job, in the order they must be issued
function automatic void snap_bursts(input job_t job, ref longint unsigned addrs[$],
                                    ref int unsigned lens[$]);
  int channels = int'(job.desc[12]) + ((job.desc[23] != 0) ? cfg[CfgYArm] - 1 : 0);
  int beats = (4 * channels + 15) / 16;
  for (int n = 0; n <= desc_nx(job); n++) begin
    longint unsigned first = longint'(snap_at(job, n)) & (AddrSpan - 1);
    int room = 256 - int'(first[11:4]);
    if (beats > room) begin
      addrs.push_back(first);
      lens.push_back(room - 1);
      addrs.push_back(first + 16 * room);
      lens.push_back(beats - room - 1);
    end else begin
      addrs.push_back(first);
      lens.push_back(beats - 1);
    end
  end
endfunction

// Every read since index from that is not a descriptor read must be the next
// snapshot burst of a job that reads its snapshots, so a malformed job that
// reads anything fails here too.
function automatic void check_snap_reads(ref probe_t probes[$], input int unsigned from,
                                         input string what);
  longint unsigned want_addr[$];
  int unsigned want_len[$];
  int unsigned next = 0;
  foreach (probes[i]) begin
    int code = rec_code(probes[i].job.expect_rec);
    if (code != CodeMalformed && code != CodeDescError)
      snap_bursts(probes[i].job, want_addr, want_len);
  end
  for (int unsigned n = from; n < u_mem.ar_count(); n++) begin
    longint unsigned addr = u_mem.ar_addr(n);
    if (is_desc_addr(addr)) continue;
    if (next >= want_addr.size()) begin
      fail($sformatf(
           "%s: read at %h len %0d after the last snapshot burst", what, addr, u_mem.ar_len(n)));
      return;
    end
    if (addr != want_addr[next] || u_mem.ar_len(n) != want_len[next]) begin
      fail($sformatf(
           "%s: snapshot burst %0d at %h len %0d, expected %h len %0d",
           what,
           next,
           addr,
           u_mem.ar_len(
               n
           ),
           want_addr[next],
           want_len[next]
           ));
      return;
    end
    next++;
  end
  if (next != want_addr.size())
    fail($sformatf("%s: %0d of %0d snapshot bursts read", what, next, want_addr.size()));
endfunction

// places a batch behind one doorbell, checks the model's code against the
// expected one (-1 for any), the records and the snapshot bursts
task automatic run_batch(ref probe_t probes[$], input string what);
  int unsigned from = u_mem.ar_count();
  int unsigned taken;
  foreach (probes[i]) begin
    place_job(probes[i].job, 1'b0);
    sb.expect_record(probes[i].job.expect_rec, probes[i].what);
    if (probes[i].code >= 0 && rec_code(probes[i].job.expect_rec) != probes[i].code)
      fail($sformatf(
           "model gives code %0d for %s, the specification %0d",
           rec_code(
               probes[i].job.expect_rec
           ),
           probes[i].what,
           probes[i].code
           ));
  end
  doorbell(1'b0);
  collect(probes.size(), 64'd100_000 * probes.size(), taken);
  check_snap_reads(probes, from, what);
endtask

function automatic string doppler_name(job_t job);
  return $sformatf("N %0d M %0d L %0d STRIDE %0d ADDR %h", job.nx + 1, job.m, job.l, job.stride,
                   job.snap_addr);
endfunction

function automatic void add_job(ref probe_t probes[$], input job_t job, input int code,
                                input string what = "");
  add_probe(probes, job, code, (what == "") ? doppler_name(job) : {what, ", ", doppler_name(job)});
endfunction

// the model's record of the first snapshot alone
function automatic rec_t first_alone(job_t job);
  desc_t  desc;
  snaps_t snaps;
  rec_t   rec;
  job.nx = 0;
  job.stride = 0;
  pack_desc(job);
  desc  = job.desc;
  snaps = job_snaps(job);
  ej_dpi_job(cfg, desc, snaps, 0, 0, 0, 0, rec);
  return rec;
endfunction

// N = 1 to 8

task automatic test_doppler_basic();
  probe_t probes[$];
  int shapes[14][2] = '{
      '{4, 4},
      '{5, 32},
      '{6, 11},
      '{7, 7},
      '{8, 30},
      '{9, 17},
      '{10, 13},
      '{11, 32},
      '{12, 12},
      '{13, 27},
      '{14, 20},
      '{15, 15},
      '{16, 32},
      '{16, 16}
  };

  start_env("cfg_cal.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);
  for (int nx = 0; nx < 8; nx++) begin
    for (int s = 0; s < 3; s++) begin
      job_t job;
      int   m = shapes[(3*nx+s)%14][0];
      int   l = shapes[(3*nx+s)%14][1];
      int   stride;
      case (s)
        0: stride = (nx == 0) ? 0 : 16 * ((4 * l + 15) / 16);
        1: stride = 32'h400;
        default: stride = (nx == 0) ? -32'h1230 : 32'h1230;
      endcase
      job = doppler_job(m, l, nx, stride, s);
      job.tag = 32'h1800_0000 + 16 * nx + s;
      add_job(probes, job, CodeOk);
    end
  end
  run_batch(probes, "N 1 to 8");

  // a job of N > 1 whose record is that of its first snapshot alone would
  // mean that the model never saw the others
  foreach (probes[i]) begin
    if (probes[i].job.nx != 0 && traffic_same(first_alone(probes[i].job), probes[i].job.expect_rec))
      fail($sformatf("%s: the model gives the record of snapshot 0 alone", probes[i].what));
  end

  // the same jobs under bus waits
  u_mem.set_waits(tb_rand(), 40, 12);
  run_batch(probes, "N 1 to 8 under waits");
endtask

// strides

task automatic test_doppler_stride();
  probe_t probes[$];
  job_t job;
  job_t single;
  int unsigned first;

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);

  // one snapshot, whatever the unused stride
  single = doppler_job(8, 32, 0, 0);
  single.tag = 32'h1900_0000;
  add_job(probes, single, CodeOk);
  job = single;
  job.stride = -16;
  job.snap_addr = alloc_snaps(0, 0);
  add_job(probes, job, CodeOk);
  job.stride = StrideTop;
  job.snap_addr = alloc_snaps(0, 0);
  add_job(probes, job, CodeOk);

  // negative, and overlapping in memory
  job = doppler_job(8, 32, 7, -128);
  job.tag = 32'h1900_0010;
  add_job(probes, job, CodeOk);
  job = doppler_job(12, 30, 3, -4096);
  job.tag = 32'h1900_0011;
  add_job(probes, job, CodeOk);
  job = doppler_job(6, 9, 7, -16);
  job.tag = 32'h1900_0012;
  add_job(probes, job, CodeOk);
  job = doppler_job(13, 31, 5, -32'h12340);
  job.tag = 32'h1900_0013;
  add_job(probes, job, CodeOk);
  job = doppler_job(16, 32, 7, 16);
  job.tag = 32'h1900_0014;
  add_job(probes, job, CodeOk);
  job = doppler_job(5, 24, 2, 32);
  job.tag = 32'h1900_0015;
  add_job(probes, job, CodeOk);

  // snapshot n split after 1 + n beats, forwards and backwards
  job = doppler_job(16, 32, 7, 4080);
  job.snap_addr = alloc_split(7, 4080, 0, 1);
  job.tag = 32'h1900_0020;
  add_job(probes, job, CodeOk, "every split");
  job = doppler_job(9, 32, 7, -4112);
  job.snap_addr = alloc_split(7, -4112, 0, 1);
  job.tag = 32'h1900_0021;
  add_job(probes, job, CodeOk, "every split");

  // one snapshot split in the middle of the job, and the last one
  job = doppler_job(7, 9, 4, 32'h1010);
  job.snap_addr = alloc_split(4, 32'h1010, 2, 1);
  job.tag = 32'h1900_0022;
  add_job(probes, job, CodeOk, "snapshot 2 split");
  job = doppler_job(11, 32, 1, 32'h1000);
  job.snap_addr = alloc_split(1, 32'h1000, 1, 7);
  job.tag = 32'h1900_0023;
  add_job(probes, job, CodeOk, "both split");
  job = doppler_job(14, 20, 6, -32'h1000);
  job.snap_addr = alloc_split(6, -32'h1000, 6, 4);
  job.tag = 32'h1900_0024;
  add_job(probes, job, CodeOk, "every split");

  // the stride limits, far apart in the address space
  job = doppler_job(7, 20, 7, StrideTop);
  job.snap_addr = HugeBase + 64'h1000;
  job.tag = 32'h1900_0030;
  add_job(probes, job, CodeOk);
  job = doppler_job(10, 32, 7, StrideBottom);
  job.snap_addr = HugeBase + 64'h2000;
  job.tag = 32'h1900_0031;
  add_job(probes, job, CodeOk);
  job = doppler_job(4, 8, 1, StrideBottom);
  job.snap_addr = 64'h8000_3000;
  job.tag = 32'h1900_0032;
  add_job(probes, job, CodeOk);

  first = sb.history.size();
  run_batch(probes, "strides");
  for (int i = 1; i < 3; i++)
    if (first + 2 < sb.history.size() && sb.diff(
            $sformatf("one snapshot, stride %0d", i), sb.history[first], sb.history[first+i]
        ) != 0)
      fail("a job of one snapshot gave another record with a non-zero stride");

  u_mem.set_waits(tb_rand(), 50, 16);
  run_batch(probes, "strides under waits");
endtask

// corners at N = 8

task automatic doppler_corner(inout job_t job, input int flags, input int absent,
                              input string what);
  string name = {what, ", ", doppler_name(job)};
  corner_job(job, CodeOk, flags, name);
  if ((rec_flags(job.expect_rec) & absent) != 0)
    fail($sformatf("%s: model gives flags %0h", name, rec_flags(job.expect_rec)));
endtask

task automatic test_doppler_corners();
  job_t base;
  job_t job;
  int   loads [3] = '{0, 1, 4};
  int   square[4] = '{16, 5, 4, 11};

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);
  base   = doppler_job(16, 32, 7, 128);
  base.k = 0;

  // full-scale inputs on every snapshot
  foreach (loads[i]) begin
    reconfigure(16, loads[i]);
    job = base;
    job.tag = 32'h1A00_0010 + i;
    for (int n = 0; n < 8; n++) fill_snaps(job, n, -32768, -32768);
    doppler_corner(job, 0, 0, $sformatf("every input at -32768, LOAD %0d", loads[i]));
    job.tag = 32'h1A00_0020 + i;
    for (int n = 0; n < 8; n++) fill_snaps(job, n, 32767, 32767);
    doppler_corner(job, 0, 0, $sformatf("every input at 32767, LOAD %0d", loads[i]));
    job.tag = 32'h1A00_0030 + i;
    for (int n = 0; n < 8; n++) fill_snaps(job, n, (n % 2 == 0) ? -32768 : 32767, 32767);
    doppler_corner(job, 0, 0, $sformatf("-32768 and 32767 in turn, LOAD %0d", loads[i]));
  end
  reconfigure(16, 0);

  // M = L with eight snapshots
  foreach (square[i]) begin
    job = doppler_job(square[i], square[i], 7, 16 * ((4 * square[i] + 15) / 16));
    job.tag = 32'h1A00_0040 + i;
    if (i % 2 == 0) job.k = 0;
    doppler_corner(job, 0, FlagZeroSignal, "M = L");
  end

  // zero signal only when every snapshot is zero
  job = base;
  job.tag = 32'h1A00_0050;
  for (int n = 0; n < 8; n++) fill_snaps(job, n, 0, 0);
  doppler_corner(job, FlagZeroSignal, 0, "every snapshot zero");
  job.tag = 32'h1A00_0051;
  random_snap(job, 7, 0);
  doppler_corner(job, 0, FlagZeroSignal, "every snapshot zero but the last");
  job = base;
  job.tag = 32'h1A00_0052;
  fill_snaps(job, 0, 0, 0);
  doppler_corner(job, 0, FlagZeroSignal, "snapshot 0 zero");
  reconfigure(16, 4);
  job.tag = 32'h1A00_0053;
  for (int n = 0; n < 8; n++) fill_snaps(job, n, 0, 0);
  doppler_corner(job, FlagZeroSignal, 0, "every snapshot zero, LOAD 4");
  reconfigure(16, 0);

  // the shift set by the last snapshot alone
  job = base;
  job.tag = 32'h1A00_0060;
  for (int n = 0; n < 7; n++) random_snap(job, n, 14);
  random_snap(job, 7, 0);
  doppler_corner(job, 0, FlagZeroSignal, "small snapshots, the last at full scale");

  // the largest K with eight snapshots
  job = doppler_job(16, 29, 7, 128);
  job.tag = 32'h1A00_0070;
  job.k = 4;
  doppler_corner(job, 0, 0, "K = 4");
endtask

// snapshot read errors

task automatic test_doppler_errors();
  probe_t probes[$];
  job_t job;
  logic [1:0] resps[2] = '{EJ_AXI_RESP_SLVERR, EJ_AXI_RESP_DECERR};

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);

  // a clean job after each error job, so that a buffer left busy shows
  foreach (resps[r]) begin
    string name = (r == 0) ? "SLVERR" : "DECERR";
    for (int c = 0; c < 6; c++) begin
      longint unsigned at;
      string what;
      case (c)
        0: begin
          job  = doppler_job(16, 32, 7, 128);
          at   = snap_addr_of(job, 0);
          what = "first beat of the first snapshot";
        end
        1: begin
          job  = doppler_job(16, 32, 7, 128);
          at   = snap_addr_of(job, 7) + 16 * 7;
          what = "last beat of the last snapshot";
        end
        2: begin
          job  = doppler_job(12, 32, 7, -128);
          at   = snap_addr_of(job, 0);
          what = "first beat of the first snapshot, negative stride";
        end
        3: begin
          job  = doppler_job(12, 32, 7, -128);
          at   = snap_addr_of(job, 7) + 16 * 7;
          what = "last beat of the last snapshot, negative stride";
        end
        4: begin
          job = doppler_job(16, 32, 7, 4096);
          job.snap_addr = alloc_split(7, 4096, 7, 3);
          at = snap_addr_of(job, 7) + 16 * 7;
          what = "last beat of the last snapshot, split";
        end
        default: begin
          job  = doppler_job(9, 20, 5, 96);
          at   = snap_addr_of(job, 3) + 16 * 2;
          what = "beat 2 of snapshot 3";
        end
      endcase
      u_mem.add_error(at, at + 16, resps[r], 1, 0, 1);
      job.snap_err = 1'b1;
      job.tag = 32'h1B00_0000 + 256 * r + 2 * c;
      add_job(probes, job, CodeSnapError, {name, " on the ", what});
      job = doppler_job(5 + 2 * c, 32, 7, -144);
      job.tag = 32'h1B00_0001 + 256 * r + 2 * c;
      add_job(probes, job, CodeOk, "after an error");
    end
  end
  run_batch(probes, "snapshot errors");
endtask

// abort in the fetch of each snapshot

task automatic doppler_abort(input int pattern, input job_t long_job, input job_t next_job,
                             input job_t split_job);
  job_t jobs[$];
  int prep_delays[3] = '{0, 200, 450};
  int cov_delays[3] = '{0, 1300, 2700};
  int next_snaps[3] = '{0, 4, 7};
  string wanted[$] = '{"snapshot read", "prep", "cov"};

  reg_write(EJ_REG_IRQ_ENABLE, IrqAbortDone);
  for (int n = 0; n < 8; n++) begin
    jobs.delete();
    long_job.tag = 32'h1C00_0000 + n;
    jobs.push_back(long_job);
    land_abort($sformatf("snapshot %0d", n), jobs, EvRead, longint'(snap_addr_of(long_job, n)), 0,
               pattern);
  end

  // the second burst of the last snapshot
  jobs.delete();
  split_job.tag = 32'h1C00_0010;
  jobs.push_back(split_job);
  land_abort("snapshot 7 split", jobs, EvRead, (longint'(snap_addr_of(split_job, 7
             )) + 4095) / 4096 * 4096, 0, pattern);

  // while the next job fetches its snapshots
  foreach (next_snaps[i]) begin
    jobs.delete();
    long_job.tag = 32'h1C00_0020 + 2 * i;
    jobs.push_back(long_job);
    next_job.tag = 32'h1C00_0021 + 2 * i;
    jobs.push_back(next_job);
    land_abort($sformatf("next job, snapshot %0d", next_snaps[i]), jobs, EvRead,
               longint'(snap_addr_of(next_job, next_snaps[i])), 0, pattern);
  end

  // prep and cov over their eight snapshots
  foreach (prep_delays[i]) begin
    jobs.delete();
    long_job.tag = 32'h1C00_0030 + i;
    jobs.push_back(long_job);
    land_abort($sformatf("eight snapshots, prep +%0d", prep_delays[i]), jobs, EvOwn, EJ_OWN_PREP,
               prep_delays[i], pattern);
  end
  foreach (cov_delays[i]) begin
    jobs.delete();
    long_job.tag = 32'h1C00_0040 + i;
    jobs.push_back(long_job);
    land_abort($sformatf("eight snapshots, cov +%0d", cov_delays[i]), jobs, EvOwn, EJ_OWN_COV,
               cov_delays[i], pattern);
  end

  report_phases(pattern, wanted);
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone);
endtask

task automatic test_doppler_abort();
  job_t long_job;
  job_t next_job;
  job_t split_job;

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");

  // K given, so that the scan runs
  long_job = doppler_job(16, 32, 7, 128);
  long_job.k = 2;
  long_job.start = -32640;
  long_job.step = 255;
  long_job.count = 256;
  next_job = doppler_job(12, 28, 7, -112);
  next_job.k = 1;
  split_job = doppler_job(16, 32, 7, 4096);
  split_job.snap_addr = alloc_split(7, 4096, 7, 5);
  for (int pattern = 0; pattern < 3; pattern++) begin
    u_mem.set_waits(32'h91 + pattern, 25 * pattern, 8 * pattern);
    doppler_abort(pattern, long_job, next_job, split_job);
  end
endtask

// malformed descriptors on both sides of each new limit

function automatic job_t limit_job(job_t base, longint unsigned addr, int nx, int stride);
  job_t job = base;
  job.nx = nx;
  job.stride = stride;
  job.snap_addr = (addr == 0) ? alloc_snaps(nx, stride) : addr;
  overlay_snaps(job, 4 * job.l);
  return job;
endfunction

// a descriptor whose bytes the job fields cannot give
function automatic job_t raw_job(job_t base, int offset, byte unsigned value);
  job_t job = base;
  job.snap_addr = alloc_snaps(0, 0);
  pack_desc(job);
  job.desc[offset] = value;
  job.raw_desc = 1'b1;
  return job;
endfunction

task automatic test_doppler_malformed();
  probe_t probes[$];
  job_t base;
  job_t job;
  longint unsigned top = AddrSpan;
  longint unsigned low = 64'h3_8000_0000;
  int reserved[5] = '{23, 28, 29, 30, 31};

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);

  // every snapshot the same, so that jobs that read the same bytes agree on them
  base = find_case(4, 0);
  base.l = 8;
  base.k = 1;
  base.nx = 0;
  base.stride = 0;
  for (int n = 1; n < 8; n++) base.extra[n-1] = base.snap;

  // NX
  add_job(probes, limit_job(base, 0, 7, 32'h40), CodeOk, "NX 7");
  add_job(probes, raw_job(base, 22, 8), CodeMalformed, "NX 8");
  add_job(probes, raw_job(base, 22, 255), CodeMalformed, "NX 255");

  // stride bits 3:0
  add_job(probes, limit_job(base, 0, 1, 32'h40), CodeOk, "STRIDE bits 3:0 zero");
  add_job(probes, limit_job(base, 0, 1, 32'h48), CodeMalformed, "STRIDE bit 3");
  add_job(probes, limit_job(base, 0, 0, 8), CodeMalformed, "STRIDE bit 3, NX 0");
  add_job(probes, limit_job(base, 0, 0, -1), CodeMalformed, "STRIDE -1, NX 0");
  add_job(probes, limit_job(base, 0, 0, -16), CodeOk, "STRIDE -16, NX 0");
  add_job(probes, limit_job(base, 0, 1, 16), CodeOk, "STRIDE 16, overlapping snapshots");

  // zero stride
  add_job(probes, limit_job(base, 0, 0, 0), CodeOk, "STRIDE 0, NX 0");
  add_job(probes, limit_job(base, 0, 1, 0), CodeMalformed, "STRIDE 0, NX 1");
  add_job(probes, limit_job(base, 0, 7, 0), CodeMalformed, "STRIDE 0, NX 7");

  // reserved bytes
  foreach (reserved[i])
    add_job(probes, raw_job(base, reserved[i], 8'h01 << (i % 8)), CodeMalformed, $sformatf(
            "reserved byte %0d", reserved[i]));

  // the well-formed side of the address limits
  add_job(probes, limit_job(base, 64'h80, 2, -32'h40), CodeOk, "first byte at 0");
  add_job(probes, limit_job(base, low, 7, StrideBottom), CodeOk, "first byte at 0");
  add_job(probes, limit_job(base, top - 32 - 3 * 64'h1000, 3, 32'h1000), CodeOk,
          "last byte at 2^40 - 1");
  add_job(probes, limit_job(base, top - 32 - 7 * longint'(StrideTop), 7, StrideTop), CodeOk,
          "last byte at 2^40 - 1");
  add_job(probes, limit_job(base, top - 32, 3, -32'h1000), CodeOk,
          "last byte of the first snapshot at 2^40 - 1");
  add_job(probes, limit_job(base, top - 32, 0, 0), CodeOk, "last byte at 2^40 - 1, N 1");
  foreach (probes[i]) probes[i].job.tag = 32'h1D00_0000 + i;
  run_batch(probes, "descriptor limits");

  // The malformed side goes in a batch of its own, because the testbench
  // still writes the snapshots that lie in memory, over those of the jobs
  // above.
  probes.delete();
  add_job(probes, limit_job(base, 64'h70, 2, -32'h40), CodeMalformed, "first byte at -16");
  add_job(probes, limit_job(base, low - 16, 7, StrideBottom), CodeMalformed, "first byte at -16");
  add_job(probes, limit_job(base, top - 16 - 3 * 64'h1000, 3, 32'h1000), CodeMalformed,
          "last byte at 2^40 + 15");
  add_job(probes, limit_job(base, top - 16 - 7 * longint'(StrideTop), 7, StrideTop), CodeMalformed,
          "last byte at 2^40 + 15");
  add_job(probes, limit_job(base, top - 32, 1, 32'h1000), CodeMalformed,
          "snapshot 1 past 2^40 - 1, at 4,064 if wrapped");
  add_job(probes, limit_job(base, top - 16, 3, -32'h1000), CodeMalformed,
          "last byte of the first snapshot at 2^40 + 15");
  add_job(probes, limit_job(base, top - 16, 0, 0), CodeMalformed, "last byte at 2^40 + 15, N 1");
  foreach (probes[i]) probes[i].job.tag = 32'h1D00_0040 + i;
  run_batch(probes, "descriptor limits, malformed addresses");

  // the first snapshot at address 0, which only a raw descriptor can give,
  // and a snapshot of one beat that ends at 2^40 - 1
  probes.delete();
  job = limit_job(base, 0, 1, 32'h40);
  pack_desc(job);
  put_bytes(job.desc, 0, 8, 0);
  job.raw_desc = 1'b1;
  for (int n = 0; n < 2; n++)
    for (int i = 0; i < 4 * job.l; i++) u_mem.write_byte(64'h40 * n + i, snap_byte(job, n, i));
  add_job(probes, job, CodeOk, "first byte at 0, positive stride");
  base.l = 4;
  add_job(probes, limit_job(base, top - 16, 0, 0), CodeOk, "L 4, last byte at 2^40 - 1");
  add_job(probes, limit_job(base, top - 16, 1, -32'h20), CodeOk,
          "L 4, last byte at 2^40 - 1, negative stride");
  foreach (probes[i]) probes[i].job.tag = 32'h1D00_0100 + i;
  run_batch(probes, "descriptor limits, second set");
endtask

// full scale at small and square geometries

function automatic void fill_extreme(ref job_t job, input int n, input int pattern);
  for (int ch = 0; ch < 32; ch++) begin
    bit even = ((ch + n) % 2) == 0;
    case (pattern)
      0: set_cell_channel(job, n, ch, 32767, 32767);
      1: set_cell_channel(job, n, ch, -32768, -32768);
      2: set_cell_channel(job, n, ch, even ? 32767 : -32768, even ? -32768 : 32767);
      default: set_cell_channel(job, n, ch, (n % 2 == 0) ? 32767 : -32768, -32768);
    endcase
  end
endfunction

task automatic test_doppler_full_scale();
  probe_t probes[$];
  job_t job;
  int shapes[5][2] = '{'{16, 16}, '{4, 5}, '{4, 4}, '{5, 5}, '{16, 17}};
  int loads[3] = '{0, 1, 4};
  string names[4] = '{"32767", "-32768", "alternating sign", "32767 and -32768 by snapshot"};

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);

  foreach (loads[i]) begin
    reconfigure(16, loads[i]);
    probes.delete();
    foreach (shapes[s]) begin
      for (int pattern = 0; pattern < 4; pattern++) begin
        int m = shapes[s][0];
        int l = shapes[s][1];
        job = doppler_job(m, l, 7, (pattern % 2 == 0) ? 16 * ((4 * l + 15) / 16) : -128, s);
        job.calset = 0;
        job.k = (pattern % 2 == 0) ? 0 : traffic_min(2, m - 1);
        for (int n = 0; n < 8; n++) fill_extreme(job, n, pattern);
        overlay_snaps(job);
        job.tag = 32'h1E00_0000 + 256 * i + 16 * s + pattern;
        add_job(probes, job, CodeOk, $sformatf("%s, LOAD %0d", names[pattern], loads[i]));
      end
    end
    run_batch(probes, $sformatf("full scale, LOAD %0d", loads[i]));
  end

  // the largest gains of the calibration table on full-scale inputs
  reconfigure(16, 1);
  enable(0);
  wait_idle(2_000_000);
  for (int ch = 0; ch < 32; ch++) begin
    set_cal(2, ch, 32'h7FFF_7FFF);
    set_cal(3, ch, 32'h8000_8000);
  end
  enable(1);
  probes.delete();
  for (int set = 2; set < 4; set++) begin
    foreach (shapes[s]) begin
      for (int pattern = 0; pattern < 4; pattern += 3) begin
        job = doppler_job(shapes[s][0], shapes[s][1], 7, 16 * ((4 * shapes[s][1] + 15) / 16), s);
        job.calset = set;
        job.k = 0;
        for (int n = 0; n < 8; n++) fill_extreme(job, n, (set == 2) ? pattern : 1 + pattern / 3);
        overlay_snaps(job);
        job.tag = 32'h1E00_1000 + 256 * set + 16 * s + pattern;
        add_job(probes, job, CodeOk, $sformatf("CALSET %0d at full gain, LOAD 1", set));
      end
    end
  end
  run_batch(probes, "full gain");

  // observation counts of the model order from 2 to 464
  reconfigure(16, 0);
  probes.delete();
  for (int nx = 0; nx < 8; nx++) begin
    job = doppler_job(16, 16, nx, (nx == 0) ? 0 : 64, nx);
    job.k = 0;
    job.tag = 32'h1E00_2000 + nx;
    add_job(probes, job, CodeOk, $sformatf("M = L = 16, automatic K, %0d snapshots", nx + 1));
  end
  job = doppler_job(4, 5, 7, -64);
  job.k = 0;
  job.tag = 32'h1E00_2010;
  add_job(probes, job, CodeOk, "automatic K, 32 observations");
  job = doppler_job(4, 32, 7, 128);
  job.k = 0;
  job.tag = 32'h1E00_2011;
  add_job(probes, job, CodeOk, "automatic K, 464 observations");
  job = doppler_job(5, 32, 7, -4096);
  job.k = 0;
  job.tag = 32'h1E00_2012;
  add_job(probes, job, CodeOk, "automatic K, 448 observations");
  run_batch(probes, "observation counts");
endtask

// 4 KB and 4 GB boundaries crossed by snapshots in both directions

function automatic job_t page_job(int m, int l, int nx, int stride, longint unsigned addr, int tag);
  job_t job = doppler_job(m, l, nx, stride, tag % 3);
  job.snap_addr = addr;
  job.tag = 32'h1F00_0000 + tag;
  return job;
endfunction

task automatic test_doppler_pages();
  probe_t probes[$];
  job_t jobs[$];
  longint unsigned page = 64'h2_0000_0000;

  start_env("cfg_cal.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);

  // down and up across 4 GB, with overlapping snapshots
  jobs.push_back(page_job(16, 32, 7, -64, 64'h1_0000_0020, 0));
  jobs.push_back(page_job(9, 29, 7, 80, 64'h3_FFFF_FF40, 1));
  jobs.push_back(page_job(10, 32, 2, StrideBottom, 64'h2_8000_0000 - 48, 2));
  jobs.push_back(page_job(12, 32, 7, -32'h1_0010, 64'h3_0000_0020, 3));

  // ends and starts exactly on a boundary
  jobs.push_back(page_job(16, 32, 7, -4096, page + 64'h1_0000 - 128, 4));
  jobs.push_back(page_job(16, 32, 7, 4096, page + 64'h2_0000, 5));
  jobs.push_back(page_job(8, 28, 7, -32'h2000, page + 64'h5_0000 - 112, 6));

  // a partial last beat alone past the boundary, and splits that move
  jobs.push_back(page_job(13, 29, 7, -4096, page + 64'h6_0000 - 112, 7));
  jobs.push_back(page_job(13, 29, 7, 4096, page + 64'h7_0000 - 112, 8));
  jobs.push_back(page_job(11, 32, 7, -4080, page + 64'h9_0000 - 112, 9));
  jobs.push_back(page_job(11, 32, 7, 4080, page + 64'hA_0000 - 16, 10));
  jobs.push_back(page_job(4, 5, 7, -4080, page + 64'hC_0000 - 16, 11));
  jobs.push_back(page_job(4, 5, 7, 4080, page + 64'hD_0000 - 16, 12));

  // the top of the address space, splits moving down
  jobs.push_back(page_job(16, 32, 7, -4080, AddrSpan - 128, 13));
  jobs.push_back(page_job(6, 30, 7, -32'h10_0010, AddrSpan - 64'h8_0000 - 128, 14));

  foreach (jobs[i]) add_job(probes, jobs[i], CodeOk);
  run_batch(probes, "page boundaries");
  u_mem.set_waits(tb_rand(), 60, 20);
  run_batch(probes, "page boundaries under waits");
endtask

// eight snapshots with waits on every channel and a result ring that holds one record

task automatic test_doppler_waits();
  probe_t probes[$];
  job_t job;
  rec_t first[$];
  int unsigned base;
  int shapes[8][3] = '{
      '{4, 32, 128},
      '{16, 32, -128},
      '{5, 32, 4096},
      '{4, 8, -32},
      '{12, 30, 4080},
      '{7, 32, -4112},
      '{4, 32, 16},
      '{16, 20, 32'h400}
  };

  start_env("cfg_cal.hex", 16, 64, 2);
  load_cases("every_m.hex");
  enable(1);
  foreach (shapes[s]) begin
    for (int x = 0; x < 2; x++) begin
      job = doppler_job(shapes[s][0], shapes[s][1], 7 - 3 * x, shapes[s][2], s + x);
      if (s % 3 == 2) job.snap_addr = alloc_split(job.nx, job.stride, job.nx, 1 + s % 7);
      job.tag = 32'h2000_0000 + 2 * s + x;
      add_job(probes, job, CodeOk);
    end
  end

  u_mem.set_waits(tb_rand(), 85, 60);
  base = sb.history.size();
  run_batch(probes, "eight snapshots, 85 % stalls, one result slot");
  for (int i = base; i < sb.history.size(); i++) first.push_back(sb.history[i]);

  u_mem.set_waits(tb_rand(), 95, 8);
  base = sb.history.size();
  run_batch(probes, "eight snapshots, 95 % stalls, one result slot");
  for (int i = 0; i < first.size() && base + i < sb.history.size(); i++)
    if (sb.diff(
            $sformatf("record %0d under two wait patterns", i), first[i], sb.history[base+i]
        ) != 0)
      fail("a record differs between wait patterns");
endtask

// ring choice between jobs of different snapshot counts

task automatic doppler_ring_order(input int limit, input int pattern);
  job_t urgent[$];
  job_t normal[$];
  job_t order[$];
  int urgent_nx[6] = '{7, 0, 3, 7, 1, 5};
  int normal_nx[4] = '{0, 7, 2, 6};
  int streak = 0;
  int u = 0;
  int n = 0;
  int unsigned taken;
  int unsigned from;
  probe_t probes[$];

  enable(0);
  wait_idle(2_000_000);
  reg_write(EJ_REG_STARVE_LIMIT, limit);
  u_mem.set_waits(tb_rand(), 20 * pattern, 10 * pattern);
  foreach (urgent_nx[i]) begin
    job_t job = doppler_job(4 + 2 * i, 32 - i, urgent_nx[i], (i % 2 == 0) ? -144 : 4096, i);
    job.tag = 32'h2100_0000 + 256 * limit + 16 * pattern + i;
    place_job(job, 1'b1);
    urgent.push_back(job);
  end
  foreach (normal_nx[i]) begin
    job_t job = doppler_job(5 + 3 * i, 31 - i, normal_nx[i], (i % 2 == 0) ? 128 : -4080, i);
    job.tag = 32'h2100_0008 + 256 * limit + 16 * pattern + i;
    place_job(job, 1'b0);
    normal.push_back(job);
  end

  // both rings hold descriptors from the first choice on
  while (u < urgent.size() || n < normal.size()) begin
    bit waiting = n < normal.size();
    if (u < urgent.size() && !(limit != 0 && waiting && streak >= limit)) begin
      order.push_back(urgent[u++]);
      streak = waiting ? streak + 1 : 0;
    end else begin
      order.push_back(normal[n++]);
      streak = 0;
    end
  end
  foreach (order[i]) begin
    sb.expect_record(order[i].expect_rec, $sformatf(
                     "STARVE_LIMIT %0d, choice %0d, %s NX %0d, tag %h",
                     limit,
                     i,
                     order[i].urgent ? "urgent" : "normal",
                     order[i].nx,
                     order[i].tag
                     ));
    add_job(probes, order[i], CodeOk);
  end
  from = u_mem.ar_count();
  doorbell(1'b1);
  doorbell(1'b0);
  enable(1);
  collect(order.size(), 4_000_000, taken);
  check_snap_reads(probes, from, $sformatf("ring order, STARVE_LIMIT %0d", limit));
endtask

task automatic test_doppler_rings();
  int limits[4] = '{0, 1, 2, 3};
  start_env("cfg_cal.hex", 16, 16, 64);
  load_cases("every_m.hex");
  foreach (limits[i]) doppler_ring_order(limits[i], i % 3);
endtask

// reset in the middle of a multi-snapshot fetch and of its compute

localparam int ResetAtRead = 0;
localparam int ResetAtOwn = 1;
localparam int ResetAtSwitch = 2;

task automatic doppler_reset_at(input string what, input int kind, input longint unsigned arg,
                                input int delay, input job_t first_job, input job_t second_job,
                                input int pattern);
  job_t jobs[$];
  probe_t probes[$];
  logic [31:0] value;
  logic err;
  longint unsigned start;
  longint unsigned took;
  string parts[$];
  int switches = 0;

  enable(0);
  wait_idle(4_000_000);
  restart_env();
  u_mem.set_waits(32'hA5 + pattern, 30 * pattern, 8 * pattern);
  enable(1);
  place_job(first_job, 1'b0);
  place_job(second_job, 1'b0);
  doorbell(1'b0);

  // the event, seen at a falling edge
  start = cycle;
  forever begin
    @(negedge clk);
    if (cycle - start > 2_000_000) begin
      fail($sformatf("%s: the reset event never came", what));
      break;
    end
    if (kind == ResetAtRead && arvalid && araddr == arg[EJ_ADDR_W-1:0]) break;
    if (kind == ResetAtOwn && u_dut.own[arg]) break;
    if (kind == ResetAtSwitch && u_dut.u_cov.cov_snap_next_o) begin
      switches++;
      if (switches == int'(arg)) break;
    end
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
  apb(1'b0, EJ_REG_STATUS, '0, 4'h0, 3'b000, value, err);
  if (cycle - start != took)
    fail($sformatf(
         "%s: first access after reset took %0d cycles, the next %0d", what, took, cycle - start));
  reg_check(EJ_REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, {what, ": IRQ_STATUS after reset"});
  reg_check(EJ_REG_URG_CONS, 32'hFFFF_FFFF, 0, {what, ": URG_CONS after reset"});
  reg_check(EJ_REG_NRM_CONS, 32'hFFFF_FFFF, 0, {what, ": NRM_CONS after reset"});

  // the same jobs and a single snapshot against the model
  restart_env();
  u_mem.set_waits(32'h5A + pattern, 20 * pattern, 4 * pattern);
  enable(1);
  first_job.tag  = first_job.tag + 32'h100;
  second_job.tag = second_job.tag + 32'h100;
  add_job(probes, first_job, CodeOk, what);
  add_job(probes, second_job, CodeOk, what);
  jobs.push_back(find_case(8, pattern % 3));
  jobs[0].tag = first_job.tag + 32'h1000;
  jobs[0].snap_addr = 0;
  add_job(probes, jobs[0], CodeOk, {what, ", one snapshot"});
  run_batch(probes, {what, ", after the reset"});
endtask

task automatic test_doppler_reset();
  job_t first_job;
  job_t second_job;
  int reads[3] = '{0, 3, 7};

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  first_job = doppler_job(16, 32, 7, 128);
  first_job.k = 2;
  first_job.tag = 32'h2200_0000;
  second_job = doppler_job(12, 28, 7, -4096);
  second_job.snap_addr = alloc_split(7, -4096, 3, 2);
  second_job.k = 1;
  second_job.tag = 32'h2200_0001;

  // every event at zero wait, the fetch and the snapshot changes under waits too
  for (int pattern = 0; pattern < 2; pattern++) begin
    foreach (reads[i]) begin
      string what = $sformatf("reset at the read of snapshot %0d, pattern %0d", reads[i], pattern);
      if (pattern == 1 && reads[i] != 3) continue;
      doppler_reset_at(what, ResetAtRead, longint'(snap_addr_of(first_job, reads[i])), 1, first_job,
                       second_job, pattern);
    end
    doppler_reset_at($sformatf("reset at the split read of the next job, pattern %0d", pattern),
                     ResetAtRead, (longint'(snap_addr_of(second_job, 3)) + 4095) / 4096 * 4096, 0,
                     first_job, second_job, pattern);
    if (pattern == 0)
      doppler_reset_at("reset in prep, pattern 0", ResetAtOwn, EJ_OWN_PREP, 120, first_job,
                       second_job, pattern);
    doppler_reset_at($sformatf("reset at the third snapshot switch, pattern %0d", pattern),
                     ResetAtSwitch, 3, 0, first_job, second_job, pattern);
    doppler_reset_at($sformatf("reset in cov, pattern %0d", pattern), ResetAtOwn, EJ_OWN_COV, 1700,
                     first_job, second_job, pattern);
    if (pattern == 0)
      doppler_reset_at("reset in jac, pattern 0", ResetAtOwn, EJ_OWN_JAC, 10, first_job, second_job,
                       pattern);
  end
endtask
