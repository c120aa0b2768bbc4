// release 1.0 descriptors against the records of the release 1.0 model

localparam int CompatWords = 1 << 14;
localparam int CompatJobWords = 57;
logic [31:0] compat_words[CompatWords];

function automatic byte unsigned compat_byte(input int unsigned at, input int unsigned index);
  return compat_words[at+index/4][8*(index%4)+:8];
endfunction

// the descriptor is placed as it stands, so its snapshot goes to its own ADDR
task automatic compat_submit(inout job_t job, input logic [31:0] bus, input rec_t expected,
                             input bit urgent, inout int unsigned model_diffs);
  longint unsigned slot = slot_addr(urgent ? RingUrg : RingNrm, urgent ? urg_prod : nrm_prod);
  longint unsigned beat = 16 * longint'(bus[15:8]);
  logic [1:0] resp = bus[2] ? EJ_AXI_RESP_DECERR : EJ_AXI_RESP_SLVERR;
  string name = $sformatf("tag %h", job.tag);

  for (int i = 0; i < 4 * job.l && i < 128; i++)
    u_mem.write_byte(job.snap_addr + 64'(i), job.snap[i]);
  if (job.desc_err) u_mem.add_error(slot + beat, slot + beat + 16, resp, 1, 0);
  if (job.snap_err) u_mem.add_error(job.snap_addr + beat, job.snap_addr + beat + 16, resp, 1, 0);

  // place_job moves a snapshot at address 0 elsewhere, but the raw
  // descriptor still points the engine at the copy written above
  place_job(job, urgent);
  if (sb.diff({name, ", current model against release 1.0"}, expected, job.expect_rec) != 0) begin
    fail($sformatf("%s: the current model differs from release 1.0", name));
    model_diffs++;
  end
  sb.expect_record(expected, name);
  doorbell(urgent);
endtask

task automatic test_compat(input string file);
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
    int unsigned count;
    int unsigned taken;
    longint unsigned start;
    bit urgent;

    if (at + 258 > CompatWords) begin
      fail($sformatf("%s ends inside group %0d", file, g));
      break;
    end
    foreach (image[i]) image[i] = int'(compat_words[at+i]);
    count  = compat_words[at+256];
    urgent = compat_words[at+257][0];
    at += 258;
    if (count == 0 || count > 60 || at + count * CompatJobWords > CompatWords) begin
      fail($sformatf("%s: group %0d has %0d jobs", file, g, count));
      break;
    end

    // jobs of one group
    for (int n = 0; n < count; n++) begin
      job_t job;
      rec_t rec;
      job = '{default: 0};
      for (int i = 0; i < 32; i++) job.desc[i] = compat_byte(at + 1, i);
      for (int i = 0; i < 128; i++) job.snap[i] = compat_byte(at + 9, i);
      for (int i = 0; i < 64; i++) rec[i] = compat_byte(at + 41, i);
      for (int i = 0; i < 8; i++) job.snap_addr |= longint'(job.desc[i]) << (8 * i);
      job.tag = {job.desc[11], job.desc[10], job.desc[9], job.desc[8]};
      job.l = int'(job.desc[12]);
      job.m = int'(job.desc[13]);
      job.k = int'(job.desc[14]);
      job.calset = int'(job.desc[15]);
      job.raw_desc = 1'b1;
      job.desc_err = compat_words[at][0];
      job.snap_err = compat_words[at][1];
      bus.push_back(compat_words[at]);
      jobs.push_back(job);
      expected.push_back(rec);
      at += CompatJobWords;
    end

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
          compat_submit(jobs[n], bus[n], expected[n], urgent, model_diffs);
        end
      end
      begin
        collect(count, 64'd40_000 * count, taken);
      end
    join
    jobs_run += taken;
    $display("compat group %0d: %0d jobs on the %s ring in %0d cycles, %0d records differ", g,
             count, urgent ? "urgent" : "normal", cycle - start, sb.mismatches - mismatches_before);
  end

  $display("compat: %0d jobs in %0d groups, %0d records of the current model differ", jobs_run,
           groups, model_diffs);
endtask
