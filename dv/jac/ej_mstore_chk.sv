module ej_mstore_chk (
    input logic clk,
    input logic rst_n,
    input logic ms_a_rd_en_i,
    input logic ms_a_rd_col_i,
    input logic [3:0] ms_a_rd_line_i,
    input logic ms_a_rd_half_i,
    input logic [8*24-1:0] ms_a_rd_data_o,
    input logic ms_a_wr_en_i,
    input logic ms_a_wr_col_i,
    input logic [3:0] ms_a_wr_line_i,
    input logic ms_a_wr_half_i,
    input logic [7:0] ms_a_wr_mask_i,
    input logic [8*24-1:0] ms_a_wr_data_i,
    input logic ms_v_rd_en_i,
    input logic ms_v_rd_col_i,
    input logic [3:0] ms_v_rd_line_i,
    input logic ms_v_rd_half_i,
    input logic [8*21-1:0] ms_v_rd_data_o,
    input logic ms_v_wr_en_i,
    input logic ms_v_wr_col_i,
    input logic [3:0] ms_v_wr_line_i,
    input logic ms_v_wr_half_i,
    input logic [7:0] ms_v_wr_mask_i,
    input logic [8*21-1:0] ms_v_wr_data_i,
    input logic [8*3-1:0] a_rd_elem,
    input logic [8*3-1:0] a_wr_elem,
    input logic [8*3-1:0] v_rd_elem,
    input logic [8*3-1:0] v_wr_elem,
    input logic [8*5-1:0] a_rd_addr,
    input logic [8*5-1:0] v_rd_addr,
    input logic [8*5-1:0] a_wr_addr,
    input logic [8*5-1:0] v_wr_addr,
    input logic [7:0] a_wr_hit,
    input logic [7:0] v_wr_hit,
    input logic [7:0] ms_a_rd_keep_i,
    input logic ms_a_rd_off_i,
    input logic [7:0] ms_v_rd_keep_i,
    input logic ms_a_wr_inject_i,
    input logic ms_v_wr_inject_i,
    input logic ms_perr_valid_o,
    input logic ms_perr_field_o,
    input logic [2:0] ms_perr_bank_o,
    input logic [4:0] ms_perr_word_o,
    input logic [2:0] ms_perr_phase_o,
    input logic [2:0] ms_v_rd_phase_i,
    input logic [8*46-1:0] bank_rd_word,
    input logic [7:0] bank_rd_vpar,
    input logic [7:0] bank_wr_apar,
    input logic [7:0] bank_wr_vpar,
    input logic [8*32-1:0] flip_count,
    input logic [8*32-1:0] misread_count
);

  // A and V share one macro word per element, so a bank port taken by both
  // in one cycle must serve one word
  function automatic logic one_word(logic [8*5-1:0] first, logic [8*5-1:0] second,
                                    logic [7:0] both);
    one_word = 1'b1;
    for (int b = 0; b < 8; b++) begin
      if (both[b] && first[5*b+:5] != second[5*b+:5]) one_word = 1'b0;
    end
  endfunction

  read_one_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_a_rd_en_i && ms_v_rd_en_i |-> a_rd_addr == v_rd_addr)
  else $error("ej_mstore: A and V reads of different words in one cycle");
  write_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) one_word(
      a_wr_addr, v_wr_addr, a_wr_hit & v_wr_hit
  ))
  else $error("ej_mstore: A and V writes of different words in one bank in one cycle");
  v_row_writes :
  assert property (@(posedge clk) disable iff (!rst_n) ms_v_wr_en_i |-> !ms_v_wr_col_i)
  else $error("ej_mstore: V written through a column");

  function automatic logic [7:0] hits(logic [8*3-1:0] elem);
    logic [7:0] seen;
    seen = '0;
    for (int b = 0; b < 8; b++) seen[elem[3*b+:3]] = 1'b1;
    return seen;
  endfunction

  // one element of the access in every bank, so no bank sees two
  a_rd_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ms_a_rd_en_i |-> hits(a_rd_elem) == 8'hFF);
  a_wr_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ms_a_wr_en_i |-> hits(a_wr_elem) == 8'hFF);
  v_rd_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ms_v_rd_en_i |-> hits(v_rd_elem) == 8'hFF);
  v_wr_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ms_v_wr_en_i |-> hits(v_wr_elem) == 8'hFF);

  // Bits flipped by the testbench in a bank macro since the last clock. The
  // model tells neither the word nor the bit, so every element of that bank is
  // forgotten until it is written again.
  logic [8*32-1:0] flip_count_q;
  logic [7:0] flipped;

  always @(posedge clk) begin
    flip_count_q <= flip_count;
  end

  always_comb begin
    for (int b = 0; b < 8; b++) flipped[b] = flip_count[32*b+:32] != flip_count_q[32*b+:32];
  end

  // A misread of the model changes no stored word. The read it served
  // returns another word, so its data is not compared.
  logic [8*32-1:0] misread_count_q;
  logic misread;

  always @(posedge clk) begin
    misread_count_q <= misread_count;
  end

  assign misread = misread_count != misread_count_q;

  // shadow matrices at element level
  logic [23:0] shadow_a[16][16];
  logic [20:0] shadow_v[16][16];
  logic known_a[16][16];
  logic known_v[16][16];
  logic a_pending;
  logic v_pending;
  logic [8*24-1:0] a_expect;
  logic [8*21-1:0] v_expect;
  logic [7:0] a_expect_known;
  logic [7:0] v_expect_known;
  logic a_mismatch;
  logic v_mismatch;

  function automatic int row_of(logic col, logic [3:0] line, logic half, int t);
    return col ? 8 * half + t : int'(line);
  endfunction

  function automatic int col_of(logic col, logic [3:0] line, logic half, int t);
    return col ? int'(line) : 8 * half + t;
  endfunction

  function automatic logic in_flipped(logic col, logic [3:0] line, logic half, int t);
    return flipped[(row_of(col, line, half, t)+col_of(col, line, half, t))%8];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) begin
        for (int j = 0; j < 16; j++) begin
          known_a[i][j] <= 1'b0;
          known_v[i][j] <= 1'b0;
        end
      end
      a_pending <= 1'b0;
      v_pending <= 1'b0;
    end else begin
      a_pending <= ms_a_rd_en_i;
      v_pending <= ms_v_rd_en_i;
      for (int i = 0; i < 16; i++) begin
        for (int j = 0; j < 16; j++) begin
          if (flipped[(i+j)%8]) begin
            known_a[i][j] <= 1'b0;
            known_v[i][j] <= 1'b0;
          end
        end
      end
      for (int t = 0; t < 8; t++) begin
        a_expect[24*t+:24] <= shadow_a[row_of(
            ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i, t
        )][col_of(
            ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i, t
        )];
        a_expect_known[t] <= known_a[row_of(
            ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i, t
        )][col_of(
            ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i, t
        )] && !in_flipped(
            ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i, t
        );
        v_expect[21*t+:21] <= shadow_v[row_of(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        )][col_of(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        )];
        v_expect_known[t] <= known_v[row_of(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        )][col_of(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        )] && !in_flipped(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        );
        if (ms_a_wr_en_i && ms_a_wr_mask_i[t]) begin
          shadow_a[row_of(
              ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i, t
          )][col_of(
              ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i, t
          )] <= ms_a_wr_data_i[24*t+:24];
          known_a[row_of(
              ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i, t
          )][col_of(
              ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i, t
          )] <= 1'b1;
        end
        if (ms_v_wr_en_i && ms_v_wr_mask_i[t]) begin
          shadow_v[row_of(
              ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i, t
          )][col_of(
              ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i, t
          )] <= ms_v_wr_data_i[21*t+:21];
          known_v[row_of(
              ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i, t
          )][col_of(
              ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i, t
          )] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    a_mismatch = 1'b0;
    v_mismatch = 1'b0;
    for (int t = 0; t < 8; t++) begin
      if (a_expect_known[t] && a_expect[24*t+:24] != ms_a_rd_data_o[24*t+:24]) a_mismatch = 1'b1;
      if (v_expect_known[t] && v_expect[21*t+:21] != ms_v_rd_data_o[21*t+:21]) v_mismatch = 1'b1;
    end
  end

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) a_pending && !misread |-> !a_mismatch);
  v_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) v_pending && !misread |-> !v_mismatch);

  // parity written: data, word address and inject bit XOR to zero
  function automatic logic [7:0] parity_due(logic [8*3-1:0] elem, logic [8*5-1:0] addr,
                                            logic [8*24-1:0] data, int width, logic inject);
    for (int b = 0; b < 8; b++) begin
      logic [23:0] word;
      word = data[width*elem[3*b+:3]+:24];
      if (width < 24) word = word & ((24'h1 << width) - 1);
      parity_due[b] = ^{word, addr[5*b+:5], inject};
    end
  endfunction

  a_parity_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_a_wr_en_i |-> ((bank_wr_apar ^ parity_due(
      a_wr_elem, a_wr_addr, ms_a_wr_data_i, 24, ms_a_wr_inject_i
  )) & a_wr_hit) == '0)
  else $error("ej_mstore: A parity bit written against the rule");
  v_parity_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_v_wr_en_i |-> ((bank_wr_vpar ^ parity_due(
      v_wr_elem, v_wr_addr, {24'h0, ms_v_wr_data_i}, 21, ms_v_wr_inject_i
  )) & v_wr_hit) == '0)
  else $error("ej_mstore: V parity bit written against the rule");

  // parity reports
  localparam REPORT_LAG = 2;
  localparam logic [2:0] PHASE_APASS = 3'd0;
  localparam logic [2:0] PHASE_VPASS = 3'd1;
  localparam logic [2:0] PHASE_OFF = 3'd2;
  localparam logic [2:0] PHASE_SPEC = 3'd3;

  logic inject_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_seen_q <= 1'b0;
    end else if ((ms_a_wr_en_i && ms_a_wr_inject_i) || (ms_v_wr_en_i && ms_v_wr_inject_i)) begin
      inject_seen_q <= 1'b1;
    end
  end

  // no error without a corrupted word: every word checked was written with
  // its parity, so only a flipped bit or an injected write can fail
  no_false_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o |-> flip_count != '0 || inject_seen_q)
  else $error("ej_mstore: parity error reported with no flipped bit and no injected write");

  // the reported bank held a kept element of a read of that field, at the reported word
  logic [7:0] a_kept;
  logic [7:0] v_kept;
  logic [7:0] a_kept_q[REPORT_LAG];
  logic [7:0] v_kept_q[REPORT_LAG];
  logic [8*5-1:0] a_addr_q[REPORT_LAG];
  logic [8*5-1:0] v_addr_q[REPORT_LAG];
  logic a_read_q[REPORT_LAG];
  logic a_off_q[REPORT_LAG];
  logic v_col_q[REPORT_LAG];
  logic [2:0] v_phase_q[REPORT_LAG];

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      a_kept[b] = ms_a_rd_en_i && ms_a_rd_keep_i[a_rd_elem[3*b+:3]];
      v_kept[b] = ms_v_rd_en_i && ms_v_rd_keep_i[v_rd_elem[3*b+:3]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < REPORT_LAG; d++) begin
        a_kept_q[d] <= '0;
        v_kept_q[d] <= '0;
      end
    end else begin
      a_kept_q[0] <= a_kept;
      v_kept_q[0] <= v_kept;
      for (int d = 1; d < REPORT_LAG; d++) begin
        a_kept_q[d] <= a_kept_q[d-1];
        v_kept_q[d] <= v_kept_q[d-1];
      end
    end
  end

  always @(posedge clk) begin
    a_addr_q[0] <= a_rd_addr;
    v_addr_q[0] <= v_rd_addr;
    a_read_q[0] <= ms_a_rd_en_i;
    a_off_q[0]  <= ms_a_rd_off_i;
    v_col_q[0]  <= ms_v_rd_col_i;
    v_phase_q[0] <= ms_v_rd_phase_i;
    for (int d = 1; d < REPORT_LAG; d++) begin
      a_addr_q[d] <= a_addr_q[d-1];
      v_addr_q[d] <= v_addr_q[d-1];
      a_read_q[d] <= a_read_q[d-1];
      a_off_q[d]  <= a_off_q[d-1];
      v_col_q[d]  <= v_col_q[d-1];
      v_phase_q[d] <= v_phase_q[d-1];
    end
  end

  // A's bit is checked by every read that keeps its element, at the address
  // and in the phase of that read. A V read shares its cycle only with an A
  // read of the same words.
  function automatic logic [4:0] a_check_addr(int d, int b);
    return a_read_q[d] ? a_addr_q[d][5*b+:5] : v_addr_q[d][5*b+:5];
  endfunction

  // a v read of the esprit unit carries its own phase
  function automatic logic [2:0] v_check_phase(int d);
    if (v_phase_q[d] != '0) return v_phase_q[d];
    return v_col_q[d] ? PHASE_SPEC : PHASE_VPASS;
  endfunction

  function automatic logic [2:0] a_check_phase(int d);
    if (a_read_q[d]) return a_off_q[d] ? PHASE_OFF : PHASE_APASS;
    return v_check_phase(d);
  endfunction

  // The report follows the words that the banks returned, checked against
  // the address each bank was read at: A before V, then the lowest bank.
  logic [7:0] a_fail;
  logic [7:0] v_fail;
  logic [7:0] a_fail_q;
  logic [7:0] v_fail_q;
  logic [2:0] fail_bank;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      a_fail[b] = (a_kept_q[0][b] || v_kept_q[0][b]) && ^{
        bank_rd_word[46*b+:24], bank_rd_word[46*b+45], a_check_addr(0, b)
      };
      v_fail[b] = v_kept_q[0][b] && ^{
        bank_rd_word[46*b+24+:21], bank_rd_vpar[b], v_addr_q[0][5*b+:5]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_fail_q <= '0;
      v_fail_q <= '0;
    end else begin
      a_fail_q <= a_fail;
      v_fail_q <= v_fail;
    end
  end

  always_comb begin
    fail_bank = '0;
    for (int b = 7; b >= 0; b--) if ((a_fail_q != '0 ? a_fail_q[b] : v_fail_q[b])) fail_bank = 3'(b);
  end

  report_follows_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o == (a_fail_q != '0 || v_fail_q != '0) &&
      (!ms_perr_valid_o || (ms_perr_field_o == (a_fail_q == '0) && ms_perr_bank_o == fail_bank)))
  else $error("ej_mstore: parity report differs from the returned words (A %b, V %b)",
              a_fail_q, v_fail_q);

  report_after_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o && !ms_perr_field_o |->
      (a_kept_q[REPORT_LAG-1][ms_perr_bank_o] || v_kept_q[REPORT_LAG-1][ms_perr_bank_o]) &&
      a_check_addr(REPORT_LAG - 1, ms_perr_bank_o) == ms_perr_word_o &&
      ms_perr_phase_o == a_check_phase(REPORT_LAG - 1))
  else $error("ej_mstore: A parity report without a kept read of bank %0d", ms_perr_bank_o);

  report_after_kept_v :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o && ms_perr_field_o |->
      v_kept_q[REPORT_LAG-1][ms_perr_bank_o] &&
      v_addr_q[REPORT_LAG-1][5*ms_perr_bank_o+:5] == ms_perr_word_o &&
      ms_perr_phase_o == v_check_phase(REPORT_LAG - 1))
  else $error("ej_mstore: V parity report without a kept V read of bank %0d", ms_perr_bank_o);

  perr_a_apass :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o && !ms_perr_field_o && ms_perr_phase_o == PHASE_APASS);
  perr_a_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o && !ms_perr_field_o && ms_perr_phase_o == PHASE_OFF);
  perr_a_vpass :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o && !ms_perr_field_o && ms_perr_phase_o == PHASE_VPASS);
  perr_a_spec :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o && !ms_perr_field_o && ms_perr_phase_o == PHASE_SPEC);
  perr_v_vpass :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o && ms_perr_field_o && ms_perr_phase_o == PHASE_VPASS);
  perr_v_spec :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_perr_valid_o && ms_perr_field_o && ms_perr_phase_o == PHASE_SPEC);

endmodule

bind ej_mstore ej_mstore_chk u_mstore_chk (
    .*,
    .a_rd_elem({
      g_bank[7].a_rd_elem,
      g_bank[6].a_rd_elem,
      g_bank[5].a_rd_elem,
      g_bank[4].a_rd_elem,
      g_bank[3].a_rd_elem,
      g_bank[2].a_rd_elem,
      g_bank[1].a_rd_elem,
      g_bank[0].a_rd_elem
    }),
    .a_wr_elem({
      g_bank[7].a_wr_elem,
      g_bank[6].a_wr_elem,
      g_bank[5].a_wr_elem,
      g_bank[4].a_wr_elem,
      g_bank[3].a_wr_elem,
      g_bank[2].a_wr_elem,
      g_bank[1].a_wr_elem,
      g_bank[0].a_wr_elem
    }),
    .v_rd_elem({
      g_bank[7].v_rd_elem,
      g_bank[6].v_rd_elem,
      g_bank[5].v_rd_elem,
      g_bank[4].v_rd_elem,
      g_bank[3].v_rd_elem,
      g_bank[2].v_rd_elem,
      g_bank[1].v_rd_elem,
      g_bank[0].v_rd_elem
    }),
    .v_wr_elem({
      g_bank[7].v_wr_elem,
      g_bank[6].v_wr_elem,
      g_bank[5].v_wr_elem,
      g_bank[4].v_wr_elem,
      g_bank[3].v_wr_elem,
      g_bank[2].v_wr_elem,
      g_bank[1].v_wr_elem,
      g_bank[0].v_wr_elem
    }),
    .a_rd_addr({
      g_bank[7].a_rd_addr,
      g_bank[6].a_rd_addr,
      g_bank[5].a_rd_addr,
      g_bank[4].a_rd_addr,
      g_bank[3].a_rd_addr,
      g_bank[2].a_rd_addr,
      g_bank[1].a_rd_addr,
      g_bank[0].a_rd_addr
    }),
    .v_rd_addr({
      g_bank[7].v_rd_addr,
      g_bank[6].v_rd_addr,
      g_bank[5].v_rd_addr,
      g_bank[4].v_rd_addr,
      g_bank[3].v_rd_addr,
      g_bank[2].v_rd_addr,
      g_bank[1].v_rd_addr,
      g_bank[0].v_rd_addr
    }),
    .a_wr_addr({
      g_bank[7].a_wr_addr,
      g_bank[6].a_wr_addr,
      g_bank[5].a_wr_addr,
      g_bank[4].a_wr_addr,
      g_bank[3].a_wr_addr,
      g_bank[2].a_wr_addr,
      g_bank[1].a_wr_addr,
      g_bank[0].a_wr_addr
    }),
    .v_wr_addr({
      g_bank[7].v_wr_addr,
      g_bank[6].v_wr_addr,
      g_bank[5].v_wr_addr,
      g_bank[4].v_wr_addr,
      g_bank[3].v_wr_addr,
      g_bank[2].v_wr_addr,
      g_bank[1].v_wr_addr,
      g_bank[0].v_wr_addr
    }),
    .a_wr_hit({
      g_bank[7].a_wr_hit,
      g_bank[6].a_wr_hit,
      g_bank[5].a_wr_hit,
      g_bank[4].a_wr_hit,
      g_bank[3].a_wr_hit,
      g_bank[2].a_wr_hit,
      g_bank[1].a_wr_hit,
      g_bank[0].a_wr_hit
    }),
    .v_wr_hit({
      g_bank[7].v_wr_hit,
      g_bank[6].v_wr_hit,
      g_bank[5].v_wr_hit,
      g_bank[4].v_wr_hit,
      g_bank[3].v_wr_hit,
      g_bank[2].v_wr_hit,
      g_bank[1].v_wr_hit,
      g_bank[0].v_wr_hit
    }),
    .bank_rd_word({
      g_bank[7].u_ram.rd_data_o,
      g_bank[6].u_ram.rd_data_o,
      g_bank[5].u_ram.rd_data_o,
      g_bank[4].u_ram.rd_data_o,
      g_bank[3].u_ram.rd_data_o,
      g_bank[2].u_ram.rd_data_o,
      g_bank[1].u_ram.rd_data_o,
      g_bank[0].u_ram.rd_data_o
    }),
    .bank_rd_vpar({
      g_bank[7].v_parity_rd_q,
      g_bank[6].v_parity_rd_q,
      g_bank[5].v_parity_rd_q,
      g_bank[4].v_parity_rd_q,
      g_bank[3].v_parity_rd_q,
      g_bank[2].v_parity_rd_q,
      g_bank[1].v_parity_rd_q,
      g_bank[0].v_parity_rd_q
    }),
    .bank_wr_apar({
      g_bank[7].u_ram.wr_data_i[45],
      g_bank[6].u_ram.wr_data_i[45],
      g_bank[5].u_ram.wr_data_i[45],
      g_bank[4].u_ram.wr_data_i[45],
      g_bank[3].u_ram.wr_data_i[45],
      g_bank[2].u_ram.wr_data_i[45],
      g_bank[1].u_ram.wr_data_i[45],
      g_bank[0].u_ram.wr_data_i[45]
    }),
    .bank_wr_vpar({
      g_bank[7].v_wr_parity,
      g_bank[6].v_wr_parity,
      g_bank[5].v_wr_parity,
      g_bank[4].v_wr_parity,
      g_bank[3].v_wr_parity,
      g_bank[2].v_wr_parity,
      g_bank[1].v_wr_parity,
      g_bank[0].v_wr_parity
    }),
`ifdef EJ_RAM_MACRO
    .misread_count({
      g_bank[7].u_ram.g_small.u_rf.misread_count,
      g_bank[6].u_ram.g_small.u_rf.misread_count,
      g_bank[5].u_ram.g_small.u_rf.misread_count,
      g_bank[4].u_ram.g_small.u_rf.misread_count,
      g_bank[3].u_ram.g_small.u_rf.misread_count,
      g_bank[2].u_ram.g_small.u_rf.misread_count,
      g_bank[1].u_ram.g_small.u_rf.misread_count,
      g_bank[0].u_ram.g_small.u_rf.misread_count
    }),
    .flip_count({
      g_bank[7].u_ram.g_small.u_rf.flip_count,
      g_bank[6].u_ram.g_small.u_rf.flip_count,
      g_bank[5].u_ram.g_small.u_rf.flip_count,
      g_bank[4].u_ram.g_small.u_rf.flip_count,
      g_bank[3].u_ram.g_small.u_rf.flip_count,
      g_bank[2].u_ram.g_small.u_rf.flip_count,
      g_bank[1].u_ram.g_small.u_rf.flip_count,
      g_bank[0].u_ram.g_small.u_rf.flip_count
    })
`else
    // the flip-flop arrays have no fault hook
    .misread_count('0),
    .flip_count('0)
`endif
);
