// descriptors of an earlier release against the records of that release's model

localparam int CompatWords = 1 << 16;
logic [31:0] compat_words[CompatWords];

function automatic byte unsigned compat_byte(input int unsigned at, input int unsigned index);
  return compat_words[at+index/4][8*(index%4)+:8];
endfunction

// a job holds NX + 1 snapshots in the case file, or one when NX is above 7
function automatic int compat_snapshots(input desc_t desc);
  return (desc[22] <= 7) ? int'(desc[22]) + 1 : 1;
endfunction

// The descriptor is placed as it stands, so every snapshot goes to its own
// ADDR + n x STRIDE, in order, which is the order in which the case file
// settles overlapping snapshots. job.nx stays 0 so that place_job writes
// snapshot 0 alone, which it moves elsewhere when ADDR is 0.
task automatic compat_submit(inout job_t job, input int snapshots, input logic [31:0] bus,
                             input rec_t expected, input bit urgent, input string version,
                             inout int unsigned model_diffs);
  longint unsigned slot = slot_addr(urgent ? RingUrg : RingNrm, urgent ? urg_prod : nrm_prod);
  longint unsigned beat = 16 * longint'(bus[15:8]);
  longint unsigned error_addr = longint'(snap_addr_of(job, int'(bus[18:16]))) + beat;
  logic [1:0] resp = bus[2] ? EJ_AXI_RESP_DECERR : EJ_AXI_RESP_SLVERR;
  int length = (snap_len(job) < 128) ? snap_len(job) : 128;
  string name = $sformatf("tag %h", job.tag);
  string label;

  for (int n = 0; n < snapshots; n++) begin
    longint addr = snap_addr_of(job, n);
    if (addr >= 0 && addr + length <= 64'h100_0000_0000)
      for (int i = 0; i < length; i++)
      u_mem.write_byte(addr + 64'(i), (n == 0) ? job.snap[i] : job.extra[n-1][i]);
  end
  if (job.desc_err) u_mem.add_error(slot + beat, slot + beat + 16, resp, 1, 0);
  if (job.snap_err) u_mem.add_error(error_addr, error_addr + 16, resp, 1, 0);

  place_job(job, urgent);
  label = {name, ", current model against release ", version};
  if (sb.diff(label, expected, job.expect_rec) != 0) begin
    fail($sformatf("%s: the current model differs from release %s", name, version));
    model_diffs++;
  end
  sb.expect_record(expected, name);
  doorbell(urgent);
endtask

task automatic test_compat(input string file, input string version);
  string path;
  int unsigned at = 0;
  int unsigned groups;
  int unsigned jobs_run = 0;
  int unsigned model_diffs = 0;
  int unsigned mismatches_before;

  if (!$value$plusargs("cases=%s", path)) path = "dv/tests/cases";
  foreach (compat_words[i]) compat_words[i] = '0;
  $readmemh({path, "/", file}, compat_words);
  groups = compat_words[at++];
  if (groups == 0) fail($sformatf("no groups in %s", file));

  for (int g = 0; g < groups; g++) begin
    cfg_t image;
    job_t jobs[$];
    rec_t expected[$];
    logic [31:0] bus[$];
    int snapshots[$];
    int unsigned count;
    int unsigned taken;
    longint unsigned start;
    bit urgent;
    bit broken = 1'b0;

    if (at + 258 > CompatWords) begin
      fail($sformatf("%s ends inside group %0d", file, g));
      break;
    end
    foreach (image[i]) image[i] = int'(compat_words[at+i]);
    count  = compat_words[at+256];
    urgent = compat_words[at+257][0];
    at += 258;
    if (count == 0 || count > 60) begin
      fail($sformatf("%s: group %0d has %0d jobs", file, g, count));
      break;
    end

    // jobs of one group
    for (int n = 0; n < count; n++) begin
      job_t job;
      rec_t rec;
      int   held;
      job = '{default: 0};
      if (at + 9 <= CompatWords) for (int i = 0; i < 32; i++) job.desc[i] = compat_byte(at + 1, i);
      held = compat_snapshots(job.desc);
      if (at + 25 + 32 * held > CompatWords) begin
        fail($sformatf("%s ends inside job %0d of group %0d", file, n, g));
        broken = 1'b1;
        break;
      end
      for (int i = 0; i < 128; i++) job.snap[i] = compat_byte(at + 9, i);
      for (int s = 1; s < held; s++)
      for (int i = 0; i < 128; i++) job.extra[s-1][i] = compat_byte(at + 9 + 32 * s, i);
      for (int i = 0; i < 64; i++) rec[i] = compat_byte(at + 9 + 32 * held, i);
      for (int i = 0; i < 8; i++) job.snap_addr |= longint'(job.desc[i]) << (8 * i);
      job.tag = {job.desc[11], job.desc[10], job.desc[9], job.desc[8]};
      job.l = int'(job.desc[12]);
      job.m = int'(job.desc[13]);
      job.k = int'(job.desc[14]);
      job.calset = int'(job.desc[15]);
      job.my = int'(job.desc[23]);
      job.stride = int'({job.desc[27], job.desc[26], job.desc[25], job.desc[24]});
      job.raw_desc = 1'b1;
      job.desc_err = compat_words[at][0];
      job.snap_err = compat_words[at][1];
      bus.push_back(compat_words[at]);
      snapshots.push_back(held);
      jobs.push_back(job);
      expected.push_back(rec);
      at += 25 + 32 * held;
    end
    if (broken) break;

    // odd groups under bus waits
    start_env("cfg_default.hex", 64, 64, 64);
    u_mem.clear_errors();
    u_mem.set_waits(tb_rand(), (g % 2 != 0) ? 30 : 0, (g % 2 != 0) ? 8 : 0);
    apply_cfg(image);
    enable(1);
    mismatches_before = sb.mismatches;
    start = cycle;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          compat_submit(jobs[n], snapshots[n], bus[n], expected[n], urgent, version, model_diffs);
        end
      end
      begin
        collect(count, 64'd60_000 * count, taken);
      end
    join
    jobs_run += taken;
    $display("compat group %0d: %0d jobs on the %s ring in %0d cycles, %0d records differ", g,
             count, urgent ? "urgent" : "normal", cycle - start, sb.mismatches - mismatches_before);
  end

  $display("compat: %0d jobs in %0d groups, %0d records of the current model differ from release %s",
           jobs_run, groups, model_diffs, version);
endtask
