// ring reach at the top of the 40-bit address space, included in tb_top

localparam longint unsigned ReachTop = 64'h100_0000_0000;

string reach_names[3] = '{"urgent", "normal", "result"};
int unsigned reach_tag = 32'h3C00_0000;
int unsigned reach_refusals = 0;

function automatic int unsigned reach_slot(int ring);
  return (ring == RingRes) ? RecSlot : DescSlot;
endfunction

function automatic logic [EJ_APB_ADDR_W-1:0] reach_base_reg(int ring);
  case (ring)
    RingUrg: return EJ_REG_URG_BASE_LO;
    RingNrm: return EJ_REG_NRM_BASE_LO;
    default: return EJ_REG_RES_BASE_LO;
  endcase
endfunction

// the last byte of the last slot above 2^40 - 1
function automatic bit reach_past(int ring, longint unsigned base, int unsigned size);
  return size != 0 && base + longint'(size) * reach_slot(ring) > ReachTop;
endfunction

task automatic reach_write_one(input logic [EJ_APB_ADDR_W-1:0] addr, input logic [31:0] data,
                               input logic expect_err, input string what);
  logic [31:0] unused;
  logic err;
  apb(1'b1, addr, data, 4'hF, 3'b000, unused, err);
  if (err !== expect_err)
    fail($sformatf("%s: write of %h to %h with PSLVERR %b, expected %b", what, data, addr, err,
                   expect_err));
endtask

// Base and size are written while disabled and idle, and are accepted whether
// or not the ring fits. A size of 0 is left as it is, because no write sets it.
task automatic reach_config(input int ring, input longint unsigned base, input int unsigned size,
                            input string what);
  logic [EJ_APB_ADDR_W-1:0] lo = reach_base_reg(ring);
  logic [31:0] low_mask = (ring == RingRes) ? 32'hFFFF_FFC0 : 32'hFFFF_FFE0;

  reach_write_one(lo, base[31:0], 1'b0, {what, ": BASE_LO"});
  reach_write_one(lo + 12'h4, {24'h0, base[39:32]}, 1'b0, {what, ": BASE_HI"});
  if (size != 0) reach_write_one(lo + 12'h8, size, 1'b0, {what, ": SIZE"});
  reg_check(lo, 32'hFFFF_FFFF, base[31:0] & low_mask, {what, ": BASE_LO"});
  reg_check(lo + 12'h4, 32'hFFFF_FFFF, {24'h0, base[39:32]}, {what, ": BASE_HI"});
  reg_check(lo + 12'h8, 32'hFFFF_FFFF, size, {what, ": SIZE"});
  reg_check(lo + 12'hC, 32'hFFFF_FFFF, 0, {what, ": producer index"});
  reg_check(lo + 12'h10, 32'hFFFF_FFFF, 0, {what, ": consumer index"});

  ring_base[ring] = base;
  ring_size[ring] = size;
  case (ring)
    RingUrg: urg_prod = 0;
    RingNrm: nrm_prod = 0;
    default: begin
      res_cons = 0;
      if (!reach_past(ring, base, size)) u_mem.fill(base, size * RecSlot, RecPoison);
    end
  endcase
endtask

// no AXI address of either direction for a number of cycles
task automatic reach_watch_quiet(input int unsigned count, input string what);
  int unsigned reads = u_mem.ar_count();
  int unsigned writes = u_mem.aw_count();
  int unsigned busy_cycles = 0;
  repeat (count) begin
    @(posedge clk);
    if (arvalid || awvalid) busy_cycles++;
  end
  if (busy_cycles != 0 || u_mem.ar_count() != reads || u_mem.aw_count() != writes)
    fail($sformatf(
         "%s: %0d cycles with ARVALID or AWVALID, %0d reads and %0d writes",
         what,
         busy_cycles,
         u_mem.ar_count() - reads,
         u_mem.aw_count() - writes
         ));
endtask

function automatic job_t reach_job(bit computed, int variant);
  job_t job = find_case(4, variant % 3);
  if (!computed) job.m = 3;
  job.tag = reach_tag++;
  job.snap_addr = 0;
  return job;
endfunction

// Runs jobs on a descriptor ring while records are taken, then checks that
// each descriptor was read from its slot and each record written to its slot.
task automatic reach_jobs(input int ring, input int unsigned malformed, input int unsigned computed,
                          input string what);
  job_t jobs[$];
  int unsigned ar_from = u_mem.ar_count();
  int unsigned aw_from = u_mem.aw_count();
  int unsigned res_from = res_cons;
  int unsigned res_index = res_cons;
  int unsigned seen = 0;
  bit urgent = ring == RingUrg;
  longint unsigned low = ring_base[ring];
  longint unsigned high = ring_base[ring] + longint'(ring_size[ring]) * DescSlot;
  bit top_used = 1'b0;
  bit wrapped = 1'b0;
  bit record_top = 1'b0;
  bit record_wrapped = 1'b0;

  for (int n = 0; n < int'(malformed + computed); n++)
    jobs.push_back(reach_job(n >= int'(malformed), n));
  run_jobs(jobs, urgent, 64'd20_000 + 64'd4_000 * jobs.size());

  // descriptor reads, told from snapshot reads by their address
  for (int unsigned i = ar_from; i < u_mem.ar_count(); i++) begin
    longint unsigned addr = u_mem.ar_addr(i);
    if (addr < low || addr >= high) continue;
    if (seen < jobs.size()) begin
      longint unsigned expected = slot_addr(ring, jobs[seen].index);
      if (addr != expected || u_mem.ar_len(i) != 1)
        fail($sformatf(
             "%s: descriptor read %0d at %h len %0d, expected slot %0d at %h len 1",
             what,
             seen,
             addr,
             u_mem.ar_len(i),
             jobs[seen].index,
             expected
             ));
      if (jobs[seen].index == ring_size[ring] - 1) top_used = 1'b1;
      if (top_used && jobs[seen].index == 0) wrapped = 1'b1;
    end
    seen++;
  end
  if (seen != jobs.size())
    fail($sformatf("%s: %0d descriptor reads in the ring, %0d jobs", what, seen, jobs.size()));

  // record writes
  if (u_mem.aw_count() - aw_from != jobs.size())
    fail($sformatf("%s: %0d record writes, %0d jobs", what, u_mem.aw_count() - aw_from,
                   jobs.size()));
  for (int unsigned i = aw_from; i < u_mem.aw_count(); i++) begin
    longint unsigned expected = slot_addr(RingRes, res_index);
    if (u_mem.aw_addr(i) != expected)
      fail($sformatf("%s: record write %0d at %h, expected slot %0d at %h", what, i - aw_from,
                     u_mem.aw_addr(i), res_index, expected));
    if (res_index == ring_size[RingRes] - 1) record_top = 1'b1;
    else if (record_top && res_index == 0) record_wrapped = 1'b1;
    res_index = ring_next(RingRes, res_index);
  end
  $display("%s: %0d jobs, descriptor slots %0d to %0d of %0d at %h, record slots from %0d of %0d at %h",
           what, jobs.size(), jobs[0].index, jobs[jobs.size()-1].index, ring_size[ring],
           ring_base[ring], res_from, ring_size[RingRes], ring_base[RingRes]);
  if (jobs.size() > ring_size[ring] && !wrapped)
    fail($sformatf("%s: the jobs did not wrap round the descriptor ring", what));
  if (res_from + jobs.size() > ring_size[RingRes] && !record_wrapped)
    fail($sformatf("%s: the records did not wrap round the result ring", what));
endtask

task automatic reach_run(input int ring, input int unsigned malformed, input int unsigned computed,
                         input string what);
  reach_write_one(EJ_REG_CTRL, CtrlEnable, 1'b0, {what, ": ENABLE"});
  reg_check(EJ_REG_CTRL, 32'hFFFF_FFFF, CtrlEnable, {what, ": CTRL after ENABLE"});
  reach_jobs((ring == RingRes) ? RingNrm : ring, malformed, computed, what);
  enable(0);
  wait_idle(1_000_000);
endtask

// A ring past the top refuses ENABLE, also with ABORT, while ABORT alone
// completes as from idle. Descriptors are rung first, so that a wrongly
// accepted ENABLE shows at the AXI ports.
task automatic reach_refused(input int ring, input longint unsigned base, input int unsigned size,
                             input longint unsigned good_base, input int unsigned good_size,
                             input string what);
  job_t job;
  logic [31:0] ctrl;
  int desc_ring = (ring == RingRes) ? RingNrm : ring;
  bit leaked = 1'b0;
  int unsigned reads;
  int unsigned writes;

  if (!reach_past(ring, base, size) || reach_past(ring, good_base, good_size))
    fail($sformatf("%s: the case does not cross the top", what));
  reach_config(ring, base, size, what);

  job = reach_job(1'b1, 0);
  place_job(job, desc_ring == RingUrg);
  doorbell(desc_ring == RingUrg);
  reads  = u_mem.ar_count();
  writes = u_mem.aw_count();

  // ENABLE
  reach_write_one(EJ_REG_CTRL, CtrlEnable, 1'b1, {what, ": ENABLE"});
  reg_read(EJ_REG_CTRL, ctrl);
  if (ctrl != 0) fail($sformatf("%s: CTRL reads %h after a refused ENABLE", what, ctrl));
  reg_check(EJ_REG_STATUS, 32'h0000_0007, 0, {what, ": STATUS after a refused ENABLE"});
  reach_watch_quiet(300, {what, ", refused ENABLE"});
  leaked = ctrl[EJ_CTRL_ENABLE] || u_mem.ar_count() != reads;

  // ENABLE with ABORT
  reach_write_one(EJ_REG_CTRL, CtrlEnable | CtrlAbort, 1'b1, {what, ": ENABLE and ABORT"});
  reg_read(EJ_REG_CTRL, ctrl);
  if (ctrl != 0) fail($sformatf("%s: CTRL reads %h after a refused ENABLE and ABORT", what, ctrl));
  reg_check(EJ_REG_STATUS, 32'h0000_0007, 0, {what, ": STATUS after a refused ENABLE and ABORT"});
  idle_cycles(16);
  reg_check(EJ_REG_IRQ_STATUS, IrqAbortDone, 0, {what, ": ABORT_DONE after a refused ABORT"});
  if (!leaked) reach_watch_quiet(100, {what, ", refused ENABLE and ABORT"});

  // clean up after a wrong acceptance
  if (leaked || u_mem.ar_count() != reads || u_mem.aw_count() != writes) begin
    enable(0);
    wait_idle(1_000_000);
  end
  reg_write(EJ_REG_IRQ_STATUS, IrqAbortDone);

  // ABORT alone is taken
  reach_write_one(EJ_REG_CTRL, CtrlAbort, 1'b0, {what, ": ABORT alone"});
  idle_cycles(8);
  reg_check(EJ_REG_IRQ_STATUS, IrqAbortDone, IrqAbortDone, {what, ": ABORT_DONE after ABORT alone"});
  reg_check(EJ_REG_CTRL, 32'hFFFF_FFFF, 0, {what, ": CTRL after ABORT alone"});
  reg_write(EJ_REG_IRQ_STATUS, IrqAbortDone);
  reg_check(EJ_REG_IRQ_STATUS, IrqAbortDone, 0, {what, ": ABORT_DONE cleared"});
  if (u_mem.ar_count() == reads && u_mem.aw_count() == writes) reach_refusals++;

  // Corrected, with the indices of the other ring in use set back to 0, which
  // drops the descriptor rung above and any record of a wrong acceptance.
  reach_config(ring, good_base, good_size, {what, ", corrected"});
  if (ring != RingRes)
    reach_config(RingRes, ring_base[RingRes], ring_size[RingRes], {what, ", result ring"});
  else reach_config(RingNrm, ring_base[RingNrm], ring_size[RingNrm], {what, ", normal ring"});
  reach_run(ring, 0, 2, {what, ", corrected"});
endtask

// ENABLE refused with no descriptor rung, and the engine stopped again if it
// was taken
task automatic reach_enable_refused(input string what);
  logic [31:0] ctrl;
  reach_write_one(EJ_REG_CTRL, CtrlEnable, 1'b1, {what, ": ENABLE"});
  reg_read(EJ_REG_CTRL, ctrl);
  if (ctrl != 0) begin
    fail($sformatf("%s: CTRL reads %h after a refused ENABLE", what, ctrl));
    enable(0);
    wait_idle(1_000_000);
  end else reach_refusals++;
endtask

// one ring at the top, run through its top slot and round to slot 0, then
// made to cross the top by one slot in base and in size
task automatic reach_ring(input int ring, input int unsigned size, input int unsigned malformed,
                          input int unsigned computed);
  longint unsigned base = ReachTop - longint'(size) * reach_slot(ring);
  string name = $sformatf("%s ring of %0d at %h", reach_names[ring], size, base);

  reach_config(ring, base, size, name);
  reach_run(ring, malformed, computed, name);

  reach_refused(ring, base + reach_slot(ring), size, base, size,
                $sformatf("%s ring of %0d at %h", reach_names[ring], size, base + reach_slot(ring)));
  if (size < EJ_RING_SIZE_MAX)
    reach_refused(ring, base, size + 1, base, size,
                  $sformatf("%s ring of %0d at %h", reach_names[ring], size + 1, base));
endtask

// a descriptor ring of size 0, which only a reset gives, at the highest base
task automatic reach_size_zero(input int ring);
  cfg_t image;
  int other = (ring == RingUrg) ? RingNrm : RingUrg;
  longint unsigned base = ReachTop - DescSlot;
  string name = $sformatf("%s ring of 0 at %h", reach_names[ring], base);

  apply_reset(4);
  @(posedge clk);
  @(posedge clk);
  setup_ring(other, (other == RingUrg) ? UrgBase : NrmBase, 8);
  setup_ring(RingRes, ResBase, 8);
  load_cfg("cfg_default.hex", image);
  apply_cfg(image);
  reg_write(EJ_REG_COAL_COUNT, 1);
  reg_write(EJ_REG_IRQ_ENABLE, IrqDone);
  reach_config(ring, base, 0, name);
  reach_run(other, 0, 2, name);
endtask

// Rings never overlap, so a ring at the top has the others at their usual
// bases, and is moved back down after its case.
task automatic test_ring_reach();
  longint unsigned top_urgent = ReachTop - 4 * DescSlot;
  longint unsigned top_result = ReachTop - 4 * RecSlot;

  watchdog_limit = 64'd20_000_000;
  start_env("cfg_default.hex", 16, 64, 64);
  load_cases("every_m.hex");

  // each ring alone at the top
  reach_ring(RingUrg, 4, 0, 6);
  reach_config(RingUrg, UrgBase, 16, "urgent ring moved down");
  reach_ring(RingNrm, 4, 1, 5);
  reach_config(RingNrm, NrmBase, 64, "normal ring moved down");
  reach_ring(RingRes, 4, 2, 4);
  reach_config(RingRes, ResBase, 64, "result ring moved down");
  reach_ring(RingUrg, 2, 1, 2);
  reach_config(RingUrg, UrgBase, 16, "urgent ring moved down");

  // the largest rings at their highest bases
  reach_ring(RingNrm, 1024, 1023, 3);
  reach_config(RingNrm, NrmBase, 64, "normal ring moved down");
  reach_ring(RingRes, 1024, 1023, 3);
  reach_config(RingRes, ResBase, 64, "result ring moved down");

  // far past the top, so that the end wraps round in 40 bits
  reach_refused(RingUrg, ReachTop - DescSlot, 1024, top_urgent, 4,
                "urgent ring of 1024 at the highest base");
  reach_config(RingUrg, UrgBase, 16, "urgent ring moved down");
  reach_refused(RingRes, ReachTop - RecSlot, 1024, top_result, 4,
                "result ring of 1024 at the highest base");
  reach_config(RingRes, ResBase, 64, "result ring moved down");

  // two rings past the top, corrected one at a time
  reach_config(RingUrg, top_urgent + DescSlot, 4, "urgent ring past the top");
  reach_config(RingNrm, ReachTop - 2 * DescSlot, 4, "normal ring past the top");
  reach_enable_refused("urgent and normal rings past the top");
  reach_config(RingNrm, NrmBase, 64, "normal ring moved down");
  reach_enable_refused("urgent ring past the top, normal ring moved down");
  reach_config(RingRes, top_result + RecSlot, 4, "result ring past the top");
  reach_config(RingUrg, top_urgent, 4, "urgent ring back at the top");
  reach_enable_refused("result ring past the top, urgent ring at the top");
  reach_config(RingRes, ResBase, 64, "result ring moved down");
  reach_run(RingUrg, 0, 2, "urgent ring at the top, result ring moved down");

  // size 0 has no reach
  reach_size_zero(RingUrg);
  reach_size_zero(RingNrm);

  $display("ring reach: %0d refused configurations without an AXI transfer", reach_refusals);
endtask
