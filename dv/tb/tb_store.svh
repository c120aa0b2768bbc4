// matrix-store parity tests, included in tb_top

localparam logic [31:0] IrqStoreFault = 32'h1 << EJ_IRQ_STORE_FAULT;
localparam logic [31:0] InjectA = 32'h1 << EJ_STORE_INJECT_A;
localparam logic [31:0] InjectV = 32'h1 << EJ_STORE_INJECT_V;
localparam int StoreWords = EJ_BANKS * EJ_BANK_DEPTH;
localparam int StoreCountMax = (1 << EJ_STORE_COUNT_W) - 1;
localparam int StoreRecordBound = 512;

// events of one store word, as the macro ports show them
localparam int StoreRead = 1;
localparam int StoreWriteA = 2;
localparam int StoreWriteV = 4;

// reads that a flip aims at
localparam int AtPivot = 0;
localparam int AtStep = 1;
localparam int AtVPass = 2;
localparam int AtOffNorm = 3;
localparam int AtSpectrum = 4;

string at_names[5] = '{
    "first A pass",
    "A pass of a later step",
    "V pass",
    "off-norm pass",
    "spectrum"
};

typedef struct {
  int kind;
  longint unsigned at;
} store_event_t;

typedef struct {
  int row;
  int col;
  int bank;
  int word;
} store_elem_t;

typedef struct {
  int bank;
  int word;
  int after;
  int bit_index;
  bit done;
  longint unsigned at;
} store_flip_t;

int unsigned store_tag = 32'h2A00_0000;
bit store_logging = 1'b0;
store_event_t store_log[StoreWords][$];
store_flip_t store_flips[$];

// a register write started after an event of one word, or after the first
// read of any word with a bank of -1
bit store_trigger_armed = 1'b0;
bit store_trigger_go = 1'b0;
longint unsigned store_trigger_at = 0;
int store_trigger_bank = 0;
int store_trigger_word = 0;
int store_trigger_after = 0;

// expected STORE_FAULT and STORE_COUNT
logic [31:0] store_fault_shadow = '0;
int unsigned store_count_shadow = 0;

// macro access by bank, which a generate index must name as a constant

task automatic store_flip(input int bank, input int word, input int bit_index);
  case (bank)
    0: u_dut.u_mstore.g_bank[0].u_ram.g_small.u_rf.flip_bit(5'(word), 6'(bit_index));
    1: u_dut.u_mstore.g_bank[1].u_ram.g_small.u_rf.flip_bit(5'(word), 6'(bit_index));
    2: u_dut.u_mstore.g_bank[2].u_ram.g_small.u_rf.flip_bit(5'(word), 6'(bit_index));
    3: u_dut.u_mstore.g_bank[3].u_ram.g_small.u_rf.flip_bit(5'(word), 6'(bit_index));
    4: u_dut.u_mstore.g_bank[4].u_ram.g_small.u_rf.flip_bit(5'(word), 6'(bit_index));
    5: u_dut.u_mstore.g_bank[5].u_ram.g_small.u_rf.flip_bit(5'(word), 6'(bit_index));
    6: u_dut.u_mstore.g_bank[6].u_ram.g_small.u_rf.flip_bit(5'(word), 6'(bit_index));
    default: u_dut.u_mstore.g_bank[7].u_ram.g_small.u_rf.flip_bit(5'(word), 6'(bit_index));
  endcase
endtask

function automatic int store_flip_total();
  return u_dut.u_mstore.g_bank[0].u_ram.g_small.u_rf.flip_count +
    u_dut.u_mstore.g_bank[1].u_ram.g_small.u_rf.flip_count +
    u_dut.u_mstore.g_bank[2].u_ram.g_small.u_rf.flip_count +
    u_dut.u_mstore.g_bank[3].u_ram.g_small.u_rf.flip_count +
    u_dut.u_mstore.g_bank[4].u_ram.g_small.u_rf.flip_count +
    u_dut.u_mstore.g_bank[5].u_ram.g_small.u_rf.flip_count +
    u_dut.u_mstore.g_bank[6].u_ram.g_small.u_rf.flip_count +
    u_dut.u_mstore.g_bank[7].u_ram.g_small.u_rf.flip_count;
endfunction

task automatic store_poke(input int bank, input int word, input logic [EJ_MS_WORD_W-1:0] value);
  case (bank)
    0: u_dut.u_mstore.g_bank[0].u_ram.g_small.u_rf.mem[word] = value;
    1: u_dut.u_mstore.g_bank[1].u_ram.g_small.u_rf.mem[word] = value;
    2: u_dut.u_mstore.g_bank[2].u_ram.g_small.u_rf.mem[word] = value;
    3: u_dut.u_mstore.g_bank[3].u_ram.g_small.u_rf.mem[word] = value;
    4: u_dut.u_mstore.g_bank[4].u_ram.g_small.u_rf.mem[word] = value;
    5: u_dut.u_mstore.g_bank[5].u_ram.g_small.u_rf.mem[word] = value;
    6: u_dut.u_mstore.g_bank[6].u_ram.g_small.u_rf.mem[word] = value;
    default: u_dut.u_mstore.g_bank[7].u_ram.g_small.u_rf.mem[word] = value;
  endcase
endtask

function automatic logic [EJ_MS_WORD_W-1:0] store_peek(input int bank, input int word);
  case (bank)
    0: return u_dut.u_mstore.g_bank[0].u_ram.g_small.u_rf.mem[word];
    1: return u_dut.u_mstore.g_bank[1].u_ram.g_small.u_rf.mem[word];
    2: return u_dut.u_mstore.g_bank[2].u_ram.g_small.u_rf.mem[word];
    3: return u_dut.u_mstore.g_bank[3].u_ram.g_small.u_rf.mem[word];
    4: return u_dut.u_mstore.g_bank[4].u_ram.g_small.u_rf.mem[word];
    5: return u_dut.u_mstore.g_bank[5].u_ram.g_small.u_rf.mem[word];
    6: return u_dut.u_mstore.g_bank[6].u_ram.g_small.u_rf.mem[word];
    default: return u_dut.u_mstore.g_bank[7].u_ram.g_small.u_rf.mem[word];
  endcase
endfunction

// port watch

// Called at every falling edge with the request that the next rising edge
// carries out. A flip is due at the first falling edge after the rising edge
// that carried out its event, so it lands before any later request of the word.
task automatic store_watch(
    input int bank, input logic ren, input logic [EJ_BANK_ADDR_W-1:0] raddr, input logic wen,
    input logic [EJ_BANK_ADDR_W-1:0] waddr, input logic [EJ_MS_WORD_W-1:0] wmask);
  store_event_t event_seen;
  if (!store_logging) return;

  foreach (store_flips[n]) begin
    int index = store_flips[n].bank * EJ_BANK_DEPTH + store_flips[n].word;
    if (!store_flips[n].done && store_flips[n].bank == bank &&
      store_log[index].size() >= store_flips[n].after) begin
      store_flip(bank, store_flips[n].word, store_flips[n].bit_index);
      store_flips[n].done = 1'b1;
      store_flips[n].at   = cycle;
    end
  end
  if (store_trigger_armed && store_trigger_bank == bank &&
    store_log[bank*EJ_BANK_DEPTH+store_trigger_word].size() >= store_trigger_after) begin
    store_trigger_armed = 1'b0;
    store_trigger_go = 1'b1;
    store_trigger_at = cycle;
  end

  event_seen.at = cycle;
  if (wen && (|wmask)) begin
    event_seen.kind = 0;
    if ((|wmask[EJ_A_W-1:0]) || wmask[EJ_MS_APAR_BIT]) event_seen.kind |= StoreWriteA;
    if (|wmask[EJ_A_W+EJ_V_W-1:EJ_A_W]) event_seen.kind |= StoreWriteV;
    store_log[bank*EJ_BANK_DEPTH+int'(waddr)].push_back(event_seen);
  end
  if (ren) begin
    event_seen.kind = StoreRead;
    store_log[bank*EJ_BANK_DEPTH+int'(raddr)].push_back(event_seen);
    if (store_trigger_armed && store_trigger_bank < 0) begin
      store_trigger_armed = 1'b0;
      store_trigger_go = 1'b1;
      store_trigger_at = cycle;
    end
  end
endtask

for (genvar b = 0; b < EJ_BANKS; b++) begin : g_store_watch
  always @(negedge clk) begin
    if (rst_n)
      store_watch(b, u_dut.u_mstore.g_bank[b].u_ram.g_small.u_rf.ren_in,
                  u_dut.u_mstore.g_bank[b].u_ram.g_small.u_rf.raddr_in,
                  u_dut.u_mstore.g_bank[b].u_ram.g_small.u_rf.wen_in,
                  u_dut.u_mstore.g_bank[b].u_ram.g_small.u_rf.waddr_in,
                  u_dut.u_mstore.g_bank[b].u_ram.g_small.u_rf.wmask_in);
  end
end

// port events, as the cycle count seen at the sampling edge
longint unsigned store_irq_rise_at = 0;
longint unsigned store_b_at = 0;
longint unsigned store_rst_rise_at = 0;
longint unsigned store_setup_at = 0;
longint unsigned store_done_at = 0;
bit store_irq_before = 1'b0;
bit store_rst_before = 1'b0;

always @(posedge clk) begin
  if (rst_n && irq && !store_irq_before) store_irq_rise_at = cycle;
  store_irq_before = rst_n && irq;
  if (rst_n && bvalid && bready) store_b_at = cycle;
  if (rst_n && !store_rst_before) store_rst_rise_at = cycle;
  store_rst_before = rst_n;
  if (psel && !penable) store_setup_at = cycle;
  if (psel && penable && pready) store_done_at = cycle;
end

// log and schedule helpers

task automatic store_log_clear();
  foreach (store_log[i]) store_log[i].delete();
endtask

function automatic void store_arm_flip(int bank, int word, int after, int bit_index);
  store_flip_t flip;
  flip.bank = bank;
  flip.word = word;
  flip.after = after;
  flip.bit_index = bit_index;
  flip.done = 1'b0;
  flip.at = 0;
  store_flips.push_back(flip);
endfunction

function automatic store_elem_t store_elem(int row, int col);
  store_elem_t elem;
  elem.row  = row;
  elem.col  = col;
  elem.bank = (row + col) % EJ_BANKS;
  elem.word = 2 * row + col / 8;
  return elem;
endfunction

function automatic int store_index(store_elem_t elem);
  return elem.bank * EJ_BANK_DEPTH + elem.word;
endfunction

function automatic string store_elem_name(store_elem_t elem);
  return $sformatf("element (%0d, %0d), bank %0d word %0d", elem.row, elem.col, elem.bank,
                   elem.word);
endfunction

function automatic int store_steps(int m);
  return (m % 2 == 0) ? m - 1 : m;
endfunction

// Reads of one element in a job: the first A pass, the A and V passes of
// every step, the off-norm pass after every sweep, and the spectrum's column
// load when the column is a signal column.
function automatic int store_reads_expected(int m, int sweeps, bit signal);
  return 1 + sweeps * (2 * store_steps(m) + 1) + (signal ? 1 : 0);
endfunction

function automatic int store_read_apass(int m, int step);
  return 1 + 2 * step + step / store_steps(m);
endfunction

function automatic int store_read_offnorm(int m, int sweep);
  return 1 + 2 * store_steps(m) * (sweep + 1) + sweep;
endfunction

function automatic int store_read_count(int index);
  int count = 0;
  foreach (store_log[index][p]) if (store_log[index][p].kind == StoreRead) count++;
  return count;
endfunction

// log position of read n of a word, or -1
function automatic int store_read_pos(int index, int n);
  int seen = 0;
  foreach (store_log[index][p]) begin
    if (store_log[index][p].kind == StoreRead) begin
      if (seen == n) return p;
      seen++;
    end
  end
  return -1;
endfunction

// log position of the last write of a field before a position, or -1
function automatic int store_write_before(int index, int pos, int kind);
  for (int p = pos - 1; p >= 0; p--) if ((store_log[index][p].kind & kind) != 0) return p;
  return -1;
endfunction

function automatic string store_log_text(int index);
  string text = "";
  foreach (store_log[index][p]) begin
    string mark;
    case (store_log[index][p].kind)
      StoreRead: mark = "R";
      StoreWriteA: mark = "a";
      StoreWriteV: mark = "v";
      default: mark = "w";
    endcase
    text = {text, mark};
  end
  return text;
endfunction

function automatic bit store_is_signal(int col, int k, int idx[16]);
  for (int s = 0; s < k; s++) if (idx[s] == col) return 1'b1;
  return 1'b0;
endfunction

task automatic store_model_order(output int idx[16]);
  int snap_prep[512];
  int a_in[256];
  int a_out[256];
  int v_out[256];
  int eig[16];
  int trace;
  int blk_exp;
  int sweeps;
  ej_dpi_job_trace(snap_prep, a_in, a_out, v_out, eig, idx, trace, blk_exp, sweeps);
endtask

// The element of a case: the first or the last bank and word that the job
// uses, the last being the highest word and the highest bank in it. The
// spectrum reads only signal columns, so its element is picked among them.
function automatic store_elem_t store_pick(int m, int at, bit last, int k, int idx[16]);
  store_elem_t best;
  store_elem_t elem;
  bit found = 1'b0;
  if (at != AtSpectrum) begin
    if (!last) return store_elem(0, 0);
    for (int col = (m > 8) ? 8 : 0; col < m; col++) begin
      elem = store_elem(m - 1, col);
      if (!found || elem.bank > best.bank) best = elem;
      found = 1'b1;
    end
    return best;
  end
  for (int s = 0; s < k; s++) begin
    elem = store_elem(last ? m - 1 : 0, idx[s]);
    if (!found || (last && 8 * elem.word + elem.bank > 8 * best.word + best.bank) ||
      (!last && 8 * elem.word + elem.bank < 8 * best.word + best.bank))
      best = elem;
    found = 1'b1;
  end
  return best;
endfunction

function automatic int store_random_bit(bit field_v);
  int pick;
  if (field_v) return EJ_A_W + int'(tb_rand() % EJ_V_W);
  pick = int'(tb_rand() % (EJ_A_W + 1));
  return (pick == EJ_A_W) ? EJ_MS_APAR_BIT : pick;
endfunction

// registers

function automatic logic [31:0] store_fault_value(bit field_v, int bank, int word, int phase);
  return 32'h1 << EJ_STORE_FAULT_VALID | 32'(field_v) << EJ_STORE_FAULT_FIELD |
    32'(bank) << EJ_STORE_FAULT_BANK_LSB | 32'(word) << EJ_STORE_FAULT_WORD_LSB |
    32'(phase) << EJ_STORE_FAULT_PHASE_LSB;
endfunction

// the first error since VALID was cleared is kept, and the count saturates
function automatic void store_expect_error(logic [31:0] report, int unsigned reads);
  if (!store_fault_shadow[EJ_STORE_FAULT_VALID]) store_fault_shadow = report;
  store_count_shadow += reads;
  if (store_count_shadow > StoreCountMax) store_count_shadow = StoreCountMax;
endfunction

task automatic store_check_regs(input string what, input bit cause);
  reg_check(EJ_REG_STORE_FAULT, 32'hFFFF_FFFF, store_fault_shadow, {what, ": STORE_FAULT"});
  reg_check(EJ_REG_STORE_COUNT, 32'hFFFF_FFFF, store_count_shadow, {what, ": STORE_COUNT"});
  reg_check(EJ_REG_IRQ_STATUS, IrqStoreFault, cause ? IrqStoreFault : 32'h0, {
            what, ": IRQ_STATUS.STORE_FAULT"});
  idle_cycles(2);
  if (irq !== cause)
    fail($sformatf("%s: irq %b with STORE_FAULT %0d and enabled", what, irq, cause));
endtask

task automatic store_clear(input bit count_too);
  reg_write(EJ_REG_STORE_FAULT, 32'h1 << EJ_STORE_FAULT_VALID);
  reg_write(EJ_REG_IRQ_STATUS, IrqStoreFault);
  store_fault_shadow[EJ_STORE_FAULT_VALID] = 1'b0;
  if (count_too) begin
    reg_write(EJ_REG_STORE_COUNT, 32'h0);
    store_count_shadow = 0;
  end
  store_check_regs("after clearing", 1'b0);
endtask

task automatic store_env(input string cfg_file);
  start_env(cfg_file, 16, 64, 64);
  load_cases("every_m.hex");
  reg_write(EJ_REG_IRQ_ENABLE, IrqStoreFault);
  store_fault_shadow = '0;
  store_count_shadow = 0;
  store_check_regs("after reset", 1'b0);
endtask

// The record of a job that ended STORE_ERROR is written at most 512 cycles
// after the cause is set, which is one cycle before irq rises. It is checked
// only where the cause was clear before the job.
task automatic store_check_latency(input string what, input longint unsigned rise_before,
                                   input longint unsigned after);
  longint unsigned cause_at;
  if (store_irq_rise_at == rise_before) begin
    fail($sformatf("%s: irq never rose", what));
    return;
  end
  cause_at = store_irq_rise_at - 1;
  if (cause_at < after)
    fail($sformatf("%s: STORE_FAULT set in cycle %0d, before %0d", what, cause_at, after));
  if (store_b_at <= cause_at)
    fail($sformatf(
         "%s: record written in cycle %0d, before STORE_FAULT in %0d", what, store_b_at, cause_at
         ));
  else if (store_b_at - cause_at > StoreRecordBound)
    fail($sformatf(
         "%s: record written %0d cycles after STORE_FAULT, bound %0d",
         what,
         store_b_at - cause_at,
         StoreRecordBound
         ));
  $display("%s: STORE_FAULT at +%0d, record %0d cycles after it", what, cause_at - after,
           store_b_at - cause_at);
endtask

// runs one job with every store access logged and returns its record's K and
// sweeps and the model's sorted eigenvalue indices
task automatic store_reference(inout job_t job, output int k, output int sweeps,
                               output int idx[16]);
  int unsigned taken;
  job.tag = store_tag++;
  store_log_clear();
  store_flips.delete();
  store_logging = 1'b1;
  submit(job, 1'b0);
  store_model_order(idx);
  collect(1, 4_000_000, taken);
  store_logging = 1'b0;
  k = int'(job.expect_rec[5]);
  sweeps = int'(job.expect_rec[6]);
endtask

// A job that must not end STORE_ERROR, with the flips already armed
task automatic store_clean_run(inout job_t job, input string what);
  int unsigned taken;
  int flips_before = store_flip_total();
  job.tag = store_tag++;
  store_logging = 1'b1;
  submit(job, 1'b0);
  collect(1, 4_000_000, taken);
  store_logging = 1'b0;
  foreach (store_flips[n])
    if (!store_flips[n].done)
      fail($sformatf(
           "%s: flip %0d in bank %0d word %0d never landed",
           what,
           n,
           store_flips[n].bank,
           store_flips[n].word
           ));
  if (store_flip_total() - flips_before != store_flips.size())
    fail($sformatf(
         "%s: %0d flips seen by the macro models, %0d armed",
         what,
         store_flip_total() - flips_before,
         store_flips.size()
         ));
  store_check_regs(what, 1'b0);
endtask

// flipped bits that a read checks

// Runs a logged job again with one bit of an element flipped once event
// after of its word has been carried out. The model names the read that
// finds the flip and the report, which must be that of the flipped word.
task automatic store_flip_run(inout job_t job, input int m, input int sweeps, input bit signal,
                              input store_elem_t elem, input bit field_v, input int after,
                              input int bit_index, input string what, input bit clear_after);
  rec_t bare;
  int index = store_index(elem);
  int first = 0;
  int found;
  int pos;
  int unsigned taken;
  bit cause_before;
  longint unsigned rise_before;
  int flips_before;
  logic [31:0] report;
  logic [31:0] status;
  store_event_t reference[$];

  reference = store_log[index];
  for (int p = 0; p < after && p < reference.size(); p++)
    if (reference[p].kind == StoreRead) first++;
  report = ej_dpi_store_flip(int'(field_v), elem.row, elem.col, m, sweeps, int'(signal), first,
                             found);
  what = $sformatf("%s, bit %0d", what, bit_index);
  if (found < 0) begin
    fail($sformatf("%s: the model finds the flip in no read (log %s)", what, store_log_text(index)));
    return;
  end
  if (report != store_fault_value(field_v, elem.bank, elem.word, int'(report[
      EJ_STORE_FAULT_PHASE_LSB+:EJ_MS_PHASE_W]))) begin
    fail($sformatf("%s: the model reports %h, not the flipped word", what, report));
    return;
  end
  pos = store_read_pos(index, found);
  if (pos < 0) begin
    fail($sformatf("%s: the log lacks read %0d (log %s)", what, found, store_log_text(index)));
    return;
  end
  $display("%s: found by read %0d of the word, report %h", what, found, report);

  job.tag = store_tag++;
  place_job(job, 1'b0);
  bare_record(bare, job.tag, EJ_CODE_STORE_ERROR);
  sb.expect_record(bare, $sformatf("%s, tag %h", what, job.tag));
  reg_read(EJ_REG_IRQ_STATUS, status);
  cause_before = status[EJ_IRQ_STORE_FAULT];
  store_log_clear();
  store_flips.delete();
  store_arm_flip(elem.bank, elem.word, after, bit_index);
  flips_before  = store_flip_total();
  rise_before   = store_irq_rise_at;
  store_logging = 1'b1;
  doorbell(1'b0);
  collect(1, 4_000_000, taken);
  store_logging = 1'b0;

  if (!store_flips[0].done || store_flip_total() != flips_before + 1) begin
    fail($sformatf("%s: the flip never landed", what));
    return;
  end
  if (store_log[index].size() <= pos) begin
    fail($sformatf(
         "%s: the job ended before the read that finds the flip (log %s)",
         what,
         store_log_text(
             index
         )
         ));
    return;
  end
  for (int p = 0; p <= pos; p++)
    if (store_log[index][p].kind != reference[p].kind) begin
      fail($sformatf("%s: the store schedule differs from the first run at event %0d", what, p));
      break;
    end
  if (!cause_before) store_check_latency(what, rise_before, store_log[index][pos].at);
  store_expect_error(report, 1);
  store_check_regs(what, 1'b1);
  if (clear_after) store_clear(1'b1);
endtask

// Runs the job once to log the store, then again with one bit flipped right
// after the last write of its field before the read that the case aims at,
// or with late set right before that read. An A bit is found by the first
// read of its word after the flip, which can be a V read before the one
// aimed at.
task automatic store_flip_case(input int m, input int at, input bit last, input bit clear_after,
                               input bit late = 1'b0);
  job_t job;
  int k;
  int sweeps;
  int idx[16];
  int index;
  int reads;
  int reads_expected;
  int target;
  int pos;
  int flip_after;
  int bit_index;
  bit field_v = (at == AtVPass || at == AtSpectrum);
  bit signal;
  store_elem_t elem;
  string what;

  job = find_case(m, 1);
  store_reference(job, k, sweeps, idx);
  if (rec_code(job.expect_rec) != CodeOk || k == 0) begin
    fail($sformatf("M = %0d: the model gives code %0d and K %0d", m, rec_code(job.expect_rec), k
         ));
    return;
  end
  elem = store_pick(m, at, last, k, idx);
  index = store_index(elem);
  signal = store_is_signal(elem.col, k, idx);
  what = $sformatf("M = %0d, %s bit in the %s, %s", m, field_v ? "V" : "A", at_names[at],
                   store_elem_name(elem));
  if (late) what = {what, ", flipped right before its read"};
  reads = store_read_count(index);
  reads_expected = store_reads_expected(m, sweeps, signal);
  if (reads != reads_expected) begin
    fail($sformatf(
         "%s: %0d reads in %0d sweeps, the schedule gives %0d (log %s)",
         what,
         reads,
         sweeps,
         reads_expected,
         store_log_text(
             index
         )
         ));
    return;
  end
  case (at)
    AtPivot: target = 0;
    AtStep: target = store_read_apass(m, (sweeps - 1) * store_steps(m) + 1);
    AtVPass: target = store_read_apass(m, 0) + 1;
    AtOffNorm: target = store_read_offnorm(m, 0);
    default: target = reads - 1;
  endcase
  pos = store_read_pos(index, target);
  flip_after = store_write_before(index, pos, field_v ? StoreWriteV : StoreWriteA) + 1;
  if (flip_after == 0) begin
    fail($sformatf(
         "%s: no write of the field before read %0d (log %s)", what, target, store_log_text(index)));
    return;
  end
  if (late) flip_after = pos;
  bit_index = store_random_bit(field_v);

  // the parity bit alone, with the data intact, once for every M
  if (at == AtOffNorm && last) bit_index = EJ_MS_APAR_BIT;
  store_flip_run(job, m, sweeps, signal, elem, field_v, flip_after, bit_index, what, clear_after);
endtask

task automatic test_store_flip(input int m);
  job_t job;
  int k;
  int sweeps;
  int idx[16];
  watchdog_limit = 64'd12_000_000;
  store_env("cfg_default.hex");
  enable(1);
  for (int at = AtPivot; at <= AtSpectrum; at++) begin
    store_flip_case(m, at, 1'b0, 1'b1);
    store_flip_case(m, at, 1'b1, 1'b1);
  end

  // A flips that no V read reaches before the A pass and the off-norm pass
  store_flip_case(m, AtStep, 1'b0, 1'b1, 1'b1);
  store_flip_case(m, AtOffNorm, 1'b1, 1'b1, 1'b1);

  // the job after the last error
  job = find_case(m, 1);
  store_reference(job, k, sweeps, idx);
  store_check_regs("after the last flip", 1'b0);
endtask

// flipped bits that no read checks

// a flip right after a read of the word whose next event is a write of the field
function automatic int store_flip_before_rewrite(int index, int read, int kind, string what);
  int pos = store_read_pos(index, read);
  if (pos < 0 || pos + 1 >= store_log[index].size() ||
    (store_log[index][pos+1].kind & kind) == 0) begin
    fail($sformatf(
         "%s: read %0d is not followed by a write of the field (log %s)",
         what,
         read,
         store_log_text(
             index
         )
         ));
    return -1;
  end
  return pos + 1;
endfunction

// Elements at index M or above: their flips land after the last write before
// the first read of their word, or at once when the job never writes them.
task automatic store_flip_unused(input int m, input store_elem_t cells[$], input bit fields[$]);
  foreach (cells[c]) begin
    int index = store_index(cells[c]);
    int first = store_read_pos(index, 0);
    int after = (first < 0) ? 0 : store_write_before(index, first, StoreWriteA | StoreWriteV) + 1;
    $display("M = %0d, %s: %0d reads, %0d writes in the job", m, store_elem_name(cells[c]),
             store_read_count(index), store_log[index].size() - store_read_count(index));
    if (cells[c].row < m && cells[c].col < m) fail("an element below M among the unused ones");
    store_arm_flip(cells[c].bank, cells[c].word, after, store_random_bit(fields[c]));
  end
endtask

function automatic void store_add_cell(ref store_elem_t cells[$], ref bit fields[$],
                                       input int row, input int col, input bit field_v);
  cells.push_back(store_elem(row, col));
  fields.push_back(field_v);
endfunction

task automatic test_store_unread();
  job_t job;
  int k;
  int sweeps;
  int idx[16];
  int after;
  int a_after;
  int last;
  int spare;
  store_elem_t elem;
  store_elem_t other;
  store_elem_t cells[$];
  bit fields[$];

  watchdog_limit = 64'd8_000_000;
  store_env("cfg_default.hex");
  enable(1);

  // rewritten before the next read: A after its read in the A pass of step
  // 1, V after its read in the V pass of step 0
  job = find_case(16, 1);
  store_reference(job, k, sweeps, idx);
  elem = store_elem(0, 0);
  after = store_flip_before_rewrite(store_index(elem), store_read_apass(16, 1), StoreWriteA,
                                    "A between its read and write");
  other = store_pick(16, AtVPass, 1'b1, k, idx);
  last = store_flip_before_rewrite(store_index(other), store_read_apass(16, 0) + 1, StoreWriteV,
                                   "V between its read and write");
  if (after > 0) store_arm_flip(elem.bank, elem.word, after, store_random_bit(1'b0));
  if (last > 0) store_arm_flip(other.bank, other.word, last, store_random_bit(1'b1));
  store_log_clear();
  store_clean_run(job, "M = 16, flips between a read and the write of the same step");

  // before the covariance pass, and beyond M at odd M with the phantom's row
  job = find_case(5, 1);
  store_reference(job, k, sweeps, idx);
  store_arm_flip(0, 0, 0, store_random_bit(1'b0));
  store_arm_flip(0, 0, 0, store_random_bit(1'b1));
  cells.delete();
  fields.delete();
  store_add_cell(cells, fields, 0, 5, 1'b0);
  store_add_cell(cells, fields, 0, 7, 1'b1);
  store_add_cell(cells, fields, 5, 0, 1'b0);
  store_add_cell(cells, fields, 5, 4, 1'b1);
  store_flip_unused(5, cells, fields);
  store_log_clear();
  store_clean_run(job, "M = 5, flips before the covariance pass and beyond M");

  job = find_case(12, 1);
  store_reference(job, k, sweeps, idx);
  cells.delete();
  fields.delete();
  store_add_cell(cells, fields, 0, 12, 1'b0);
  store_add_cell(cells, fields, 3, 14, 1'b1);
  store_add_cell(cells, fields, 11, 15, 1'b0);
  store_flip_unused(12, cells, fields);
  store_log_clear();
  store_clean_run(job, "M = 12, flips in elements 12 to 15");

  // After the last off-norm pass: V of a signal column after the spectrum
  // has read it and V of a column that the spectrum never reads go unread.
  // A of that signal column is then flipped before the spectrum's read, which
  // checks A's bit too and must end the job.
  for (int m = 4; m <= 16; m += 12) begin
    string what = $sformatf("M = %0d, flips after the last off-norm pass", m);
    job = find_case(m, 1);
    store_reference(job, k, sweeps, idx);
    elem  = store_elem(0, idx[0]);
    after = store_read_pos(store_index(elem), store_read_offnorm(m, sweeps - 1)) + 1;
    last  = store_read_pos(store_index(elem), store_read_offnorm(m, sweeps - 1) + 1) + 1;
    a_after = after;
    if (after == 0 || last == 0)
      fail($sformatf(
           "%s: %s lacks its last off-norm or spectrum read (log %s)",
           what,
           store_elem_name(
               elem
           ),
           store_log_text(
               store_index(elem)
           )
           ));
    else store_arm_flip(elem.bank, elem.word, last, store_random_bit(1'b1));
    spare = -1;
    for (int col = m - 1; col >= 0 && spare < 0; col--)
    if (!store_is_signal(col, k, idx)) spare = col;
    if (spare < 0) fail($sformatf("%s: every column is a signal column", what));
    else begin
      other = store_elem(m - 1, spare);
      after = store_read_pos(store_index(other), store_read_offnorm(m, sweeps - 1)) + 1;
      if (after == 0 || after != store_log[store_index(other)].size())
        fail($sformatf(
             "%s: %s is read after the last off-norm pass (log %s)",
             what,
             store_elem_name(
                 other
             ),
             store_log_text(
                 store_index(other)
             )
             ));
      store_arm_flip(other.bank, other.word, after, store_random_bit(1'b1));
    end
    if (m == 4) begin
      cells.delete();
      fields.delete();
      store_add_cell(cells, fields, 1, 4, 1'b0);
      store_add_cell(cells, fields, 3, 7, 1'b1);
      store_flip_unused(4, cells, fields);
    end
    store_log_clear();
    store_clean_run(job, what);

    store_reference(job, k, sweeps, idx);
    if (a_after > 0)
      store_flip_run(job, m, sweeps, 1'b1, elem, 1'b0, a_after, store_random_bit(1'b0), $sformatf(
                     "M = %0d, A of %s flipped after the last off-norm pass", m, store_elem_name(elem)
                     ), 1'b1);
  end
endtask

// injection

// Sets STORE_INJECT while the engine is disabled and idle, then enables it.
task automatic store_set_inject(input logic [31:0] bits);
  enable(0);
  wait_idle(2_000_000);
  reg_write_expect(EJ_REG_STORE_INJECT, bits, 1'b0);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, bits, "STORE_INJECT after its write");
  enable(1);
endtask

// A computed job that takes the injection and ends STORE_ERROR, reported at
// bank 0 and word 0 with one count for every half-row read of the pass.
task automatic store_inject_job(input int m, input logic [31:0] bits, input bit clear_after);
  job_t job;
  rec_t bare;
  int unsigned taken;
  bit field_v = !bits[EJ_STORE_INJECT_A];
  bit cause_before;
  longint unsigned rise_before;
  longint unsigned written;
  logic [31:0] status;
  string field = field_v ? "V" : "A";
  string what;

  if (bits == (InjectA | InjectV)) field = "A and V";
  what = $sformatf("inject %s at M = %0d", field, m);
  job = find_case(m, 1);
  job.tag = store_tag++;
  place_job(job, 1'b0);
  bare_record(bare, job.tag, EJ_CODE_STORE_ERROR);
  sb.expect_record(bare, what);
  reg_read(EJ_REG_IRQ_STATUS, status);
  cause_before = status[EJ_IRQ_STORE_FAULT];
  rise_before = store_irq_rise_at;
  written = cycle;
  doorbell(1'b0);
  collect(1, 4_000_000, taken);
  if (!cause_before) store_check_latency(what, rise_before, written);
  store_expect_error(store_fault_value(
                     field_v, 0, 0, field_v ? EJ_MS_PHASE_VPASS : EJ_MS_PHASE_APASS),
                     (m <= 8) ? m : 2 * m);
  store_check_regs(what, 1'b1);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, {what, ": STORE_INJECT after the job"});
  if (clear_after) store_clear(1'b0);
endtask

task automatic store_normal_job(input int m, input int variant, input string what);
  job_t jobs[$];
  job_t job = find_case(m, variant);
  job.tag = store_tag++;
  jobs.push_back(job);
  run_jobs(jobs, 1'b0, 4_000_000);
  store_check_regs(what, 1'b0);
endtask

task automatic test_store_inject();
  job_t job;
  job_t jobs[$];
  int unsigned taken;
  int sizes[4] = '{4, 5, 12, 16};
  bit in_cov;
  logic [31:0] status;

  watchdog_limit = 64'd8_000_000;
  store_env("cfg_default.hex");

  // each field alone, then the job after it
  foreach (sizes[i]) begin
    store_set_inject(InjectA);
    store_inject_job(sizes[i], InjectA, 1'b1);
    store_normal_job(sizes[i], 1, $sformatf("M = %0d after inject A", sizes[i]));
    store_set_inject(InjectV);
    store_inject_job(sizes[i], InjectV, 1'b1);
    store_normal_job(sizes[i], 1, $sformatf("M = %0d after inject V", sizes[i]));
  end

  // both fields: A is found first
  store_set_inject(InjectA | InjectV);
  store_inject_job(16, InjectA | InjectV, 1'b1);
  store_set_inject(InjectA | InjectV);
  store_inject_job(5, InjectA | InjectV, 1'b1);

  // a job with a zero trace takes the injection and never reads the store;
  // the smaller job after it reads rows with inverted parity beyond its M
  store_set_inject(InjectA | InjectV);
  job = find_case(16, 1);
  job.tag = store_tag++;
  fill_snap(job, 0, 0);
  jobs.delete();
  jobs.push_back(job);
  run_jobs(jobs, 1'b0, 4_000_000);
  if ((rec_flags(jobs[0].expect_rec) & FlagZeroSignal) == 0)
    fail("the all-zero job has no ZERO_SIGNAL flag in the model");
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, "STORE_INJECT after a ZERO_SIGNAL job");
  store_check_regs("after a ZERO_SIGNAL job with injection", 1'b0);
  store_normal_job(5, 1, "M = 5 after a ZERO_SIGNAL job with injection");
  store_normal_job(16, 1, "M = 16 after a ZERO_SIGNAL job with injection");

  // malformed and snapshot error jobs leave the injection pending
  store_set_inject(InjectV);
  job = find_case(12, 1);
  job.tag = store_tag++;
  job.m = 3;
  jobs.delete();
  jobs.push_back(job);
  run_jobs(jobs, 1'b0, 1_000_000);
  if (rec_code(jobs[0].expect_rec) != CodeMalformed) fail("the model does not give MALFORMED");
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, InjectV, "STORE_INJECT after a MALFORMED job");
  job = find_case(12, 1);
  job.tag = store_tag++;
  job.snap_addr = alloc_snap(4 * job.l);
  job.snap_err = 1'b1;
  u_mem.add_error(job.snap_addr, job.snap_addr + 16, EJ_AXI_RESP_SLVERR, 1, 0);
  jobs.delete();
  jobs.push_back(job);
  run_jobs(jobs, 1'b0, 1_000_000);
  u_mem.clear_errors();
  if (rec_code(jobs[0].expect_rec) != CodeSnapError) fail("the model does not give SNAP_ERROR");
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, InjectV, "STORE_INJECT after a SNAP_ERROR job");
  store_check_regs("after MALFORMED and SNAP_ERROR jobs with injection", 1'b0);
  store_inject_job(12, InjectV, 1'b1);
  store_normal_job(12, 1, "M = 12 after inject V");

  // an abort in the covariance pass uses the injection up
  store_set_inject(InjectA);
  enable(0);
  reg_write(EJ_REG_IRQ_ENABLE, IrqAbortDone);
  job = find_case(16, 1);
  job.tag = store_tag++;
  jobs.delete();
  jobs.push_back(job);
  land_abort("inject A, abort in cov", jobs, EvOwn, EJ_OWN_COV, 40, 0);
  in_cov = 1'b0;
  foreach (land_parts[i]) if (land_parts[i] == "cov") in_cov = 1'b1;
  if (!in_cov) fail($sformatf("the abort landed in %s, not in cov", join_parts(land_parts)));
  reg_write(EJ_REG_IRQ_ENABLE, IrqStoreFault);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, "STORE_INJECT after an abort in cov");
  store_check_regs("after an abort in cov with injection", 1'b0);
  store_normal_job(16, 1, "M = 16 after an abort in cov with injection");

  // writes refused while enabled, also with an injection pending, and while busy
  enable(0);
  wait_idle(1_000_000);
  reg_write_expect(EJ_REG_STORE_INJECT, InjectV, 1'b0);
  enable(1);
  reg_write_expect(EJ_REG_STORE_INJECT, 32'h0, 1'b1);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, InjectV, "STORE_INJECT after a refused write");
  reg_write_expect(EJ_REG_STORE_INJECT, InjectA | InjectV, 1'b1);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, InjectV, "STORE_INJECT after a refused write");
  enable(0);
  reg_write_expect(EJ_REG_STORE_INJECT, 32'h0, 1'b0);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, "STORE_INJECT cleared while disabled");
  enable(1);
  job = find_case(16, 1);
  job.tag = store_tag++;
  submit(job, 1'b0);
  do reg_read(EJ_REG_STATUS, status); while (!status[EJ_STATUS_BUSY]);
  reg_write_expect(EJ_REG_STORE_INJECT, InjectA, 1'b1);
  enable(0);
  reg_read(EJ_REG_STATUS, status);
  if (!status[EJ_STATUS_BUSY]) fail("the job finished before the write while busy");
  reg_write_expect(EJ_REG_STORE_INJECT, InjectA, 1'b1);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, "STORE_INJECT after writes while busy");
  collect(1, 4_000_000, taken);
  store_check_regs("after writes of STORE_INJECT while busy", 1'b0);
endtask

// random initial state

// Checks that the banks came out of power-up with nonzero words, then writes
// a different random word of wrong A parity into every word, so that any
// check of an element the job has not written fires. Verilator gives every
// word of one macro the same random value at power-up, which alone would
// leave some banks with good parity in every word.
task automatic store_scramble();
  int bad = 0;
  int zero = 0;
  int repeated = 0;
  logic [EJ_MS_WORD_W-1:0] word;
  for (int b = 0; b < EJ_BANKS; b++) begin
    for (int w = 0; w < EJ_BANK_DEPTH; w++) begin
      word = store_peek(b, w);
      if (word == '0) zero++;
      if (w > 0 && word == store_peek(b, 0)) repeated++;
      if (word[EJ_MS_APAR_BIT] != ^{word[EJ_A_W-1:0], EJ_BANK_ADDR_W'(w)}) bad++;
    end
  end
  $display(
      "store at power-up: %0d of %0d words zero, %0d equal to word 0 of their bank, %0d with wrong A parity",
      zero, StoreWords, repeated, bad);
  if (zero == StoreWords) fail("the store banks are all zero at power-up");
  for (int b = 0; b < EJ_BANKS; b++) begin
    for (int w = 0; w < EJ_BANK_DEPTH; w++) begin
      word = {tb_rand(), tb_rand()};
      word[EJ_MS_APAR_BIT] = ~^{word[EJ_A_W-1:0], EJ_BANK_ADDR_W'(w)};
      store_poke(b, w, word);
    end
  end
endtask

task automatic test_store_power_up();
  job_t jobs[$];
  watchdog_limit = 64'd12_000_000;
  store_env("cfg_cal.hex");
  store_scramble();
  enable(1);
  for (int m = 4; m <= 16; m++) begin
    job_t job = find_case(m, 2);
    job.tag = store_tag++;
    jobs.push_back(job);
  end
  for (int m = 5; m <= 15; m += 2) begin
    job_t job = find_case(m, 1);
    job.tag = store_tag++;
    jobs.push_back(job);
  end
  run_jobs(jobs, 1'b0, 8_000_000);
  store_check_regs("after jobs at every M from random state", 1'b0);
endtask

// register rules

task automatic test_store_rules();
  job_t job;
  int k;
  int sweeps;
  int idx[16];
  int pos;
  int unsigned taken;
  rec_t bare;
  store_elem_t low;
  store_elem_t high;
  logic [31:0] first_report;

  watchdog_limit = 64'd8_000_000;
  store_env("cfg_default.hex");
  enable(1);

  // two errors in a row: the first report is kept and both are counted
  store_flip_case(4, AtPivot, 1'b0, 1'b0);
  first_report = store_fault_shadow;
  store_flip_case(5, AtVPass, 1'b1, 1'b0);
  if (store_count_shadow != 2 || store_fault_shadow != first_report)
    fail("the expected state after two errors is not the first report and a count of 2");

  // VALID and the cause clear only on a written 1, the fields hold
  reg_write(EJ_REG_STORE_FAULT, 32'h0);
  reg_write(EJ_REG_STORE_FAULT, 32'hFFFF_FFFE);
  reg_write(EJ_REG_IRQ_STATUS, ~IrqStoreFault);
  store_check_regs("after writes of 0 to VALID and the cause", 1'b1);
  reg_write(EJ_REG_STORE_FAULT, 32'h1 << EJ_STORE_FAULT_VALID);
  store_fault_shadow[EJ_STORE_FAULT_VALID] = 1'b0;
  reg_check(EJ_REG_STORE_FAULT, 32'hFFFF_FFFF, first_report & ~32'h1,
            "STORE_FAULT fields after clearing VALID");
  reg_write(EJ_REG_IRQ_STATUS, IrqStoreFault);
  store_check_regs("after clearing VALID and the cause", 1'b0);

  // any write clears the count
  reg_write(EJ_REG_STORE_COUNT, 32'hFFFF_FFFF);
  store_count_shadow = 0;
  store_check_regs("after a write of all ones to STORE_COUNT", 1'b0);

  // a new error after the clear is reported
  store_set_inject(InjectV);
  store_inject_job(5, InjectV, 1'b0);
  reg_write(EJ_REG_STORE_COUNT, 32'h0000_005A);
  store_count_shadow = 0;
  store_check_regs("after a write of 0x5A to STORE_COUNT", 1'b1);
  store_clear(1'b1);

  // two banks in error in one read: the lower bank is reported
  job = find_case(16, 1);
  store_reference(job, k, sweeps, idx);
  low  = store_elem(0, 2);
  high = store_elem(0, 6);
  pos  = store_read_pos(store_index(low), 0);
  store_arm_flip(low.bank, low.word, store_write_before(store_index(low), pos, StoreWriteA) + 1,
                 store_random_bit(1'b0));
  pos = store_read_pos(store_index(high), 0);
  store_arm_flip(high.bank, high.word, store_write_before(store_index(high), pos, StoreWriteA
                 ) + 1, store_random_bit(1'b0));
  store_log_clear();
  job.tag = store_tag++;
  place_job(job, 1'b0);
  bare_record(bare, job.tag, EJ_CODE_STORE_ERROR);
  sb.expect_record(bare, "two banks in error in one read");
  store_logging = 1'b1;
  doorbell(1'b0);
  collect(1, 4_000_000, taken);
  store_logging = 1'b0;
  store_expect_error(store_fault_value(1'b0, low.bank, low.word, EJ_MS_PHASE_APASS), 1);
  store_check_regs("two banks in error in one read", 1'b1);
  store_clear(1'b1);

  // the count saturates at 255
  for (int n = 0; n < 9; n++) begin
    store_set_inject(InjectA);
    store_inject_job(16, InjectA, 1'b0);
  end
  store_clear(1'b1);
  store_normal_job(16, 1, "M = 16 after the saturated count");
endtask

// a parity error and an abort in one job

// ABORT is written when the armed event is seen, and the job must still end
// STORE_ERROR
task automatic store_abort_job(inout job_t job, input string what,
                               output longint unsigned rise_before);
  int unsigned taken;
  longint unsigned took;
  rec_t bare;
  job.tag = store_tag++;
  place_job(job, 1'b0);
  bare_record(bare, job.tag, EJ_CODE_STORE_ERROR);
  sb.expect_record(bare, what);
  rise_before = store_irq_rise_at;
  store_trigger_go = 1'b0;
  store_trigger_armed = 1'b1;
  store_logging = 1'b1;
  doorbell(1'b0);
  wait (store_trigger_go);
  reg_write(EJ_REG_CTRL, CtrlEnable | CtrlAbort);
  wait_abort_done(100_000, took);
  collect(1, 1_000_000, taken);
  store_logging = 1'b0;
  enable(1);
endtask

task automatic test_store_abort();
  job_t job;
  int k;
  int sweeps;
  int idx[16];
  int index;
  int pos;
  int first_pos;
  int last_pos;
  int found;
  logic [31:0] report;
  longint unsigned first_at;
  longint unsigned last_at;
  longint unsigned start;
  longint unsigned rise_before;
  store_elem_t first;
  store_elem_t last;
  store_elem_t elem;

  watchdog_limit = 64'd8_000_000;
  store_env("cfg_default.hex");
  reg_write(EJ_REG_IRQ_ENABLE, IrqStoreFault | IrqAbortDone);

  // injected A found in the first A pass, ABORT written after its first read
  store_set_inject(InjectA);
  job = find_case(16, 1);
  store_log_clear();
  store_flips.delete();
  store_trigger_bank = -1;
  start = cycle;
  store_abort_job(job, "inject A, ABORT in the first A pass", rise_before);
  store_check_latency("inject A, ABORT in the first A pass", rise_before, start);
  store_expect_error(store_fault_value(1'b0, 0, 0, EJ_MS_PHASE_APASS), 32);
  reg_check(EJ_REG_STORE_FAULT, 32'hFFFF_FFFF, store_fault_shadow,
            "inject A and abort: STORE_FAULT");
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, "inject A and abort: STORE_INJECT");
  reg_write(EJ_REG_STORE_FAULT, 32'h1);
  reg_write(EJ_REG_STORE_COUNT, 32'h0);
  reg_write(EJ_REG_IRQ_STATUS, IrqStoreFault);
  store_fault_shadow[EJ_STORE_FAULT_VALID] = 1'b0;
  store_count_shadow = 0;

  // A flipped A bit read late in the A pass of step 1, with ABORT written
  // after the first A read of that step and then after the flipped read. The
  // bit is flipped right before that read, because the V pass of step 0
  // would find it after the A write.
  job = find_case(16, 1);
  store_reference(job, k, sweeps, idx);
  first_at = 0;
  last_at  = 0;
  for (int i = 0; i < 16; i++) begin
    for (int j = 0; j < 16; j++) begin
      elem  = store_elem(i, j);
      index = store_index(elem);
      pos   = store_read_pos(index, store_read_apass(16, 1));
      if (pos < 0) begin
        fail($sformatf("%s has no read in step 1", store_elem_name(elem)));
        return;
      end
      if (first_at == 0 || store_log[index][pos].at < first_at) begin
        first_at = store_log[index][pos].at;
        first = elem;
        first_pos = pos;
      end
      if (store_log[index][pos].at > last_at) begin
        last_at = store_log[index][pos].at;
        last = elem;
        last_pos = pos;
      end
    end
  end
  $display("step 1 A reads from cycle %0d (%s) to %0d (%s)", first_at, store_elem_name(first),
           last_at, store_elem_name(last));
  if (last_at - first_at < 8) begin
    fail("the A pass of step 1 is too short to land ABORT before its last read");
    return;
  end
  index  = store_index(last);
  report = ej_dpi_store_flip(0, last.row, last.col, 16, sweeps, int'(store_is_signal(
                             last.col, k, idx)), store_read_apass(16, 1), found);
  if (found != store_read_apass(16, 1)) begin
    fail($sformatf("the model finds the flip of %s in read %0d, not in step 1",
                   store_elem_name(last), found));
    return;
  end
  for (int variant = 0; variant < 2; variant++) begin
    string what = "ABORT after the flipped read in one step";
    if (variant == 0) what = "ABORT before the flipped read in one step";
    store_log_clear();
    store_flips.delete();
    store_arm_flip(last.bank, last.word, last_pos, store_random_bit(1'b0));
    store_trigger_bank  = variant == 0 ? first.bank : last.bank;
    store_trigger_word  = variant == 0 ? first.word : last.word;
    store_trigger_after = (variant == 0 ? first_pos : last_pos) + 1;
    store_abort_job(job, what, rise_before);
    if (store_log[index].size() <= last_pos) begin
      fail($sformatf("%s: the flipped word was not read", what));
      return;
    end
    store_check_latency(what, rise_before, store_log[index][last_pos].at);
    store_expect_error(report, 1);
    store_check_regs(what, 1'b1);
    store_clear(1'b1);
  end
  store_normal_job(16, 1, "M = 16 after the aborts");
endtask

// a parity error in the cycle of a clearing write

// One outcome of a clearing write: the register written, the cycle in which
// the write completed after the first read of the job, and the registers read
// once the job has ended.
typedef struct {
  int kind;
  longint unsigned write_at;
  logic [31:0] fault;
  logic [31:0] count;
  logic [31:0] cause;
} store_race_t;

localparam int RaceCount = 0;
localparam int RaceValid = 1;
localparam int RaceCause = 2;

task automatic store_race_run(input int kind, input int delay, output store_race_t outcome);
  job_t job;
  rec_t bare;
  int unsigned taken;
  logic [31:0] status;
  store_set_inject(InjectA);
  job = find_case(4, 1);
  job.tag = store_tag++;
  place_job(job, 1'b0);
  bare_record(bare, job.tag, EJ_CODE_STORE_ERROR);
  sb.expect_record(bare, $sformatf("clearing write %0d at +%0d", kind, delay));
  store_log_clear();
  store_flips.delete();
  store_trigger_bank = -1;
  store_trigger_go = 1'b0;
  store_trigger_armed = 1'b1;
  store_logging = 1'b1;
  doorbell(1'b0);
  wait (store_trigger_go);

  // the trigger is seen at a falling edge and the driver starts at the next
  // one, so a delay of one cycle takes two rising edges
  if (delay > 0) idle_cycles(delay + 1);
  case (kind)
    RaceCount: reg_write(EJ_REG_STORE_COUNT, 32'h0);
    RaceValid: reg_write(EJ_REG_STORE_FAULT, 32'h1 << EJ_STORE_FAULT_VALID);
    default:   reg_write(EJ_REG_IRQ_STATUS, IrqStoreFault);
  endcase
  @(negedge clk);
  outcome.kind = kind;
  outcome.write_at = store_done_at - store_trigger_at;
  collect(1, 1_000_000, taken);
  store_logging = 1'b0;
  reg_read(EJ_REG_STORE_FAULT, outcome.fault);
  reg_read(EJ_REG_STORE_COUNT, outcome.count);
  reg_read(EJ_REG_IRQ_STATUS, status);
  outcome.cause = status & IrqStoreFault;
  reg_write(EJ_REG_STORE_FAULT, 32'h1 << EJ_STORE_FAULT_VALID);
  reg_write(EJ_REG_STORE_COUNT, 32'h0);
  reg_write(EJ_REG_IRQ_STATUS, IrqStoreFault);
endtask

// An injected M = 4 job finds an error in each of its four row reads. The
// count after a STORE_COUNT write must be the number of errors in and after
// the cycle of the write, a VALID clear must leave the report of the first of
// them (or VALID clear with the fields of the job's first error), and a cause
// clear must leave the cause set if there is one. The three registers must
// agree at every delay, which they can only do if an error in the cycle of
// the write wins in each of them.
task automatic test_store_race();
  store_race_t outcomes[3][$];
  int rows[$];
  longint unsigned read_at[$];
  logic [31:0] reports[$];
  int errors;
  int unsigned count;
  int unsigned seen[$];
  bit counted_none = 1'b0;
  localparam int Delays = 24;

  watchdog_limit = 64'd8_000_000;
  store_env("cfg_default.hex");

  // the order of the row reads in the first A pass
  begin
    store_race_t outcome;
    store_race_run(RaceCause, Delays, outcome);
  end
  for (int row = 0; row < 4; row++) begin
    int index = store_index(store_elem(row, 0));
    int pos = store_read_pos(index, 0);
    if (pos < 0) begin
      fail($sformatf("row %0d is not read by the injected job", row));
      return;
    end
    read_at.push_back(store_log[index][pos].at);
    rows.push_back(row);
  end
  for (int n = 0; n < 4; n++)
    for (int p = n + 1; p < 4; p++)
      if (read_at[p] < read_at[n]) begin
        longint unsigned at = read_at[n];
        int row = rows[n];
        read_at[n] = read_at[p];
        rows[n] = rows[p];
        read_at[p] = at;
        rows[p] = row;
      end
  foreach (rows[n])
    reports.push_back(store_fault_value(1'b0, rows[n], 2 * rows[n], EJ_MS_PHASE_APASS));
  errors = reports.size();

  for (int delay = 0; delay < Delays; delay++) begin
    for (int kind = RaceCount; kind <= RaceCause; kind++) begin
      store_race_t outcome;
      store_race_run(kind, delay, outcome);
      outcomes[kind].push_back(outcome);
    end
  end

  for (int d = 0; d < Delays; d++) begin
    string what = $sformatf("clearing write at +%0d", outcomes[RaceCount][d].write_at);
    count = outcomes[RaceCount][d].count;
    if (outcomes[RaceValid][d].write_at != outcomes[RaceCount][d].write_at ||
      outcomes[RaceCause][d].write_at != outcomes[RaceCount][d].write_at) begin
      fail($sformatf("%s: the writes of one delay completed in different cycles", what));
      continue;
    end
    if (d > 0 && outcomes[RaceCount][d].write_at != outcomes[RaceCount][d-1].write_at + 1)
      fail($sformatf(
           "%s: one more cycle of delay moved the write by %0d cycles",
           what,
           outcomes[RaceCount][d].write_at - outcomes[RaceCount][d-1].write_at
           ));
    if (count > errors || (d > 0 && (count > outcomes[RaceCount][d-1].count ||
                                   count + 1 < outcomes[RaceCount][d-1].count))) begin
      fail($sformatf(
           "%s: STORE_COUNT %0d after %0d one cycle earlier",
           what,
           count,
           d > 0 ? outcomes[RaceCount][d-1].count : 32'(errors)
           ));
      continue;
    end
    if (d == 0 || count != outcomes[RaceCount][d-1].count) seen.push_back(count);
    if (count == 0) counted_none = 1'b1;
    if (count != 0) begin
      if (outcomes[RaceValid][d].fault !== reports[errors-count])
        fail($sformatf(
             "%s: STORE_FAULT %h with %0d errors counted, expected %h",
             what,
             outcomes[RaceValid][d].fault,
             count,
             reports[errors-count]
             ));
      if (outcomes[RaceCause][d].cause !== IrqStoreFault)
        fail($sformatf("%s: cause clear with %0d errors counted", what, count));
    end else begin
      if (outcomes[RaceValid][d].fault !== (reports[0] & ~32'h1))
        fail($sformatf(
             "%s: STORE_FAULT %h with no error counted, expected %h",
             what,
             outcomes[RaceValid][d].fault,
             reports[0] & ~32'h1
             ));
      if (outcomes[RaceCause][d].cause !== 0)
        fail($sformatf("%s: cause set with no error counted", what));
    end
    $display("%s: count %0d, STORE_FAULT %h, cause %0d", what, count,
             outcomes[RaceValid][d].fault, outcomes[RaceCause][d].cause != 0);
  end
  if (seen.size() < errors || !counted_none)
    fail("the clearing writes did not sweep over the errors of the first A pass");
endtask

// reset

// Reads the parity registers after a reset that came while they held an
// error, the first with its setup phase in the first cycle after reset, each
// without wait states.
task automatic store_reset_reads(input logic [EJ_APB_ADDR_W-1:0] order[4], input string what);
  logic [31:0] value;
  logic err;
  store_set_inject(InjectA);
  store_inject_job(4, InjectA, 1'b0);
  enable(0);
  wait_idle(1_000_000);
  reg_write(EJ_REG_STORE_INJECT, InjectA | InjectV);
  reg_check(EJ_REG_STORE_FAULT, 32'h1, 32'h1, {what, ": VALID before the reset"});

  #(HalfPeriod / 3);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  #(HalfPeriod / 2);
  rst_n = 1'b1;
  reset_shadow();
  sb.pending.delete();
  b_okay  = 0;
  b_error = 0;
  @(posedge clk);
  @(posedge clk);
  foreach (order[i]) begin
    apb(1'b0, order[i], '0, 4'h0, 3'b000, value, err);
    @(negedge clk);
    if (err || value !== 0)
      fail(
          $sformatf(
          "%s: read of %h after reset: PSLVERR %b data %h, expected 0", what, order[i], err, value
          ));
    if (store_done_at != store_setup_at + 1)
      fail($sformatf(
           "%s: read of %h took %0d wait states",
           what,
           order[i],
           store_done_at - store_setup_at - 1
           ));
    if (i == 0 && store_setup_at != store_rst_rise_at + 2)
      fail($sformatf(
           "%s: setup phase %0d edges after rst_n rose, expected 3",
           what,
           store_setup_at - store_rst_rise_at + 1
           ));
  end
  store_fault_shadow = '0;
  store_count_shadow = 0;
  if (irq) fail($sformatf("%s: irq high after reset", what));
  restart_env();
  reg_write(EJ_REG_IRQ_ENABLE, IrqStoreFault);
endtask

task automatic test_store_reset();
  logic [EJ_APB_ADDR_W-1:0] orders[3][4] = '{
      '{EJ_REG_STORE_FAULT, EJ_REG_STORE_COUNT, EJ_REG_IRQ_STATUS, EJ_REG_STORE_INJECT},
      '{EJ_REG_STORE_COUNT, EJ_REG_IRQ_STATUS, EJ_REG_STORE_FAULT, EJ_REG_STORE_INJECT},
      '{EJ_REG_IRQ_STATUS, EJ_REG_STORE_FAULT, EJ_REG_STORE_COUNT, EJ_REG_STORE_INJECT}
  };
  watchdog_limit = 64'd4_000_000;
  store_env("cfg_default.hex");
  foreach (orders[n]) store_reset_reads(orders[n], $sformatf("reset %0d", n));
  enable(1);
  store_normal_job(4, 1, "M = 4 after the resets");
  store_set_inject(InjectV);
  store_inject_job(4, InjectV, 1'b1);
endtask

// injection into jobs of several snapshots

// model record of an injected job, and its report against the injection rules
task automatic store_model_inject(inout job_t job, input logic [31:0] bits, input string what,
                                  output logic [31:0] report, output int unsigned reads);
  desc_t desc = job.desc;
  snaps_t snaps = job_snaps(job);
  rec_t rec;
  int taken;
  int fault;
  int count;
  bit field_v = !bits[EJ_STORE_INJECT_A];
  ej_dpi_job_inject(cfg, desc, snaps, int'(job.urgent), int'(job.index), 0, 0, int'(bits), rec,
                    taken, fault, count);
  job.expect_rec = rec;
  report = store_fault_value(field_v, 0, 0, field_v ? EJ_MS_PHASE_VPASS : EJ_MS_PHASE_APASS);
  reads = (job.m <= 8) ? job.m : 2 * job.m;
  if (taken == 0) fail($sformatf("%s: the model does not take the injection", what));
  if (rec_code(rec) == CodeStoreError && (32'(fault) != report || count != int'(reads)))
    fail($sformatf(
         "%s: the model reports %h after %0d reads, the injection rules %h after %0d",
         what,
         fault,
         count,
         report,
         reads
         ));
endtask

// one injected job on its own, with the report and STORE_INJECT checked after it
task automatic store_doppler_inject(inout job_t job, input logic [31:0] bits, input bit set,
                                    input string what);
  logic [31:0] report;
  logic [31:0] status;
  int unsigned reads;
  int unsigned taken;
  bit cause_before;
  bit error;
  longint unsigned rise_before;
  longint unsigned written;

  if (set) store_set_inject(bits);
  else enable(1);
  job.tag = store_tag++;
  place_job(job, 1'b0);
  store_model_inject(job, bits, what, report, reads);
  error = rec_code(job.expect_rec) == CodeStoreError;
  sb.expect_record(job.expect_rec, what);
  reg_read(EJ_REG_IRQ_STATUS, status);
  cause_before = status[EJ_IRQ_STORE_FAULT];
  rise_before = store_irq_rise_at;
  written = cycle;
  doorbell(1'b0);
  collect(1, 4_000_000, taken);
  if (error) begin
    if (!cause_before) store_check_latency(what, rise_before, written);
    store_expect_error(report, reads);
  end
  store_check_regs(what, error);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, {what, ": STORE_INJECT after the job"});
  if (error) store_clear(1'b0);
endtask

task automatic store_doppler_clean(input job_t job, input string what);
  job_t jobs[$];
  job.tag = store_tag++;
  jobs.push_back(job);
  run_jobs(jobs, 1'b0, 4_000_000);
  store_check_regs(what, 1'b0);
endtask

// ABORT written at a snapshot change of cov, counted from the first
task automatic store_abort_at_switch(input job_t job, input int switch_count, input string what);
  rec_t bare;
  int switches = 0;
  int unsigned taken;
  longint unsigned took;
  longint unsigned start;

  job.tag = store_tag++;
  place_job(job, 1'b0);
  bare_record(bare, job.tag, CodeAborted);
  sb.expect_record(bare, what);
  doorbell(1'b0);
  start = cycle;
  forever begin
    @(negedge clk);
    if (u_dut.u_cov.cov_snap_next_o) begin
      switches++;
      if (switches == switch_count) break;
    end
    if (cycle - start > 2_000_000) begin
      fail($sformatf("%s: cov never changed snapshot %0d times", what, switch_count));
      break;
    end
  end
  reg_write(EJ_REG_CTRL, CtrlEnable | CtrlAbort);
  wait_abort_done(100_000, took);
  collect(1, 1_000_000, taken);
  enable(1);
endtask

task automatic test_store_doppler();
  job_t job;
  job_t jobs[$];
  longint unsigned at;
  bit elsewhere;
  logic [31:0] value;
  logic [31:0] bits[3] = '{InjectA, InjectV, InjectA | InjectV};
  int shapes[5][4] = '{
      '{16, 32, 7, 128},
      '{4, 32, 7, -144},
      '{5, 9, 7, 4096},
      '{12, 20, 3, -4096},
      '{8, 8, 1, 32}
  };

  watchdog_limit = 64'd16_000_000;
  store_env("cfg_cal.hex");

  // each field and both at several sizes, each followed by a clean job
  foreach (shapes[s]) begin
    job = doppler_job(shapes[s][0], shapes[s][1], shapes[s][2], shapes[s][3], s);
    if (shapes[s][3] == 4096) job.snap_addr = alloc_split(job.nx, job.stride, job.nx, 2);
    store_doppler_inject(job, bits[s%3], 1'b1, $sformatf(
                         "inject %0d, %s", bits[s%3], doppler_name(job)));
    store_doppler_clean(doppler_job(shapes[s][0], shapes[s][1], 7, -128, s + 1), $sformatf(
                        "eight snapshots after inject %0d at M = %0d", bits[s%3], shapes[s][0]));
  end

  // pending over a snapshot error on the last snapshot and a malformed NX
  store_set_inject(InjectV);
  job = doppler_job(16, 32, 7, 128);
  at = snap_addr_of(job, 7) + 16 * 7;
  u_mem.add_error(at, at + 16, EJ_AXI_RESP_SLVERR, 1, 0, 1);
  job.snap_err = 1'b1;
  job.tag = store_tag++;
  jobs.delete();
  jobs.push_back(job);
  run_jobs(jobs, 1'b0, 1_000_000);
  if (rec_code(jobs[0].expect_rec) != CodeSnapError) fail("the model does not give SNAP_ERROR");
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, InjectV,
            "STORE_INJECT after an error on snapshot 7");
  job = raw_job(doppler_job(8, 16, 7, 64), 22, 8);
  job.tag = store_tag++;
  jobs.delete();
  jobs.push_back(job);
  run_jobs(jobs, 1'b0, 1_000_000);
  if (rec_code(jobs[0].expect_rec) != CodeMalformed) fail("the model does not give MALFORMED");
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, InjectV, "STORE_INJECT after NX 8");
  store_check_regs("after SNAP_ERROR and MALFORMED jobs of eight snapshots", 1'b0);
  job = doppler_job(14, 32, 7, -4112);
  store_doppler_inject(job, InjectV, 1'b0, "inject V kept over two failed jobs");

  // every snapshot zero takes the injection, the last alone non-zero does not skip it
  job = doppler_job(16, 32, 7, 128);
  for (int n = 0; n < 8; n++) fill_snaps(job, n, 0, 0);
  store_doppler_inject(job, InjectA | InjectV, 1'b1, "inject A and V, every snapshot zero");
  if (rec_code(job.expect_rec) != CodeOk || (rec_flags(job.expect_rec) & FlagZeroSignal) == 0)
    fail("the model gives no ZERO_SIGNAL record for eight zero snapshots with injection");
  random_snap(job, 7, 3);
  store_doppler_inject(job, InjectA, 1'b1, "inject A, every snapshot zero but the last");
  store_doppler_clean(doppler_job(16, 32, 7, 128, 2), "eight snapshots after the zero jobs");

  // an abort in prep leaves the injection for the next job
  store_set_inject(InjectA);
  enable(0);
  reg_write(EJ_REG_IRQ_ENABLE, IrqAbortDone);
  job = doppler_job(16, 32, 7, 128);
  job.tag = store_tag++;
  jobs.delete();
  jobs.push_back(job);
  land_abort("inject A, abort in prep of eight snapshots", jobs, EvOwn, EJ_OWN_PREP, 100, 0);
  elsewhere = 1'b0;
  foreach (land_parts[i]) if (land_parts[i] != "prep") elsewhere = 1'b1;
  reg_write(EJ_REG_IRQ_ENABLE, IrqStoreFault);
  reg_read(EJ_REG_STORE_INJECT, value);
  if (elsewhere)
    $display("abort meant for prep landed in %s, STORE_INJECT %h", join_parts(land_parts), value);
  else if (value != InjectA)
    fail($sformatf("STORE_INJECT reads %h after an abort in prep, expected %h", value, InjectA));
  store_check_regs("after an abort in prep with injection", 1'b0);
  if (value == InjectA) begin
    job = doppler_job(16, 32, 7, -128, 1);
    store_doppler_inject(job, InjectA, 1'b0, "inject A kept over an abort in prep");
  end

  // an abort at a change of snapshot in cov uses the injection up
  for (int switch_count = 1; switch_count <= 7; switch_count += 6) begin
    string what = $sformatf("inject V, abort at snapshot change %0d", switch_count);
    store_set_inject(InjectV);
    store_abort_at_switch(doppler_job(12, 32, 7, 4096, switch_count), switch_count, what);
    reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, {what, ": STORE_INJECT"});
    store_check_regs(what, 1'b0);
    store_doppler_clean(doppler_job(12, 32, 7, 4096, switch_count + 1), {
                        "eight snapshots after ", what});
  end
endtask

// a parity error while the next job prefetches its snapshots, then ABORT

// the number of bursts read at the end of each snapshot of a placed job
function automatic void snap_ends(input job_t job, input int offset, ref int ends[$]);
  int beats = (4 * int'(job.desc[12]) + 15) / 16;
  int total = offset;
  for (int n = 0; n <= desc_nx(job); n++) begin
    longint unsigned first = longint'(snap_at(job, n)) & (AddrSpan - 1);
    total += (beats > 256 - int'(first[11:4])) ? 2 : 1;
    ends.push_back(total);
  end
endfunction

task automatic store_prefetch_abort(input int variant, input int delay, output bit reading);
  job_t short_job;
  job_t long_job;
  job_t jobs[$];
  probe_t probes[$];
  longint unsigned want_addr[$];
  int unsigned want_len[$];
  int ends[$];
  logic [31:0] report;
  logic [31:0] bits;
  logic [31:0] value;
  int unsigned reads;
  int unsigned taken;
  int unsigned accepted;
  int unsigned from;
  int unsigned next = 0;
  int unsigned prod_start;
  longint unsigned rise_before;
  longint unsigned start;
  longint unsigned took;
  rec_t bare;
  string what;

  if (variant == 0) begin
    short_job = find_case(4, 1);
    short_job.l = 4;
    short_job.snap_addr = 0;
    bits = InjectA;
  end else begin
    short_job = doppler_job(4, 8, 7, -32, variant);
    bits = InjectV;
  end
  long_job = doppler_job(16, 32, 7, 4080);
  long_job.snap_addr = alloc_split(7, 4080, 2, 3);
  what = $sformatf("parity error of %s N %0d while the next job prefetches, ABORT at +%0d",
                   (variant == 0) ? "A" : "V", short_job.nx + 1, delay);

  store_set_inject(bits);
  u_mem.set_waits(32'h3C + delay, 92, 4);
  prod_start = nrm_prod;
  short_job.tag = store_tag++;
  place_job(short_job, 1'b0);
  store_model_inject(short_job, bits, what, report, reads);
  if (rec_code(short_job.expect_rec) != CodeStoreError)
    fail($sformatf("%s: the model gives code %0d", what, rec_code(short_job.expect_rec)));
  sb.expect_record(short_job.expect_rec, {what, ", injected job"});
  long_job.tag = store_tag++;
  place_job(long_job, 1'b0);

  from = u_mem.ar_count();
  rise_before = store_irq_rise_at;
  doorbell(1'b0);
  start = cycle;
  while (store_irq_rise_at == rise_before && cycle - start < 1_000_000) @(posedge clk);
  if (store_irq_rise_at == rise_before) begin
    fail($sformatf("%s: no STORE_FAULT interrupt", what));
    return;
  end
  repeat (delay) @(posedge clk);
  reg_write(EJ_REG_CTRL, CtrlEnable | CtrlAbort);
  reading = snap_out != 0;
  $display("%s: ABORT written %0d cycles after the interrupt, %0d snapshot bursts outstanding",
           what, cycle - store_irq_rise_at, snap_out);
  wait_abort_done(200_000, took);
  reg_read(EJ_REG_NRM_CONS, value);
  accepted = (value[9:0] + ring_size[RingNrm] - prod_start) % ring_size[RingNrm];
  if (accepted == 2) begin
    bare_record(bare, long_job.tag, CodeAborted);
    sb.expect_record(bare, {what, ", job fetched behind it"});
  end
  collect(accepted, 1_000_000, taken);

  // the bursts of the job behind stop at the end of a snapshot
  snap_bursts(short_job, want_addr, want_len);
  snap_ends(short_job, 0, ends);
  if (accepted == 2) begin
    snap_bursts(long_job, want_addr, want_len);
    snap_ends(long_job, ends[$], ends);
  end
  for (int unsigned n = from; n < u_mem.ar_count(); n++) begin
    longint unsigned addr = u_mem.ar_addr(n);
    if (is_desc_addr(addr)) continue;
    if (next >= want_addr.size() || addr != want_addr[next] || u_mem.ar_len(n) != want_len[next])
    begin
      fail($sformatf("%s: burst %0d at %h len %0d out of order", what, next, addr, u_mem.ar_len(n)
           ));
      break;
    end
    next++;
  end
  if (next < ends[0]) fail($sformatf("%s: the injected job read %0d of its bursts", what, next));
  else begin
    bit whole = 1'b0;
    foreach (ends[i]) if (ends[i] == next) whole = 1'b1;
    if (!whole) fail($sformatf("%s: the reads stopped after burst %0d, inside a snapshot", what, next));
  end
  $display("%s: %0d jobs accepted, %0d of %0d snapshot bursts read", what, accepted, next,
           want_addr.size());

  store_expect_error(report, reads);
  store_check_regs(what, 1'b1);
  reg_check(EJ_REG_STORE_INJECT, 32'hFFFF_FFFF, 0, {what, ": STORE_INJECT"});
  store_clear(1'b1);

  // the job left in the ring, then the same snapshots once more
  u_mem.set_waits(32'h77 + delay, 30, 4);
  enable(1);
  if (accepted < 2) begin
    sb.expect_record(long_job.expect_rec, {what, ", job left in the ring"});
    collect(1, 2_000_000, taken);
  end
  long_job.tag = store_tag++;
  add_job(probes, long_job, CodeOk, {what, ", after the abort"});
  add_job(probes, doppler_job(4, 8, 7, -32, variant + 1), CodeOk, {what, ", after the abort"});
  run_batch(probes, what);
  store_check_regs({what, ", after the abort"}, 1'b0);
endtask

task automatic test_store_prefetch_abort();
  int delays[3] = '{0, 12, 60};
  int landed = 0;
  bit reading;
  watchdog_limit = 64'd16_000_000;
  store_env("cfg_default.hex");
  for (int variant = 0; variant < 2; variant++)
    foreach (delays[i]) begin
      store_prefetch_abort(variant, delays[i], reading);
      if (reading) landed++;
    end
  if (landed == 0) fail("no ABORT landed while snapshot bursts were outstanding");
endtask
