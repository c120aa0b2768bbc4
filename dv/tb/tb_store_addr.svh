// matrix-store address fault tests, included in tb_top

typedef struct {
  int bank;
  int word;
  int other;
  int after;
  bit done;
  bit seen;
  longint unsigned at;
  logic [EJ_MS_WORD_W-1:0] addressed_value;
  logic [EJ_MS_WORD_W-1:0] other_value;
} store_misread_t;

store_misread_t store_misreads[$];

// macro access by bank

task automatic store_misread(input int bank, input int word, input int other);
  case (bank)
    0: u_dut.u_mstore.g_bank[0].u_ram.g_small.u_rf.misread(5'(word), 5'(other));
    1: u_dut.u_mstore.g_bank[1].u_ram.g_small.u_rf.misread(5'(word), 5'(other));
    2: u_dut.u_mstore.g_bank[2].u_ram.g_small.u_rf.misread(5'(word), 5'(other));
    3: u_dut.u_mstore.g_bank[3].u_ram.g_small.u_rf.misread(5'(word), 5'(other));
    4: u_dut.u_mstore.g_bank[4].u_ram.g_small.u_rf.misread(5'(word), 5'(other));
    5: u_dut.u_mstore.g_bank[5].u_ram.g_small.u_rf.misread(5'(word), 5'(other));
    6: u_dut.u_mstore.g_bank[6].u_ram.g_small.u_rf.misread(5'(word), 5'(other));
    default: u_dut.u_mstore.g_bank[7].u_ram.g_small.u_rf.misread(5'(word), 5'(other));
  endcase
endtask

function automatic int store_misread_count(input int bank);
  case (bank)
    0: return u_dut.u_mstore.g_bank[0].u_ram.g_small.u_rf.misread_count;
    1: return u_dut.u_mstore.g_bank[1].u_ram.g_small.u_rf.misread_count;
    2: return u_dut.u_mstore.g_bank[2].u_ram.g_small.u_rf.misread_count;
    3: return u_dut.u_mstore.g_bank[3].u_ram.g_small.u_rf.misread_count;
    4: return u_dut.u_mstore.g_bank[4].u_ram.g_small.u_rf.misread_count;
    5: return u_dut.u_mstore.g_bank[5].u_ram.g_small.u_rf.misread_count;
    6: return u_dut.u_mstore.g_bank[6].u_ram.g_small.u_rf.misread_count;
    default: return u_dut.u_mstore.g_bank[7].u_ram.g_small.u_rf.misread_count;
  endcase
endfunction

// the word that the next rising edge reads, or -1
function automatic int store_read_request(input int bank);
  case (bank)
    0: return u_dut.u_mstore.g_bank[0].u_ram.g_small.u_rf.ren_in ?
        int'(u_dut.u_mstore.g_bank[0].u_ram.g_small.u_rf.raddr_in) : -1;
    1: return u_dut.u_mstore.g_bank[1].u_ram.g_small.u_rf.ren_in ?
        int'(u_dut.u_mstore.g_bank[1].u_ram.g_small.u_rf.raddr_in) : -1;
    2: return u_dut.u_mstore.g_bank[2].u_ram.g_small.u_rf.ren_in ?
        int'(u_dut.u_mstore.g_bank[2].u_ram.g_small.u_rf.raddr_in) : -1;
    3: return u_dut.u_mstore.g_bank[3].u_ram.g_small.u_rf.ren_in ?
        int'(u_dut.u_mstore.g_bank[3].u_ram.g_small.u_rf.raddr_in) : -1;
    4: return u_dut.u_mstore.g_bank[4].u_ram.g_small.u_rf.ren_in ?
        int'(u_dut.u_mstore.g_bank[4].u_ram.g_small.u_rf.raddr_in) : -1;
    5: return u_dut.u_mstore.g_bank[5].u_ram.g_small.u_rf.ren_in ?
        int'(u_dut.u_mstore.g_bank[5].u_ram.g_small.u_rf.raddr_in) : -1;
    6: return u_dut.u_mstore.g_bank[6].u_ram.g_small.u_rf.ren_in ?
        int'(u_dut.u_mstore.g_bank[6].u_ram.g_small.u_rf.raddr_in) : -1;
    default: return u_dut.u_mstore.g_bank[7].u_ram.g_small.u_rf.ren_in ?
        int'(u_dut.u_mstore.g_bank[7].u_ram.g_small.u_rf.raddr_in) : -1;
  endcase
endfunction

// arming

// A misread is armed at the first falling edge at which event after - 1 of
// its word has been carried out, so the next read of the word is event after.
// The port watch logs the request of the same falling edge before or after
// this task, and an event logged at this edge still waits for its rising
// edge, which its time tells. Both words are taken from the macro at the
// falling edge before the read that serves the misread.
task automatic store_misread_watch();
  foreach (store_misreads[n]) begin
    int bank = store_misreads[n].bank;
    int index = bank * EJ_BANK_DEPTH + store_misreads[n].word;
    int after = store_misreads[n].after;
    if (!store_misreads[n].done && store_log[index].size() >= after &&
      (after == 0 || store_log[index][after-1].at < cycle)) begin
      store_misread(bank, store_misreads[n].word, store_misreads[n].other);
      store_misreads[n].done = 1'b1;
      store_misreads[n].at   = cycle;
    end
    if (store_misreads[n].done && !store_misreads[n].seen &&
      store_read_request(bank) == store_misreads[n].word) begin
      store_misreads[n].addressed_value = store_peek(bank, store_misreads[n].word);
      store_misreads[n].other_value = store_peek(bank, store_misreads[n].other);
      store_misreads[n].seen = 1'b1;
    end
  end
endtask

always @(negedge clk) begin
  if (rst_n && store_logging) store_misread_watch();
end

function automatic void store_arm_misread(int bank, int word, int other, int after);
  store_misread_t misread;
  misread.bank = bank;
  misread.word = word;
  misread.other = other;
  misread.after = after;
  misread.done = 1'b0;
  misread.seen = 1'b0;
  misread.at = 0;
  misread.addressed_value = '0;
  misread.other_value = '0;
  store_misreads.push_back(misread);
endfunction

// element helpers

// the element held in the same bank at the word whose address differs in flip
function automatic store_elem_t store_partner(store_elem_t elem, int flip);
  store_elem_t other;
  int word = elem.word ^ flip;
  other.bank = elem.bank;
  other.word = word;
  other.row  = word / 2;
  other.col  = 8 * (word % 2) + (elem.bank - other.row % 8 + 8) % 8;
  return other;
endfunction

function automatic bit store_in_job(store_elem_t elem, int m);
  return elem.row < m && elem.col < m;
endfunction

function automatic bit store_written_before(int index, longint unsigned at, int kind);
  foreach (store_log[index][p])
  if ((store_log[index][p].kind & kind) != 0 && store_log[index][p].at < at) return 1'b1;
  return 1'b0;
endfunction

function automatic bit store_parity(logic [EJ_MS_WORD_W-1:0] value, bit field_v);
  return field_v ? ^value[EJ_A_W+EJ_V_W-1:EJ_A_W] : ^value[EJ_A_W-1:0];
endfunction

// misreads that a read checks

// Runs the job once to log the store, then again with the read aimed at
// served from the word whose address differs in the bits of flip. The model
// gives the report, which must name the addressed word. A case whose report
// would depend on the V values of the two words is refused. A misread that
// the model does not catch must end with the model's record.
task automatic store_addr_case(input int m, input int at, input int step, input int row,
                               input int col, input int flip);
  job_t job;
  rec_t bare;
  int k;
  int sweeps;
  int idx[16];
  int index;
  int other_index;
  int reads;
  int target;
  int pos;
  int served_before;
  int flips_before;
  int unsigned taken;
  bit field_v = (at == AtVPass || at == AtSpectrum);
  bit signal;
  bit caught;
  int kind = field_v ? StoreWriteV : StoreWriteA;
  bit cause_before;
  bit found;
  longint unsigned rise_before;
  store_elem_t elem;
  store_elem_t other;
  store_event_t reference[$];
  logic [31:0] status;
  logic [31:0] report;
  string pass;
  string what;

  job = find_case(m, 1);
  store_reference(job, k, sweeps, idx);
  if (rec_code(job.expect_rec) != CodeOk || k == 0) begin
    fail($sformatf("M = %0d: the model gives code %0d and K %0d", m, rec_code(job.expect_rec), k
         ));
    return;
  end

  // the spectrum's element is taken in the first signal column whose partner is in the job
  if (at == AtSpectrum) begin
    found = 1'b0;
    for (int r = 0; r < m && !found; r++) begin
      for (int s = 0; s < k && !found; s++) begin
        elem  = store_elem((row + r) % m, idx[s]);
        other = store_partner(elem, flip);
        found = store_in_job(other, m);
      end
    end
    if (!found) begin
      fail($sformatf("M = %0d: no signal column has a partner word %0d away", m, flip));
      return;
    end
  end else begin
    elem  = store_elem(row, col);
    other = store_partner(elem, flip);
  end
  index = store_index(elem);
  other_index = store_index(other);
  case (at)
    AtPivot: pass = "first A pass";
    AtStep: pass = $sformatf("A pass of step %0d", step);
    AtVPass: pass = $sformatf("V pass of step %0d", step);
    default: pass = "spectrum";
  endcase
  what = $sformatf("M = %0d, %s read as word %0d in the %s", m, store_elem_name(elem),
                   other.word, pass);
  if (!store_in_job(elem, m) || !store_in_job(other, m)) begin
    fail($sformatf("%s: element (%0d, %0d) is outside the job", what, other.row, other.col));
    return;
  end

  // the read aimed at
  reads = store_read_count(index);
  signal = store_is_signal(elem.col, k, idx);
  case (at)
    AtPivot: target = 0;
    AtStep: target = store_read_apass(m, step);
    AtVPass: target = store_read_apass(m, step) + 1;
    default: target = reads - 1;
  endcase
  if (reads != store_reads_expected(m, sweeps, signal) ||
    step >= sweeps * store_steps(m)) begin
    fail($sformatf(
         "%s: %0d reads in %0d sweeps (log %s)", what, reads, sweeps, store_log_text(index)));
    return;
  end
  pos = store_read_pos(index, target);
  if (pos < 0 || store_write_before(index, pos, kind) < 0 ||
    !store_written_before(other_index, store_log[index][pos].at, kind)) begin
    fail($sformatf(
         "%s: read %0d or a write of both words before it is missing (logs %s and %s)",
         what,
         target,
         store_log_text(
             index
         ),
         store_log_text(
             other_index
         )
         ));
    return;
  end
  reference = store_log[index];
  report = ej_dpi_store_misread(elem.row, elem.col, other.word, m, sweeps, int'(signal), target, 0);
  caught = report != 0;
  if (caught && report != store_fault_value(report[EJ_STORE_FAULT_FIELD], elem.bank, elem.word,
      int'(report[EJ_STORE_FAULT_PHASE_LSB+:EJ_MS_PHASE_W]))) begin
    fail($sformatf("%s: the model reports %h, not the addressed word", what, report));
    return;
  end
  $display("%s: the model reports %h", what, report);

  // the same job with the misread
  job.tag = store_tag++;
  place_job(job, 1'b0);
  if (caught) begin
    bare_record(bare, job.tag, int'(EJ_CODE_STORE_ERROR));
    sb.expect_record(bare, $sformatf("%s, tag %h", what, job.tag));
  end else begin
    sb.expect_record(job.expect_rec, $sformatf("%s, tag %h", what, job.tag));
  end
  reg_read(EJ_REG_IRQ_STATUS, status);
  cause_before = status[EJ_IRQ_STORE_FAULT];
  store_log_clear();
  store_flips.delete();
  store_misreads.delete();
  store_arm_misread(elem.bank, elem.word, other.word, pos);
  flips_before  = store_flip_total();
  served_before = store_misread_count(elem.bank);
  rise_before   = store_irq_rise_at;
  store_logging = 1'b1;
  doorbell(1'b0);
  collect(1, 4_000_000, taken);
  store_logging = 1'b0;

  if (!store_misreads[0].done || store_flip_total() != flips_before + 1) begin
    fail($sformatf("%s: the misread was never armed", what));
    return;
  end
  if (!store_misreads[0].seen) fail($sformatf("%s: the word was not read after arming", what));
  if (store_misread_count(elem.bank) != served_before + 1)
    fail($sformatf(
         "%s: bank %0d served %0d misreads",
         what,
         elem.bank,
         store_misread_count(
             elem.bank
         ) - served_before
         ));
  if (store_log[index].size() <= pos) begin
    fail($sformatf(
         "%s: the job ended before the read it aims at (log %s)", what, store_log_text(index)));
    return;
  end
  for (int p = 0; p <= pos; p++)
    if (store_log[index][p].kind != reference[p].kind) begin
      fail($sformatf("%s: the store schedule differs from the first run at event %0d", what, p));
      break;
    end
  $display("%s: parity of the data %0d as addressed, %0d as served", what,
           store_parity(store_misreads[0].addressed_value, field_v),
           store_parity(store_misreads[0].other_value, field_v));
  if (ej_dpi_store_misread(
          elem.row,
          elem.col,
          other.word,
          m,
          sweeps,
          int'(signal),
          target,
          int'(store_parity(
              store_misreads[0].addressed_value, 1'b1
          ) != store_parity(
              store_misreads[0].other_value, 1'b1
          ))
      ) != report)
    fail($sformatf("%s: the report depends on the V values of the two words", what));

  if (!caught) begin
    // the job can only match the model if both words hold the same A code
    if (field_v || store_misreads[0].addressed_value[EJ_A_W-1:0] !==
        store_misreads[0].other_value[EJ_A_W-1:0])
      fail($sformatf(
           "%s: A reads %h as addressed and %h as served, not one symmetric pair",
           what,
           store_misreads[0].addressed_value[EJ_A_W-1:0],
           store_misreads[0].other_value[EJ_A_W-1:0]
           ));
    store_check_regs(what, 1'b0);
    return;
  end
  if (!cause_before) store_check_latency(what, rise_before, store_log[index][pos].at);
  store_expect_error(report, 1);
  store_check_regs(what, 1'b1);
  store_clear(1'b1);
  store_normal_job(m, 1, {what, ", next job"});
endtask

// A misread armed on a word that the job never reads must not be served. It
// stays armed after the job, so this case comes last in its test.
task automatic store_addr_unread(input int m, input int bank, input int word, input int other);
  job_t job;
  int k;
  int sweeps;
  int idx[16];
  int index = bank * EJ_BANK_DEPTH + word;
  int flips_before;
  int served_before;
  int unsigned taken;
  string what = $sformatf("M = %0d, misread of bank %0d word %0d, which no read addresses", m,
                          bank, word);

  job = find_case(m, 1);
  store_reference(job, k, sweeps, idx);
  if (store_read_count(index) != 0) begin
    fail($sformatf("%s: the word is read (log %s)", what, store_log_text(index)));
    return;
  end

  job.tag = store_tag++;
  store_log_clear();
  store_flips.delete();
  store_misreads.delete();
  store_arm_misread(bank, word, other, 0);
  flips_before  = store_flip_total();
  served_before = store_misread_count(bank);
  store_logging = 1'b1;
  submit(job, 1'b0);
  collect(1, 4_000_000, taken);
  store_logging = 1'b0;
  if (!store_misreads[0].done || store_flip_total() != flips_before + 1)
    fail($sformatf("%s: the misread was never armed", what));
  if (store_read_count(index) != 0 || store_misreads[0].seen)
    fail($sformatf("%s: the word was read", what));
  if (store_misread_count(bank) != served_before)
    fail($sformatf("%s: %0d misreads served", what, store_misread_count(bank) - served_before));
  store_check_regs(what, 1'b0);
endtask

// Banks, elements and address bits are chosen so that both words of every
// case are written by the job. The V pass of step 0 reads V as the identity
// left by the covariance pass, so both words hold V data of even parity there.
task automatic test_store_addr(input int m);
  watchdog_limit = 64'd12_000_000;
  store_env("cfg_default.hex");
  enable(1);
  if (m == 4) begin
    store_addr_case(4, AtStep, 1, 1, 2, 'b00100);
    store_addr_case(4, AtVPass, 0, 2, 3, 'b00010);
    store_addr_case(4, AtVPass, 2, 0, 2, 'b00010);
    store_addr_case(4, AtSpectrum, 0, 0, 0, 'b00010);
    store_addr_case(4, AtSpectrum, 0, 3, 0, 'b00100);

    // a symmetric pair two bits apart is not caught
    store_addr_case(4, AtPivot, 0, 0, 3, 'b00110);
    store_addr_unread(4, 2, 1, 3);
  end else begin
    store_addr_case(16, AtStep, 1, 5, 10, 'b00001);
    store_addr_case(16, AtStep, 4, 2, 6, 'b10000);
    store_addr_case(16, AtVPass, 0, 1, 12, 'b01000);
    store_addr_case(16, AtVPass, 2, 7, 7, 'b00010);
    store_addr_case(16, AtSpectrum, 0, 3, 0, 'b00100);
    store_addr_case(16, AtSpectrum, 0, 12, 0, 'b10000);
    store_addr_case(16, AtPivot, 0, 1, 9, 'b10001);
  end
  store_check_regs("after the last misread", 1'b0);
endtask
