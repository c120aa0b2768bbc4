// register rules under reset and abort, and job corner cases, included in tb_top

localparam real Pi = 3.141592653589793;

// port events, as the cycle count seen at the sampling edge
longint unsigned edge_rst_rise = 0;
longint unsigned edge_apb_done = 0;
longint unsigned edge_map_write = 0;
longint unsigned edge_ar_rise = 0;
longint unsigned edge_abort_write = 0;
longint unsigned edge_done_clear = 0;
longint unsigned edge_abort_event = 0;
longint unsigned edge_aw_rise = 0;
longint unsigned edge_b_done = 0;
longint unsigned edge_cons_write = 0;
int unsigned ready_in_reset = 0;
bit rst_seen = 1'b0;
bit ar_seen = 1'b0;
bit aw_seen = 1'b0;
bit abort_event_seen = 1'b0;

always @(posedge clk) begin
  if (rst_n && !rst_seen) edge_rst_rise = cycle;

  // the engine leaves reset on the second edge after rst_n rises
  if (psel && pready && (!rst_n || cycle <= edge_rst_rise + 1)) ready_in_reset++;

  if (psel && penable && pready) begin
    edge_apb_done = cycle;
    if (pwrite && paddr >= EJ_REG_CHMAP && paddr < EJ_REG_CHMAP + 12'h080) edge_map_write = cycle;
    if (pwrite && paddr == EJ_REG_CTRL && pwdata[EJ_CTRL_ABORT]) edge_abort_write = cycle;
    if (pwrite && paddr == EJ_REG_IRQ_STATUS && pwdata[EJ_IRQ_ABORT_DONE]) edge_done_clear = cycle;
  end
  if (arvalid && !ar_seen) edge_ar_rise = cycle;
  if (awvalid && !aw_seen) edge_aw_rise = cycle;
  if (bvalid && bready) edge_b_done = cycle;
  if (psel && penable && pready && pwrite && paddr == EJ_REG_RES_CONS) edge_cons_write = cycle;
  if (rst_n && u_dut.u_reg.jobq_abort_done_i && !abort_event_seen) edge_abort_event = cycle;

  rst_seen = rst_n;
  ar_seen = arvalid;
  aw_seen = awvalid;
  abort_event_seen = rst_n && u_dut.u_reg.jobq_abort_done_i;
end

// access held over a reset

bit held_finished = 1'b0;
logic [31:0] held_value;
logic held_err;

// Starts an access while rst_n is low and releases rst_n after hold more
// edges. The engine leaves reset on the second edge after rst_n rises, so the
// access must complete at the third.
task automatic access_over_reset(input logic write, input logic [EJ_APB_ADDR_W-1:0] addr,
                                 input logic [31:0] data, input int hold, input string what);
  longint unsigned start = cycle;
  start_held(write, addr, data);
  repeat (hold) @(posedge clk);
  if (rst_n) fail($sformatf("%s: reset released before the access was held", what));

  // released between edges, so that the first edge to see it is never in doubt
  #(HalfPeriod / 2);
  rst_n = 1'b1;
  reset_shadow();
  finish_held(start, what);
endtask

// Releases rst_n and starts the access after the first edge that sees it, so
// that its setup phase is the last cycle of reset.
task automatic access_at_reset_end(input logic write, input logic [EJ_APB_ADDR_W-1:0] addr,
                                   input logic [31:0] data, input string what);
  longint unsigned start;
  #(HalfPeriod / 2);
  rst_n = 1'b1;
  reset_shadow();
  @(posedge clk);
  start = cycle;
  start_held(write, addr, data);
  finish_held(start, what);
endtask

task automatic start_held(input logic write, input logic [EJ_APB_ADDR_W-1:0] addr,
                          input logic [31:0] data);
  held_finished = 1'b0;
  fork
    begin
      apb(write, addr, data, 4'hF, 3'b000, held_value, held_err);
      held_finished = 1'b1;
    end
  join_none
endtask

task automatic finish_held(input longint unsigned start, input string what);
  while (!held_finished && cycle - start < 1000) @(posedge clk);
  @(negedge clk);
  if (!held_finished) begin
    fail($sformatf("%s: access not completed 1000 cycles after reset", what));
    return;
  end
  if (held_err) fail($sformatf("%s: PSLVERR", what));
  if (edge_apb_done != edge_rst_rise + 2)
    fail($sformatf(
         "%s: completed on edge %0d after rst_n rose, expected 3",
         what,
         edge_apb_done - edge_rst_rise + 1
         ));
  if (ready_in_reset != 0) fail($sformatf("%s: PREADY high in reset", what));
  $display("%s: held %0d cycles, completed on edge %0d after rst_n rose", what,
           edge_apb_done - start, edge_apb_done - edge_rst_rise + 1);
endtask

task automatic enter_reset();
  #(HalfPeriod / 3);
  rst_n = 1'b0;
  @(posedge clk);
endtask

task automatic test_apb_in_reset();
  job_t jobs[$];

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("smoke_m4.hex");
  ready_in_reset = 0;

  // a write held over a reset in traffic
  reset_in_traffic(2);
  access_over_reset(1'b1, EJ_REG_IRQ_ENABLE, IrqDone | IrqAbortDone, 4, "IRQ_ENABLE write");
  reg_check(EJ_REG_IRQ_ENABLE, 32'hFFFF_FFFF, IrqDone | IrqAbortDone,
            "IRQ_ENABLE written over reset");
  reg_check(EJ_REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after reset");
  if (u_mem.rd_pending() != 0 || u_mem.wr_pending() != 0) fail("bursts left in memory after reset");

  // a calibration read held over a reset in traffic
  restart_env();
  set_cal(1, 3, 32'h0400_3000);
  reset_in_traffic(3);
  access_over_reset(1'b0, EJ_REG_CAL + 12'(128 * 1 + 4 * 3), 32'h0, 3, "CAL read in traffic");
  if (held_value != CalUnity)
    fail($sformatf("CAL read over reset in traffic returned %h, expected %h", held_value, CalUnity
         ));
  if (u_mem.rd_pending() != 0 || u_mem.wr_pending() != 0) fail("bursts left in memory after reset");

  // a read and a configuration write held over a reset from idle
  #(HalfPeriod / 2);
  rst_n = 1'b0;
  repeat (2) @(posedge clk);
  access_over_reset(1'b0, EJ_REG_ID, 32'h0, 6, "ID read");
  if (held_value != IdValue) fail($sformatf("ID read over reset returned %h", held_value));
  enter_reset();
  access_over_reset(1'b1, EJ_REG_JOB_CFG, 32'h0212, 3, "JOB_CFG write");
  reg_check(EJ_REG_JOB_CFG, 32'hFFFF_FFFF, 32'h0212, "JOB_CFG written over reset");

  // calibration and map entries written before the reset read as their reset
  // values, and writes held over a reset take effect
  set_cal(2, 5, 32'h1234_C000);
  set_map(7, 3);
  enter_reset();
  access_over_reset(1'b0, EJ_REG_CAL + 12'(128 * 2 + 4 * 5), 32'h0, 5, "CAL read");
  if (held_value != CalUnity)
    fail($sformatf("CAL read over reset returned %h, expected %h", held_value, CalUnity));
  enter_reset();
  access_over_reset(1'b0, EJ_REG_CHMAP + 12'(4 * 7), 32'h0, 2, "CHMAP read");
  if (held_value != 7) fail($sformatf("CHMAP read over reset returned %h, expected 7", held_value));
  enter_reset();
  access_over_reset(1'b1, EJ_REG_CAL + 12'(128 * 1 + 4 * 9), 32'h0123_3F00, 4, "CAL write");
  cfg[CfgCal+32*1+9] = 32'h0123_3F00;
  reg_check(EJ_REG_CAL + 12'(128 * 1 + 4 * 9), 32'hFFFF_FFFF, 32'h0123_3F00,
            "CAL written over reset");
  enter_reset();
  access_over_reset(1'b1, EJ_REG_CHMAP + 12'(4 * 2), 32'h5, 3, "CHMAP write");
  cfg[CfgMap+2] = 5;
  reg_check(EJ_REG_CHMAP + 12'(4 * 2), 32'hFFFF_FFFF, 32'h5, "CHMAP written over reset");

  // a calibration read whose setup phase is the last cycle of reset
  set_cal(3, 31, 32'hFFFF_8001);
  enter_reset();
  @(posedge clk);
  access_at_reset_end(1'b0, EJ_REG_CAL + 12'(128 * 3 + 4 * 31), 32'h0, "CAL read at reset end");
  if (held_value != CalUnity)
    fail($sformatf("CAL read at reset end returned %h, expected %h", held_value, CalUnity));

  // the engine runs jobs afterwards
  u_mem.set_waits(0, 0, 0);
  restart_env();
  enable(1);
  jobs = cases[0:3];
  run_jobs(jobs, 1'b0, 2_000_000);
endtask

// abort rules: ENABLE and ABORT written during an abort, a lost record during
// an abort, DONE written as 1, ABORT_DONE cleared as a new abort completes

task automatic poll_abort_done(input longint unsigned max_cycles, output logic [31:0] value);
  longint unsigned start = cycle;
  do
    reg_read(EJ_REG_IRQ_STATUS, value);
  while (!value[EJ_IRQ_ABORT_DONE] && cycle - start < max_cycles);
  if (!value[EJ_IRQ_ABORT_DONE]) fail($sformatf("no ABORT_DONE after %0d cycles", max_cycles));
endtask

task automatic abort_while_aborting();
  job_t jobs[$];
  job_t job;
  logic [31:0] value;
  int unsigned prod_start = nrm_prod;
  int unsigned accepted;
  int unsigned taken;
  int unsigned lost_slot;

  for (int n = 0; n < 6; n++) begin
    job = cases[n%cases.size()];
    job.tag = 32'h1A00_0000 + n;
    place_job(job, 1'b0);
    jobs.push_back(job);
  end
  doorbell(1'b0);
  enable(1);

  // three records fill a ring of four, the fourth job waits before its record
  wait_records(3, 2_000_000);
  idle_cycles(3000);
  reg_write(EJ_REG_CTRL, CtrlEnable | CtrlAbort);
  reg_check(EJ_REG_CTRL, 32'h3, CtrlEnable | CtrlAbort, "CTRL while aborting");
  reg_check(EJ_REG_STATUS, StatusAborting, StatusAborting, "ABORTING with the ring full");
  reg_write(EJ_REG_CTRL, 0);
  reg_check(EJ_REG_CTRL, 32'h3, CtrlEnable | CtrlAbort, "CTRL after ENABLE = 0 while aborting");
  reg_write(EJ_REG_CTRL, CtrlEnable);
  reg_check(EJ_REG_CTRL, 32'h3, CtrlEnable | CtrlAbort, "CTRL after ENABLE = 1 while aborting");
  reg_write(EJ_REG_CTRL, CtrlAbort);
  reg_check(EJ_REG_CTRL, 32'h3, CtrlEnable | CtrlAbort, "CTRL after a second ABORT");
  reg_check(EJ_REG_IRQ_STATUS, IrqAbortDone, 0, "ABORT_DONE with the ring full");

  // the next record write fails while the abort waits for ring space
  reg_read(EJ_REG_RES_PROD, value);
  lost_slot = value[9:0];
  u_mem.add_error(slot_addr(RingRes, lost_slot), slot_addr(RingRes, lost_slot) + RecSlot,
                  EJ_AXI_RESP_SLVERR, 0, 1, 1);
  reg_read(EJ_REG_NRM_CONS, value);
  accepted = (value[9:0] + ring_size[RingNrm] - prod_start) % ring_size[RingNrm];
  $display("abort while aborting: %0d of 6 jobs accepted, record of job 3 lost", accepted);
  if (lost_slot != 3 || accepted < 4) begin
    fail($sformatf(
         "ring full with RES_PROD %0d and %0d jobs accepted, expected 3 and at least 4",
         lost_slot,
         accepted
         ));
    return;
  end
  for (int n = 0; n < 3; n++)
    sb.expect_record(jobs[n].expect_rec, $sformatf("tag %h before the abort", jobs[n].tag));
  for (int n = 4; n < accepted; n++)
    sb.expect_record(jobs[n].expect_rec, $sformatf("tag %h during the abort", jobs[n].tag), 1'b1);
  collect(accepted - 1, 1_000_000, taken);

  // one abort, one lost record, causes shown while disabled
  poll_abort_done(200_000, value);
  if (!value[EJ_IRQ_ERROR]) fail("ERROR not set by a record write error during the abort");
  if (irq) fail("irq high with every cause disabled");
  if (b_error != 1) fail($sformatf("%0d record write errors, expected 1", b_error));
  reg_check(EJ_REG_FAULT, 32'h3FF, lost_slot, "FAULT.INDEX after a write error during the abort");
  reg_check(EJ_REG_CTRL, 32'h3, 0, "CTRL after the abort");
  reg_check(EJ_REG_STATUS, StatusBusy | StatusAborting | StatusStopped, 0,
            "STATUS after the abort, ENABLE clear");
  reg_write(EJ_REG_IRQ_STATUS, IrqAbortDone | IrqError);
  idle_cycles(64);
  reg_check(EJ_REG_IRQ_STATUS, 32'h7, 0, "IRQ_STATUS 64 cycles after clearing");
  reg_check(EJ_REG_STATUS, StatusAborting, 0, "ABORTING 64 cycles after the abort");

  // the jobs left in the ring run normally
  enable(1);
  for (int n = accepted; n < 6; n++)
    sb.expect_record(jobs[n].expect_rec, $sformatf("tag %h after the abort", jobs[n].tag));
  collect(6 - accepted, 1_000_000, taken);
  u_mem.clear_errors();
endtask

task automatic done_write_one();
  job_t job;
  longint unsigned written = b_okay;
  int unsigned taken;

  job = cases[0];
  job.tag = 32'h1A00_0100;
  submit(job, 1'b0);
  wait_records(written + 1, 1_000_000);
  idle_cycles(4);
  reg_check(EJ_REG_IRQ_STATUS, IrqDone, IrqDone, "DONE with one record pending");
  reg_write(EJ_REG_IRQ_STATUS, IrqDone);
  reg_check(EJ_REG_IRQ_STATUS, IrqDone, IrqDone, "DONE after writing 1 to it");
  collect(1, 1_000_000, taken);
  idle_cycles(4);
  reg_check(EJ_REG_IRQ_STATUS, IrqDone, 0, "DONE after the record was consumed");
endtask

// one job aborted in the chain, with an optional ABORT_DONE clear written
// delay cycles after the ABORT write
task automatic abort_with_clear(input int delay, input int tag, output longint unsigned event_at,
                                output longint unsigned clear_at, output bit done_set);
  job_t job;
  logic [31:0] value;
  longint unsigned last_event = edge_abort_event;
  longint unsigned start = cycle;
  int unsigned taken;

  enable(1);
  job = find_case(4, 0);
  job.tag = tag;
  place_job(job, 1'b0);
  sb.expect_record(job.expect_rec, $sformatf("tag %h", job.tag), 1'b1);
  doorbell(1'b0);
  idle_cycles(200);
  reg_write(EJ_REG_CTRL, CtrlEnable | CtrlAbort);
  if (delay >= 0) begin
    idle_cycles(delay);
    reg_write(EJ_REG_IRQ_STATUS, IrqAbortDone);
  end
  while (edge_abort_event == last_event && cycle - start < 100_000) @(posedge clk);
  idle_cycles(4);
  if (edge_abort_event == last_event) fail("abort did not complete");
  event_at = edge_abort_event - edge_abort_write;
  clear_at = (delay >= 0) ? edge_done_clear - edge_abort_write : 0;
  reg_read(EJ_REG_IRQ_STATUS, value);
  done_set = value[EJ_IRQ_ABORT_DONE];
  collect(1, 1_000_000, taken);
endtask

task automatic abort_done_clear_race();
  longint unsigned event_at;
  longint unsigned clear_at;
  longint unsigned latency;
  bit done_set;
  bit met = 1'b0;

  // reference landing, then clears placed around its completion
  abort_with_clear(-1, 32'h1A00_0200, latency, clear_at, done_set);
  if (!done_set) fail("ABORT_DONE not set by the reference abort");
  $display("abort done clear: the abort completes %0d edges after its write", latency);
  if (latency < 2) begin
    fail("abort completes before a clear can follow its write");
    return;
  end
  for (int d = 0; d < 6; d++) begin
    int delay = int'(latency) - 4 + d;
    if (delay < 0) continue;
    abort_with_clear(delay, 32'h1A00_0210 + d, event_at, clear_at, done_set);
    $display("abort done clear: clear at +%0d, abort done at +%0d, ABORT_DONE %0d", clear_at,
             event_at, done_set);
    if (clear_at == event_at) met = 1'b1;
    if (clear_at <= event_at && !done_set)
      fail($sformatf(
           "ABORT_DONE clear %0d edges after the write, abort done at %0d: cause lost",
           clear_at,
           event_at
           ));
    if (clear_at > event_at && done_set)
      fail($sformatf(
           "ABORT_DONE clear %0d edges after the write, abort done at %0d: cause not cleared",
           clear_at,
           event_at
           ));
  end
  if (!met) fail("no ABORT_DONE clear landed in the cycle of the abort completion");
endtask

task automatic test_abort_rules();
  start_env("cfg_default.hex", 16, 64, 4);
  load_cases("every_m.hex");
  reg_write(EJ_REG_IRQ_ENABLE, 0);
  abort_while_aborting();
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone);
  done_write_one();
  abort_done_clear_race();
endtask

// a channel map write followed at once by ENABLE, with a descriptor waiting

task automatic map_then_enable(input job_t job, input int entry, input int value, input int code,
                               input string what);
  longint unsigned map_at;
  longint unsigned start;
  int unsigned taken;

  enable(0);
  wait_idle(1_000_000);

  // the model sees the map as it is after the write
  cfg[CfgMap+entry] = value;
  place_job(job, 1'b0);
  sb.expect_record(job.expect_rec, what);
  if (rec_code(job.expect_rec) != code)
    fail($sformatf(
         "%s: model gives code %0d, the specification %0d", what, rec_code(job.expect_rec), code));
  doorbell(1'b0);
  idle_cycles(40);
  reg_write(EJ_REG_CHMAP + 12'(4 * entry), 32'(value));
  enable(1);
  map_at = edge_map_write;
  start  = cycle;
  while (edge_ar_rise <= map_at && cycle - start < 10_000) @(posedge clk);
  if (edge_ar_rise <= map_at) fail($sformatf("%s: no descriptor read after ENABLE", what));
  else if (edge_ar_rise - map_at > 34)
    fail($sformatf(
         "%s: descriptor read %0d cycles after the map write, at most 34",
         what,
         edge_ar_rise - map_at
         ));
  $display("%s: descriptor read %0d cycles after the map write", what, edge_ar_rise - map_at);
  collect(1, 1_000_000, taken);
endtask

task automatic test_map_then_enable();
  job_t job;

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  job = find_case(6, 0);
  job.l = 8;
  job.k = 2;
  job.calset = 0;
  job.tag = 32'h1B00_0000;
  map_then_enable(job, 7, 8, CodeMalformed, "map[7] = L, written before ENABLE");
  job.tag = 32'h1B00_0001;
  map_then_enable(job, 7, 7, CodeOk, "map[7] = L - 1, written before ENABLE");
  job.tag = 32'h1B00_0002;
  map_then_enable(job, 2, 5, CodeOk, "map[2] = 5, written before ENABLE");
  job.tag = 32'h1B00_0003;
  map_then_enable(job, 0, 31, CodeMalformed, "map[0] = 31, written before ENABLE");
  job.tag = 32'h1B00_0004;
  map_then_enable(job, 0, 0, CodeOk, "map[0] = 0, written before ENABLE");
endtask

// two exactly equal eigenvalues: a real snapshot on the first M / 2 channels
// with M = L gives A with equal even and odd blocks and no coupling between
// them, so every eigenvalue of A appears twice

task automatic equal_job(input int m, input int values[$], input int k, input int tag,
                         input string what);
  job_t job;
  rec_t rec;
  int snap_prep[512];
  int a_in[256];
  int a_out[256];
  int v_out[256];
  int eig[16];
  int idx[16];
  int trace;
  int blk_exp;
  int sweeps;
  int unsigned taken;
  int count;
  longint e0;
  longint e1;
  bit paired = 1'b1;

  job = find_case(m, 0);
  job.l = m;
  job.k = k;
  job.calset = 0;
  job.start = -32640;
  job.step = 255;
  job.count = 256;
  job.tag = tag;
  fill_snap(job, 0, 0);
  foreach (values[c]) set_channel(job, c, values[c], 0);
  place_job(job, 1'b0);
  ej_dpi_job_trace(snap_prep, a_in, a_out, v_out, eig, idx, trace, blk_exp, sweeps);
  for (int i = 0; i < m; i++) begin
    for (int j = 0; j < m; j++) begin
      if (i % 2 != j % 2 && a_in[16*i+j] != 0) paired = 1'b0;
      if (i % 2 == 0 && j % 2 == 0 && a_in[16*i+j] != a_in[16*(i+1)+j+1]) paired = 1'b0;
    end
  end
  if (!paired || trace == 0) fail($sformatf("%s: A of the model has no repeated eigenvalue", what));
  sb.expect_record(job.expect_rec, what);
  doorbell(1'b0);
  collect(1, 2_000_000, taken);

  // both copies within 2^-13 of the largest eigenvalue of the same value
  rec   = sb.history[$];
  count = int'(rec_field(rec, 40, 8));
  e0    = longint'($signed(32'(rec_field(rec, 320, 32))));
  e1    = longint'($signed(32'(rec_field(rec, 352, 32))));
  $display("%s: K %0d, sweeps %0d, EIG %0d %0d, model pair %0d %0d", what, count, rec_field(
           rec, 48, 8), e0, e1, eig[0], eig[1]);
  if (rec_code(rec) != CodeOk) fail($sformatf("%s: code %0d", what, rec_code(rec)));
  else if (count >= 2 && (e0 - e1) * 4096 > e0)
    fail($sformatf(
         "%s: EIG %0d and %0d of one repeated eigenvalue differ by more than 2^-12", what, e0, e1));
endtask

task automatic test_equal_eigenvalues();
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);
  equal_job(4, '{16384, 8192}, 2, 32'h1C00_0000, "M = L = 4");
  equal_job(4, '{16384, 16384}, 2, 32'h1C00_0001, "M = L = 4, equal pivots");
  equal_job(4, '{12000, -7000}, 0, 32'h1C00_0002, "M = L = 4, automatic K");
  equal_job(8, '{-20000, 3000, 11000, 5000}, 3, 32'h1C00_0003, "M = L = 8");
  equal_job(12, '{7000, -15000, 2000, 9000, -3000, 12000}, 4, 32'h1C00_0004, "M = L = 12");
  equal_job(16, '{9000, -4000, 3000, 12000, -7000, 500, 2500, -16000}, 2, 32'h1C00_0005,
            "M = L = 16");
endtask

// minima in the first and the last grid bin

function automatic void set_sources(ref job_t job, input real sines[$], input real amplitude);
  fill_snap(job, 0, 0);
  for (int c = 0; c < job.l; c++) begin
    real re = 0.0;
    real im = 0.0;
    foreach (sines[s]) begin
      re += amplitude * $cos(Pi * sines[s] * c);
      im += amplitude * $sin(Pi * sines[s] * c);
    end
    set_channel(job, c, int'(re), int'(im));
  end
endfunction

function automatic void sort_angles(ref int angles[$]);
  for (int i = 1; i < angles.size(); i++) begin
    for (int j = i; j > 0 && angles[j-1] > angles[j]; j--) begin
      int swap = angles[j];
      angles[j]   = angles[j-1];
      angles[j-1] = swap;
    end
  end
endfunction

// angles of the model on a fine grid over the whole range
function automatic void model_angles(input job_t job, ref int angles[$]);
  desc_t  desc;
  snaps_t snaps;
  rec_t   rec;
  job.start = -32640;
  job.step = 255;
  job.count = 256;
  job.snap_addr = SnapBase;
  pack_desc(job);
  desc  = job.desc;
  snaps = job_snaps(job);
  ej_dpi_job(cfg, desc, snaps, 0, 0, 0, 0, rec);
  angles.delete();
  for (int n = 0; n < job.k; n++)
  angles.push_back(int'($signed(16'(rec_field(rec, 128 + 16 * n, 16)))));
  sort_angles(angles);
endfunction

function automatic string angle_list(int angles[$]);
  string text = "";
  foreach (angles[i])
  text = (i == 0) ? $sformatf("%0d", angles[i]) : $sformatf("%s %0d", text, angles[i]);
  return text;
endfunction

task automatic edge_job(input job_t job, input int start, input int step, input int count,
                        input int minima[$], input string what);
  int unsigned taken;
  int seen[$];
  int wanted[$];

  job.start = start;
  job.step = step;
  job.count = count;
  job.snap_addr = 0;
  submit(job, 1'b0);
  foreach (minima[i]) wanted.push_back(start + minima[i] * step);
  for (int n = 0; n < job.k; n++)
    seen.push_back(int'($signed(16'(rec_field(job.expect_rec, 128 + 16 * n, 16)))));
  sort_angles(wanted);
  sort_angles(seen);
  if (rec_code(job.expect_rec) != CodeOk || angle_list(seen) != angle_list(wanted))
    fail($sformatf(
         "%s: model gives code %0d angles %s, the minimum rule %s",
         what,
         rec_code(
             job.expect_rec
         ),
         angle_list(
             seen
         ),
         angle_list(
             wanted
         )
         ));
  collect(1, 2_000_000, taken);
endtask

task automatic test_edge_bins();
  job_t job;
  int angles[$];
  real one[$];
  real two[$];
  int step;

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  enable(1);
  job = find_case(8, 0);
  job.l = 16;
  job.calset = 0;

  // one source on the first bin, on the last bin and beyond either end
  one.push_back(0.3);
  for (int s = 0; s < 2; s++) begin
    one[0] = (s == 0) ? 0.3 : -0.3;
    job.k  = 1;
    set_sources(job, one, 20000.0);
    model_angles(job, angles);
    job.tag = 32'h1D00_0000 + 16 * s;
    edge_job(job, angles[0], 256, 40, '{0}, "source at the first bin");
    job.tag++;
    edge_job(job, angles[0] - 39 * 256, 256, 40, '{39}, "source at the last bin");
    job.tag++;
    edge_job(job, angles[0] + 100, 256, 40, '{0}, "source below the first bin");
    job.tag++;
    edge_job(job, angles[0] - 39 * 256 - 100, 256, 40, '{39}, "source above the last bin");
    job.tag++;
    edge_job(job, angles[0], 300, 2, '{0}, "two bins, source at the first");
  end

  // two sources, one at each end of the grid
  two.push_back(-0.3);
  two.push_back(0.3);
  job.k = 2;
  set_sources(job, two, 12000.0);
  model_angles(job, angles);
  step = (angles[1] - angles[0] + 38) / 39;
  job.tag = 32'h1D00_0100;
  edge_job(job, angles[0], step, 40, '{0, 39}, "sources at the first and the last bin");
endtask

// ENABLE is refused until RES_SIZE has a legal size

task automatic watch_no_read(input int unsigned count, input string what);
  int unsigned reads = u_mem.ar_count();
  int unsigned valid_cycles = 0;
  repeat (count) begin
    @(posedge clk);
    if (arvalid) valid_cycles++;
  end
  if (valid_cycles != 0 || u_mem.ar_count() != reads)
    fail($sformatf(
         "%s: ARVALID high for %0d cycles, %0d reads", what, valid_cycles, u_mem.ar_count() - reads
         ));
endtask

task automatic test_res_size_zero();
  job_t job;
  cfg_t image;
  int unsigned writes;
  int unsigned taken;

  apply_reset(4);
  @(posedge clk);
  @(posedge clk);
  setup_ring(RingUrg, UrgBase, 16);
  setup_ring(RingNrm, NrmBase, 64);
  load_cfg("cfg_default.hex", image);
  apply_cfg(image);
  reg_write(EJ_REG_COAL_COUNT, 1);
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone);
  load_cases("smoke_m4.hex");
  u_mem.fill(ResBase, 4 * RecSlot, RecPoison);
  writes = u_mem.aw_count();

  // refused writes of CTRL
  reg_write_expect(EJ_REG_CTRL, CtrlEnable, 1'b1);
  reg_check(EJ_REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after ENABLE with RES_SIZE 0");
  reg_write_expect(EJ_REG_CTRL, CtrlEnable | CtrlAbort, 1'b1);
  reg_check(EJ_REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after ENABLE | ABORT with RES_SIZE 0");
  reg_check(EJ_REG_IRQ_STATUS, IrqAbortDone, 0, "ABORT_DONE after a refused ABORT");
  reg_write_expect(EJ_REG_CTRL, 0, 1'b0);
  reg_check(EJ_REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after 0 with RES_SIZE 0");

  // an illegal size leaves RES_SIZE at 0 and ENABLE still refused
  reg_write_expect(EJ_REG_RES_SIZE, 1, 1'b1);
  reg_check(EJ_REG_RES_SIZE, 32'h7FF, 0, "RES_SIZE after a refused write");
  reg_write_expect(EJ_REG_CTRL, CtrlEnable, 1'b1);
  reg_check(EJ_REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after ENABLE with RES_SIZE still 0");

  // doorbells rung meanwhile read no descriptor
  for (int n = 0; n < 3; n++) begin
    job = cases[n%cases.size()];
    job.tag = 32'h1E00_0000 + n;
    submit(job, 1'b0);
  end
  watch_no_read(2000, "doorbells with RES_SIZE 0");
  reg_check(EJ_REG_NRM_CONS, 32'h3FF, 0, "NRM_CONS with RES_SIZE 0");
  reg_check(EJ_REG_STATUS, 32'h03FF_0007, 0, "STATUS with RES_SIZE 0");
  if (u_mem.aw_count() != writes) fail("record written with RES_SIZE 0");

  // the queued jobs run once the ring has a size
  setup_ring(RingRes, ResBase, 4);
  reg_check(EJ_REG_RES_SIZE, 32'h7FF, 4, "RES_SIZE after its first write");
  enable(1);
  reg_check(EJ_REG_CTRL, 32'h3, CtrlEnable, "CTRL after ENABLE with RES_SIZE 4");
  collect(3, 2_000_000, taken);
endtask

// EXOKAY on every read beat and write response is taken as OKAY

task automatic test_exokay();
  job_t jobs[$];

  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone | IrqError);
  enable(1);
  force rresp = EJ_AXI_RESP_EXOKAY;
  force bresp = EJ_AXI_RESP_EXOKAY;
  jobs = cases[0:3];
  run_jobs(jobs, 1'b0, 4_000_000);
  release rresp;
  release bresp;
  if (b_okay != 4) fail($sformatf("%0d write responses taken as OKAY, expected 4", b_okay));
  reg_check(EJ_REG_IRQ_STATUS, IrqError, 0, "ERROR after EXOKAY responses");
  reg_check(EJ_REG_STATUS, StatusStopped, 0, "STOPPED after EXOKAY responses");
  reg_check(EJ_REG_RES_PROD, 32'h3FF, 4, "RES_PROD after EXOKAY responses");
endtask

// RES_CONS written while a record is written: the consumer index may move past
// a record only after its write response, so software never reads a slot that
// is still being written

task automatic test_res_cons_race();
  job_t job;
  rec_t rec;
  logic [31:0] value;
  logic err;
  longint unsigned aw_before;
  longint unsigned start;
  int unsigned taken;
  int unsigned next;
  int unsigned accepted = 0;
  int unsigned refused = 0;

  start_env("cfg_default.hex", 16, 64, 8);
  load_cases("every_m.hex");
  enable(1);
  for (int d = 0; d < 16; d++) begin
    job = find_case(4, 0);
    job.tag = 32'h1F00_0000 + d;
    aw_before = edge_aw_rise;
    place_job(job, 1'b0);
    sb.expect_record(job.expect_rec, $sformatf("tag %h", job.tag));
    doorbell(1'b0);
    start = cycle;
    while (edge_aw_rise == aw_before && cycle - start < 1_000_000) @(posedge clk);
    idle_cycles(d);
    next = ring_next(RingRes, res_cons);
    apb(1'b1, EJ_REG_RES_CONS, next, 4'hF, 3'b000, value, err);
    idle_cycles(40);
    if (edge_b_done <= edge_aw_rise) begin
      fail($sformatf("tag %h: no write response", job.tag));
      return;
    end
    $display("RES_CONS write at AW +%0d, write response at AW +%0d: %s",
             edge_cons_write - edge_aw_rise, edge_b_done - edge_aw_rise,
             err ? "refused" : "accepted");
    if (err) begin
      refused++;
      reg_check(EJ_REG_RES_CONS, 32'h3FF, res_cons, "RES_CONS after a refused write");
      collect(1, 1_000_000, taken);
    end else begin
      accepted++;
      if (edge_cons_write <= edge_b_done)
        fail($sformatf(
             "RES_CONS moved past a record %0d edges before its write response",
             edge_b_done - edge_cons_write + 1
             ));
      read_record(res_cons, rec);
      void'(sb.check(rec));
      u_mem.fill(slot_addr(RingRes, res_cons), RecSlot, RecPoison);
      res_cons = next;
      res_cons_total += 1;
    end
  end
  $display("RES_CONS race: %0d writes accepted, %0d refused", accepted, refused);
  if (accepted == 0 || refused == 0) fail("the sweep did not cross the write response");
endtask
