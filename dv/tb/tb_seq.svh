// jobs back to back whose results must not depend on the jobs before them,
// included in tb_top

function automatic job_t sequence_job(int m, int l);
  job_t job;
  traffic_draw(job);
  job.m = m;
  job.l = l;
  job.k = int'(tb_rand() % (traffic_min(4, m - 1) + 1));
  return job;
endfunction

task automatic test_sequence();
  cfg_t image;
  job_t jobs[$];
  int unsigned count = 24;

  void'($value$plusargs("jobs=%d", count));
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  image = cfg;
  image[CfgThresh] = 16;
  image[CfgLoad] = 0;
  for (int m = 0; m < 32; m++) image[CfgMap+m] = m;
  for (int i = 0; i < 128; i++) image[CfgCal+i] = CalUnity;
  apply_cfg(image);
  enable(1);

  // M one larger than the job before, so that some pivots of the first step
  // lie in rows that the job before has already rotated
  for (int m = 4; m <= 16; m++) jobs.push_back(sequence_job(m, 32));

  // M 16 leaves every pivot slot set, then a job with even M, and after it a
  // context one larger, malformed or not, whose first step has a pair in rows
  // that the job before has rotated but in a slot that it never used
  for (int m = 4; m <= 12; m += 4) begin
    jobs.push_back(sequence_job(16, 16));
    jobs.push_back(sequence_job(m, 30));
    jobs.push_back(sequence_job(m + 1, m));
    jobs.push_back(sequence_job(16, 16));
    jobs.push_back(sequence_job(m, 30));
    jobs.push_back(sequence_job(m + 1, 32));
  end

  // then the mix of the random test
  for (int n = 0; n < int'(count); n++) begin
    job_t job;
    traffic_draw(job);
    jobs.push_back(job);
  end
  run_jobs(jobs, 1'b0, 40_000_000);
endtask
