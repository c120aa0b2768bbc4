package ej_tb_pkg;

  import "DPI-C" function void ej_dpi_job(
    input int cfg[256],
    input byte unsigned desc[32],
    input byte unsigned snap[1024],
    input int ring,
    input int index,
    input int desc_err,
    input int snap_err,
    output byte unsigned rec[64]
  );

  // the record of a job that was accepted with STORE_INJECT pending, the
  // STORE_FAULT value it leaves (0 for none) and its STORE_COUNT increment
  import "DPI-C" function void ej_dpi_job_inject(
    input int cfg[256],
    input byte unsigned desc[32],
    input byte unsigned snap[1024],
    input int ring,
    input int index,
    input int desc_err,
    input int snap_err,
    input int inject,
    output byte unsigned rec[64],
    output int taken,
    output int fault,
    output int count
  );

  // STORE_FAULT of a field of element (row, col) corrupted before read first
  // of its word, and the read that reports it (-1 for none)
  import "DPI-C" function int ej_dpi_store_flip(
    input int field,
    input int row,
    input int col,
    input int m,
    input int sweeps,
    input int signal,
    input int first,
    output int read
  );

  // STORE_FAULT of read n of element (row, col) served from word other
  import "DPI-C" function int ej_dpi_store_misread(
    input int row,
    input int col,
    input int other,
    input int m,
    input int sweeps,
    input int signal,
    input int read,
    input int v_parity_differs
  );

  import "DPI-C" function void ej_dpi_job_trace(
    output int snap_prep[512],
    output int a_in[256],
    output int a_out[256],
    output int v_out[256],
    output int eig[16],
    output int idx[16],
    output int trace,
    output int blk_exp,
    output int sweeps
  );

  typedef byte unsigned desc_t[32];
  typedef byte unsigned snap_t[128];
  // every snapshot of a job as the model takes them, snapshot n from byte 128 n
  typedef byte unsigned snaps_t[1024];
  typedef byte unsigned rec_t[64];
  typedef int cfg_t[256];

  // identification of release 1.1
  localparam logic [31:0] IdValue = 32'h454A_0102;

  // configuration image, laid out as the model takes it
  localparam int CfgThresh = 0;
  localparam int CfgLoad = 1;
  localparam int CfgYArm = 2;
  localparam int CfgMap = 32;
  localparam int CfgCal = 128;
  localparam int CalUnity = 32'h0000_4000;

  // record status codes
  localparam int CodeOk = 0;
  localparam int CodeMalformed = 1;
  localparam int CodeDescError = 2;
  localparam int CodeSnapError = 3;
  localparam int CodeAborted = 4;
  localparam int CodeStoreError = 5;

  typedef struct {
    int unsigned tag;
    int l;
    int m;
    int k;
    int calset;
    int start;
    int step;
    int count;
    longint unsigned snap_addr;
    bit urgent;
    int index;
    bit desc_err;
    bit snap_err;
    bit raw_desc;
    desc_t desc;
    snap_t snap;
    rec_t expect_rec;
    int nx;
    int stride;
    snap_t extra[7];
    int my;
    int ly;
    int start_y;
    int step_y;
  } job_t;

  function automatic void put_bytes(ref desc_t desc, input int offset, input int count,
                                    input longint unsigned value);
    for (int i = 0; i < count; i++) desc[offset+i] = byte'(value >> (8 * i));
  endfunction

  // descriptor image from the job fields, reserved bytes zero
  function automatic void pack_desc(ref job_t job);
    foreach (job.desc[i]) job.desc[i] = 8'h00;
    put_bytes(job.desc, 0, 8, job.snap_addr);
    put_bytes(job.desc, 8, 4, longint'(job.tag));
    job.desc[12] = byte'(job.l);
    job.desc[13] = byte'(job.m);
    job.desc[14] = byte'(job.k);
    job.desc[15] = byte'(job.calset);
    put_bytes(job.desc, 16, 2, longint'(job.start));
    put_bytes(job.desc, 18, 2, longint'(job.step));
    put_bytes(job.desc, 20, 2, longint'(job.count));
    job.desc[22] = byte'(job.nx);
    job.desc[23] = byte'(job.my);
    put_bytes(job.desc, 24, 4, longint'(job.stride));
    put_bytes(job.desc, 28, 2, longint'(job.start_y));
    put_bytes(job.desc, 30, 2, longint'(job.step_y));
  endfunction

  // snapshots 0 to 7 of a job, whatever its nx
  function automatic snaps_t job_snaps(input job_t job);
    snaps_t snaps;
    for (int i = 0; i < 128; i++) snaps[i] = job.snap[i];
    for (int n = 0; n < 7; n++) for (int i = 0; i < 128; i++) snaps[128*(n+1)+i] = job.extra[n][i];
    return snaps;
  endfunction

  // address of snapshot n, which may lie outside the 40-bit space when the
  // descriptor is malformed
  function automatic longint snap_addr_of(input job_t job, input int n);
    return longint'(job.snap_addr) + longint'(n) * longint'(job.stride);
  endfunction

  function automatic void set_channel(ref job_t job, input int ch, input int re, input int im);
    job.snap[4*ch+0] = byte'(re);
    job.snap[4*ch+1] = byte'(re >> 8);
    job.snap[4*ch+2] = byte'(im);
    job.snap[4*ch+3] = byte'(im >> 8);
  endfunction

  // channel ch of snapshot n, where snapshot 0 is job.snap
  function automatic void set_cell_channel(ref job_t job, input int n, input int ch, input int re,
                                           input int im);
    if (n == 0) begin
      set_channel(job, ch, re, im);
      return;
    end
    job.extra[n-1][4*ch+0] = byte'(re);
    job.extra[n-1][4*ch+1] = byte'(re >> 8);
    job.extra[n-1][4*ch+2] = byte'(im);
    job.extra[n-1][4*ch+3] = byte'(im >> 8);
  endfunction

  function automatic longint unsigned rec_field(input rec_t rec, input int lsb, input int width);
    longint unsigned value = 0;
    for (int b = 0; b < width; b++) begin
      int bit_index = lsb + b;
      if (rec[bit_index/8][bit_index%8]) value |= 64'(1) << b;
    end
    return value;
  endfunction

  function automatic int rec_code(input rec_t rec);
    return int'(rec_field(rec, 32, 3));
  endfunction

  function automatic int unsigned rec_tag(input rec_t rec);
    return int'(rec_field(rec, 0, 32));
  endfunction

  function automatic int rec_flags(input rec_t rec);
    return int'(rec_field(rec, 36, 3));
  endfunction

  // a record that ended without a result holds its tag and code only
  function automatic void bare_record(ref rec_t rec, input int unsigned tag, input int code);
    foreach (rec[i]) rec[i] = 8'h00;
    for (int i = 0; i < 4; i++) rec[i] = byte'(tag >> (8 * i));
    rec[4] = byte'(code);
  endfunction

  class ej_scoreboard;

    typedef struct {
      rec_t rec;
      string name;
      bit abort_allowed;
      bit capped;
    } expect_t;

    expect_t pending[$];
    rec_t history[$];
    int unsigned checked = 0;
    int unsigned mismatches = 0;
    int unsigned aborted_seen = 0;
    bit show = 1'b0;
    int unsigned codes[8];

    string field_name[$];
    int field_lsb[$];
    int field_width[$];

    // fields of a record with TWO_D set
    string field2_name[$];
    int field2_lsb[$];
    int field2_width[$];

    function new();
      foreach (codes[i]) codes[i] = 0;
      add_field("tag", 0, 32);
      add_field("status.code", 32, 3);
      add_field("status.bit3", 35, 1);
      add_field("status.flags", 36, 3);
      add_field("status.bit7", 39, 1);
      add_field("k", 40, 8);
      add_field("sweeps", 48, 8);
      add_field("block_exp", 56, 8);
      add_field("sat_count", 64, 32);
      add_field("noise", 96, 32);
      for (int k = 0; k < 4; k++) add_field($sformatf("angle[%0d]", k), 128 + 16 * k, 16);
      for (int k = 0; k < 4; k++) add_field($sformatf("peak_mant[%0d]", k), 192 + 16 * k, 16);
      for (int k = 0; k < 4; k++) add_field($sformatf("peak_exp[%0d]", k), 256 + 8 * k, 8);
      add_field("reserved36", 288, 16);
      add_field("sweeps2", 304, 8);
      add_field("qr2", 312, 8);
      for (int k = 0; k < 4; k++) add_field($sformatf("eig[%0d]", k), 320 + 32 * k, 32);
      add_field("reserved56", 448, 32);
      add_field("reserved60", 480, 32);

      add_field2("tag", 0, 32);
      add_field2("status.code", 32, 3);
      add_field2("status.weak_pair", 35, 1);
      add_field2("status.flags", 36, 3);
      add_field2("status.two_d", 39, 1);
      add_field2("k", 40, 8);
      add_field2("sweeps", 48, 8);
      add_field2("block_exp", 56, 8);
      add_field2("sat_count", 64, 32);
      add_field2("noise", 96, 32);
      for (int k = 0; k < 4; k++) add_field2($sformatf("u[%0d]", k), 128 + 16 * k, 16);
      for (int k = 0; k < 4; k++) add_field2($sformatf("power_mant[%0d]", k), 192 + 16 * k, 16);
      for (int k = 0; k < 4; k++) add_field2($sformatf("power_exp[%0d]", k), 256 + 8 * k, 8);
      add_field2("sweeps_y", 288, 8);
      add_field2("block_exp_y", 296, 8);
      add_field2("sweeps2", 304, 8);
      add_field2("qr2", 312, 8);
      for (int k = 0; k < 4; k++) add_field2($sformatf("v[%0d]", k), 320 + 16 * k, 16);
      add_field2("noise_y", 384, 32);
      add_field2("reserved52", 416, 32);
      add_field2("reserved56", 448, 32);
      add_field2("reserved60", 480, 32);
    endfunction

    function void add_field(string name, int lsb, int width);
      field_name.push_back(name);
      field_lsb.push_back(lsb);
      field_width.push_back(width);
    endfunction

    function void add_field2(string name, int lsb, int width);
      field2_name.push_back(name);
      field2_lsb.push_back(lsb);
      field2_width.push_back(width);
    endfunction

    // a job that ends STORE_ERROR keeps that code through an abort, and one
    // whose injection an abort met may still end ABORTED
    function void expect_record(rec_t rec, string name, bit abort_allowed = 1'b0);
      expect_t entry;
      entry.rec = rec;
      entry.name = name;
      entry.abort_allowed = abort_allowed &&
          (rec_code(rec) == CodeOk || rec_code(rec) == CodeStoreError);
      entry.capped = 1'b0;
      pending.push_back(entry);
    endfunction

    // a job held at the sweep cap by a forced convergence test ends from a
    // matrix the model never produces, so only its tag, code, flag and sweep
    // count are known
    function void expect_capped(int unsigned tag, string name);
      expect_t entry;
      bare_record(entry.rec, tag, CodeOk);
      entry.name = name;
      entry.abort_allowed = 1'b0;
      entry.capped = 1'b1;
      pending.push_back(entry);
    endfunction

    function int unsigned outstanding();
      return pending.size();
    endfunction

    function int diff(string name, rec_t expected, rec_t seen);
      int count = 0;
      if (expected[4][7]) return diff_2d(name, expected, seen);
      foreach (field_name[i]) begin
        longint unsigned want = rec_field(expected, field_lsb[i], field_width[i]);
        longint unsigned got = rec_field(seen, field_lsb[i], field_width[i]);
        if (want != got) begin
          if (count == 0) $display("  record mismatch, %s:", name);
          $display("    %-14s expected %h seen %h", field_name[i], want, got);
          count++;
        end
      end
      return count;
    endfunction

    function int diff_2d(string name, rec_t expected, rec_t seen);
      int count = 0;
      foreach (field2_name[i]) begin
        longint unsigned want = rec_field(expected, field2_lsb[i], field2_width[i]);
        longint unsigned got = rec_field(seen, field2_lsb[i], field2_width[i]);
        if (want != got) begin
          if (count == 0) $display("  record mismatch, %s (2-D):", name);
          $display("    %-16s expected %h seen %h", field2_name[i], want, got);
          count++;
        end
      end
      return count;
    endfunction

    // records must arrive in acceptance order, so each one is compared with
    // the oldest pending expectation and never searched for
    function bit check(rec_t seen);
      expect_t entry;
      checked++;
      history.push_back(seen);
      codes[rec_code(seen)]++;
      if (show)
        $display(
            "  record tag %h code %0d flags %0h k %0d sweeps %0d angles %h %h %h %h",
            rec_tag(
                seen
            ),
            rec_code(
                seen
            ),
            rec_flags(
                seen
            ),
            8'(rec_field(
                seen, 40, 8
            )),
            8'(rec_field(
                seen, 48, 8
            )),
            16'(rec_field(
                seen, 128, 16
            )),
            16'(rec_field(
                seen, 144, 16
            )),
            16'(rec_field(
                seen, 160, 16
            )),
            16'(rec_field(
                seen, 176, 16
            ))
        );
      if (pending.size() == 0) begin
        $display("  unexpected record, tag %h code %0d", rec_tag(seen), rec_code(seen));
        mismatches++;
        return 1'b0;
      end
      entry = pending.pop_front();
      if (entry.capped) begin
        if (rec_tag(
                seen
            ) == rec_tag(
                entry.rec
            ) && rec_code(
                seen
            ) == CodeOk && rec_flags(
                seen
            ) [0] && rec_field(
                seen, 48, 8
            ) == 10)
          return 1'b1;
        $display("  record %s: tag %h code %0d flags %0h sweeps %0d, expected the sweep cap",
                 entry.name, rec_tag(seen), rec_code(seen), rec_flags(seen), rec_field(seen, 48, 8
                 ));
        mismatches++;
        return 1'b0;
      end
      if (entry.abort_allowed && rec_code(seen) == CodeAborted) begin
        rec_t aborted;
        aborted_seen++;
        bare_record(aborted, rec_tag(entry.rec), CodeAborted);
        if (diff({entry.name, " (aborted)"}, aborted, seen) == 0) return 1'b1;
        mismatches++;
        return 1'b0;
      end
      if (diff(entry.name, entry.rec, seen) != 0) begin
        mismatches++;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void report(string test);
      $display("scoreboard %s: %0d records checked, %0d mismatches, %0d missing", test, checked,
               mismatches, pending.size());
      $display(
          "  codes: ok %0d, malformed %0d, desc error %0d, snap error %0d, aborted %0d, store error %0d",
          codes[CodeOk], codes[CodeMalformed], codes[CodeDescError], codes[CodeSnapError],
          codes[CodeAborted], codes[CodeStoreError]);
    endfunction

  endclass

endpackage
