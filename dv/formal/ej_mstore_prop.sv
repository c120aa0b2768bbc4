module ej_mstore_prop (
    input logic clk,
    input logic rst_n,
    input logic [3:0] watch_row_i,
    input logic [3:0] watch_col_i,
    input logic ms_a_rd_en_i,
    input logic ms_a_rd_col_i,
    input logic [3:0] ms_a_rd_line_i,
    input logic ms_a_rd_half_i,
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
    input logic ms_v_wr_en_i,
    input logic ms_v_wr_col_i,
    input logic [3:0] ms_v_wr_line_i,
    input logic ms_v_wr_half_i,
    input logic [7:0] ms_v_wr_mask_i,
    input logic [8*21-1:0] ms_v_wr_data_i,
    input logic [7:0] ms_a_rd_keep_i,
    input logic ms_a_rd_off_i,
    input logic [7:0] ms_v_rd_keep_i,
    input logic ms_a_wr_inject_i,
    input logic ms_v_wr_inject_i,
    input logic misread_i,
    input logic [4:0] misread_word_i
);

  `include "ej_defs.vh"

  localparam ELEM_W = 3;

  logic [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data_o;
  logic [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_o;
  logic ms_perr_valid_o;
  logic ms_perr_field_o;
  logic [2:0] ms_perr_bank_o;
  logic [EJ_BANK_ADDR_W-1:0] ms_perr_word_o;
  logic [EJ_MS_PHASE_W-1:0] ms_perr_phase_o;

  ej_mstore u_mstore (
      .clk             (clk),
      .rst_n           (rst_n),
      .ms_a_rd_en_i    (ms_a_rd_en_i),
      .ms_a_rd_col_i   (ms_a_rd_col_i),
      .ms_a_rd_line_i  (ms_a_rd_line_i),
      .ms_a_rd_half_i  (ms_a_rd_half_i),
      .ms_a_rd_data_o  (ms_a_rd_data_o),
      .ms_a_wr_en_i    (ms_a_wr_en_i),
      .ms_a_wr_col_i   (ms_a_wr_col_i),
      .ms_a_wr_line_i  (ms_a_wr_line_i),
      .ms_a_wr_half_i  (ms_a_wr_half_i),
      .ms_a_wr_mask_i  (ms_a_wr_mask_i),
      .ms_a_wr_data_i  (ms_a_wr_data_i),
      .ms_v_rd_en_i    (ms_v_rd_en_i),
      .ms_v_rd_col_i   (ms_v_rd_col_i),
      .ms_v_rd_line_i  (ms_v_rd_line_i),
      .ms_v_rd_half_i  (ms_v_rd_half_i),
      .ms_v_rd_data_o  (ms_v_rd_data_o),
      .ms_v_wr_en_i    (ms_v_wr_en_i),
      .ms_v_wr_col_i   (ms_v_wr_col_i),
      .ms_v_wr_line_i  (ms_v_wr_line_i),
      .ms_v_wr_half_i  (ms_v_wr_half_i),
      .ms_v_wr_mask_i  (ms_v_wr_mask_i),
      .ms_v_wr_data_i  (ms_v_wr_data_i),
      .ms_a_rd_keep_i  (ms_a_rd_keep_i),
      .ms_a_rd_off_i   (ms_a_rd_off_i),
      .ms_v_rd_keep_i  (ms_v_rd_keep_i),
      .ms_v_rd_phase_i('0),
      .ms_a_wr_inject_i(ms_a_wr_inject_i),
      .ms_v_wr_inject_i(ms_v_wr_inject_i),
      .ms_perr_valid_o (ms_perr_valid_o),
      .ms_perr_field_o (ms_perr_field_o),
      .ms_perr_bank_o  (ms_perr_bank_o),
      .ms_perr_word_o  (ms_perr_word_o),
      .ms_perr_phase_o (ms_perr_phase_o)
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // watched element (i, j)
  always_ff @(posedge clk) begin
    if (!first_q) begin
      assume (watch_row_i == $past(watch_row_i));
      assume (watch_col_i == $past(watch_col_i));
    end
  end

  // watched element in an access
  function automatic logic holds(logic col, logic [3:0] line, logic half);
    return col ? (line == watch_col_i && half == watch_row_i[3]) :
        (line == watch_row_i && half == watch_col_i[3]);
  endfunction

  function automatic logic [ELEM_W-1:0] place(logic col);
    return col ? watch_row_i[ELEM_W-1:0] : watch_col_i[ELEM_W-1:0];
  endfunction

  // no bank sees two elements of one access
  function automatic logic [EJ_BANKS-1:0] banks_hit(logic [EJ_BANKS*ELEM_W-1:0] elem);
    logic [EJ_BANKS-1:0] seen;
    seen = '0;
    for (int b = 0; b < EJ_BANKS; b++) seen[elem[ELEM_W*b+:ELEM_W]] = 1'b1;
    return seen;
  endfunction

  logic [EJ_BANKS*ELEM_W-1:0] a_rd_elem;
  logic [EJ_BANKS*ELEM_W-1:0] a_wr_elem;
  logic [EJ_BANKS*ELEM_W-1:0] v_rd_elem;
  logic [EJ_BANKS*ELEM_W-1:0] v_wr_elem;

  logic [EJ_BANKS-1:0] rd_en;
  logic [EJ_BANKS-1:0] wr_en;
  logic [EJ_BANKS-1:0] wr_hit_a;
  logic [EJ_BANKS-1:0] wr_hit_v;
  logic [EJ_BANK_ADDR_W-1:0] rd_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] wr_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] rd_addr_a[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] rd_addr_v[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] wr_addr_a[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] wr_addr_v[EJ_BANKS];

  for (genvar b = 0; b < EJ_BANKS; b++) begin : g_port
    assign rd_en[b] = u_mstore.g_bank[b].rd_en;
    assign wr_en[b] = u_mstore.g_bank[b].wr_en;
    assign wr_hit_a[b] = u_mstore.g_bank[b].a_wr_hit;
    assign wr_hit_v[b] = u_mstore.g_bank[b].v_wr_hit;
    assign rd_addr[b] = u_mstore.g_bank[b].rd_addr;
    assign wr_addr[b] = u_mstore.g_bank[b].wr_addr;
    assign rd_addr_a[b] = u_mstore.g_bank[b].a_rd_addr;
    assign rd_addr_v[b] = u_mstore.g_bank[b].v_rd_addr;
    assign wr_addr_a[b] = u_mstore.g_bank[b].a_wr_addr;
    assign wr_addr_v[b] = u_mstore.g_bank[b].v_wr_addr;
  end

  assign a_rd_elem = {
    u_mstore.g_bank[7].a_rd_elem,
    u_mstore.g_bank[6].a_rd_elem,
    u_mstore.g_bank[5].a_rd_elem,
    u_mstore.g_bank[4].a_rd_elem,
    u_mstore.g_bank[3].a_rd_elem,
    u_mstore.g_bank[2].a_rd_elem,
    u_mstore.g_bank[1].a_rd_elem,
    u_mstore.g_bank[0].a_rd_elem
  };
  assign a_wr_elem = {
    u_mstore.g_bank[7].a_wr_elem,
    u_mstore.g_bank[6].a_wr_elem,
    u_mstore.g_bank[5].a_wr_elem,
    u_mstore.g_bank[4].a_wr_elem,
    u_mstore.g_bank[3].a_wr_elem,
    u_mstore.g_bank[2].a_wr_elem,
    u_mstore.g_bank[1].a_wr_elem,
    u_mstore.g_bank[0].a_wr_elem
  };
  assign v_rd_elem = {
    u_mstore.g_bank[7].v_rd_elem,
    u_mstore.g_bank[6].v_rd_elem,
    u_mstore.g_bank[5].v_rd_elem,
    u_mstore.g_bank[4].v_rd_elem,
    u_mstore.g_bank[3].v_rd_elem,
    u_mstore.g_bank[2].v_rd_elem,
    u_mstore.g_bank[1].v_rd_elem,
    u_mstore.g_bank[0].v_rd_elem
  };
  assign v_wr_elem = {
    u_mstore.g_bank[7].v_wr_elem,
    u_mstore.g_bank[6].v_wr_elem,
    u_mstore.g_bank[5].v_wr_elem,
    u_mstore.g_bank[4].v_wr_elem,
    u_mstore.g_bank[3].v_wr_elem,
    u_mstore.g_bank[2].v_wr_elem,
    u_mstore.g_bank[1].v_wr_elem,
    u_mstore.g_bank[0].v_wr_elem
  };

  // requests as the units make them: V is written through rows only, A and
  // V never need two words of one bank port, and no word is read in the
  // cycle it is written (proved for the Jacobi unit in ej_mstore_sched_prop)
  always_comb begin
    assume (!(ms_v_wr_en_i && ms_v_wr_col_i));
    for (int b = 0; b < EJ_BANKS; b++) begin
      assume (!(ms_a_rd_en_i && ms_v_rd_en_i) || rd_addr_a[b] == rd_addr_v[b]);
      assume (!(wr_hit_a[b] && wr_hit_v[b]) || wr_addr_a[b] == wr_addr_v[b]);
      assume (!(rd_en[b] && wr_en[b] && rd_addr[b] == wr_addr[b]));
    end
  end

  always_comb begin
    assert (banks_hit(a_rd_elem) == '1);
    assert (banks_hit(a_wr_elem) == '1);
    assert (banks_hit(v_rd_elem) == '1);
    assert (banks_hit(v_wr_elem) == '1);
  end

  // watched value
  logic a_known_q;
  logic v_known_q;
  logic [EJ_A_W-1:0] a_value_q;
  logic [EJ_V_W-1:0] v_value_q;
  logic a_write_hit;
  logic v_write_hit;
  logic a_inject_q;
  logic v_inject_q;

  assign a_write_hit = ms_a_wr_en_i && holds(
      ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i
  ) && ms_a_wr_mask_i[place(
      ms_a_wr_col_i
  )];
  assign v_write_hit = ms_v_wr_en_i && holds(
      ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i
  ) && ms_v_wr_mask_i[place(
      ms_v_wr_col_i
  )];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_known_q <= 1'b0;
      v_known_q <= 1'b0;
    end else begin
      if (a_write_hit) a_known_q <= 1'b1;
      if (v_write_hit) v_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (a_write_hit) a_value_q <= ms_a_wr_data_i[EJ_A_W*place(ms_a_wr_col_i)+:EJ_A_W];
    if (v_write_hit) v_value_q <= ms_v_wr_data_i[EJ_V_W*place(ms_v_wr_col_i)+:EJ_V_W];
    if (a_write_hit) a_inject_q <= ms_a_wr_inject_i;
    if (v_write_hit) v_inject_q <= ms_v_wr_inject_i;
  end

  // read check, one cycle later
  logic a_check_q;
  logic v_check_q;
  logic [ELEM_W-1:0] a_place_q;
  logic [ELEM_W-1:0] v_place_q;
  logic [EJ_A_W-1:0] a_expect_q;
  logic [EJ_V_W-1:0] v_expect_q;
  logic a_fail_expect_q;
  logic v_fail_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_check_q <= 1'b0;
      v_check_q <= 1'b0;
    end else begin
      a_check_q <= ms_a_rd_en_i && holds(
          ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i
      ) && a_known_q;
      v_check_q <= ms_v_rd_en_i && holds(
          ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i
      ) && v_known_q;
    end
  end

  always_ff @(posedge clk) begin
    a_place_q  <= place(ms_a_rd_col_i);
    v_place_q  <= place(ms_v_rd_col_i);
    a_expect_q <= a_value_q;
    v_expect_q <= v_value_q;
    a_fail_expect_q <= a_inject_q;
    v_fail_expect_q <= v_inject_q;
  end

`ifndef MISREAD
  always_comb begin
    if (rst_n && a_check_q) assert (ms_a_rd_data_o[EJ_A_W*a_place_q+:EJ_A_W] == a_expect_q);
    if (rst_n && v_check_q) assert (ms_v_rd_data_o[EJ_V_W*v_place_q+:EJ_V_W] == v_expect_q);
  end
`endif

  // bank (i + j) mod 8, address 2i + j / 8
  logic [ELEM_W-1:0] watch_bank;
  logic [EJ_BANK_ADDR_W-1:0] watch_addr;
  logic [EJ_A_W-1:0] a_stored;
  logic [EJ_V_W-1:0] v_stored;

  assign watch_bank = watch_row_i[ELEM_W-1:0] + watch_col_i[ELEM_W-1:0];
  assign watch_addr = {watch_row_i, watch_col_i[3]};

  always_comb begin
    case (watch_bank)
      3'd0: a_stored = u_mstore.g_bank[0].u_ram.g_flop.mem[watch_addr][EJ_A_W-1:0];
      3'd1: a_stored = u_mstore.g_bank[1].u_ram.g_flop.mem[watch_addr][EJ_A_W-1:0];
      3'd2: a_stored = u_mstore.g_bank[2].u_ram.g_flop.mem[watch_addr][EJ_A_W-1:0];
      3'd3: a_stored = u_mstore.g_bank[3].u_ram.g_flop.mem[watch_addr][EJ_A_W-1:0];
      3'd4: a_stored = u_mstore.g_bank[4].u_ram.g_flop.mem[watch_addr][EJ_A_W-1:0];
      3'd5: a_stored = u_mstore.g_bank[5].u_ram.g_flop.mem[watch_addr][EJ_A_W-1:0];
      3'd6: a_stored = u_mstore.g_bank[6].u_ram.g_flop.mem[watch_addr][EJ_A_W-1:0];
      default: a_stored = u_mstore.g_bank[7].u_ram.g_flop.mem[watch_addr][EJ_A_W-1:0];
    endcase
    case (watch_bank)
      3'd0: v_stored = u_mstore.g_bank[0].u_ram.g_flop.mem[watch_addr][EJ_A_W+:EJ_V_W];
      3'd1: v_stored = u_mstore.g_bank[1].u_ram.g_flop.mem[watch_addr][EJ_A_W+:EJ_V_W];
      3'd2: v_stored = u_mstore.g_bank[2].u_ram.g_flop.mem[watch_addr][EJ_A_W+:EJ_V_W];
      3'd3: v_stored = u_mstore.g_bank[3].u_ram.g_flop.mem[watch_addr][EJ_A_W+:EJ_V_W];
      3'd4: v_stored = u_mstore.g_bank[4].u_ram.g_flop.mem[watch_addr][EJ_A_W+:EJ_V_W];
      3'd5: v_stored = u_mstore.g_bank[5].u_ram.g_flop.mem[watch_addr][EJ_A_W+:EJ_V_W];
      3'd6: v_stored = u_mstore.g_bank[6].u_ram.g_flop.mem[watch_addr][EJ_A_W+:EJ_V_W];
      default: v_stored = u_mstore.g_bank[7].u_ram.g_flop.mem[watch_addr][EJ_A_W+:EJ_V_W];
    endcase
  end

  always_comb begin
    if (rst_n && a_known_q) assert (a_stored == a_value_q);
    if (rst_n && v_known_q) assert (v_stored == v_value_q);
  end

  // Parity bits hold data, word address and inject bit with even parity, and
  // a read of the element fails its check exactly when it was injected.
  logic a_parity_stored;
  logic v_parity_stored;
  logic a_read_fail;
  logic v_read_fail;
  logic [ELEM_W-1:0] watch_bank_q;

  always_ff @(posedge clk) begin
    watch_bank_q <= watch_bank;
  end

  always_comb begin
    case (watch_bank)
      3'd0: a_parity_stored = u_mstore.g_bank[0].u_ram.g_flop.mem[watch_addr][EJ_MS_APAR_BIT];
      3'd1: a_parity_stored = u_mstore.g_bank[1].u_ram.g_flop.mem[watch_addr][EJ_MS_APAR_BIT];
      3'd2: a_parity_stored = u_mstore.g_bank[2].u_ram.g_flop.mem[watch_addr][EJ_MS_APAR_BIT];
      3'd3: a_parity_stored = u_mstore.g_bank[3].u_ram.g_flop.mem[watch_addr][EJ_MS_APAR_BIT];
      3'd4: a_parity_stored = u_mstore.g_bank[4].u_ram.g_flop.mem[watch_addr][EJ_MS_APAR_BIT];
      3'd5: a_parity_stored = u_mstore.g_bank[5].u_ram.g_flop.mem[watch_addr][EJ_MS_APAR_BIT];
      3'd6: a_parity_stored = u_mstore.g_bank[6].u_ram.g_flop.mem[watch_addr][EJ_MS_APAR_BIT];
      default: a_parity_stored = u_mstore.g_bank[7].u_ram.g_flop.mem[watch_addr][EJ_MS_APAR_BIT];
    endcase
    case (watch_bank)
      3'd0: v_parity_stored = u_mstore.g_bank[0].v_parity[watch_addr];
      3'd1: v_parity_stored = u_mstore.g_bank[1].v_parity[watch_addr];
      3'd2: v_parity_stored = u_mstore.g_bank[2].v_parity[watch_addr];
      3'd3: v_parity_stored = u_mstore.g_bank[3].v_parity[watch_addr];
      3'd4: v_parity_stored = u_mstore.g_bank[4].v_parity[watch_addr];
      3'd5: v_parity_stored = u_mstore.g_bank[5].v_parity[watch_addr];
      3'd6: v_parity_stored = u_mstore.g_bank[6].v_parity[watch_addr];
      default: v_parity_stored = u_mstore.g_bank[7].v_parity[watch_addr];
    endcase
    a_read_fail = u_mstore.ms_a_rd_fail[watch_bank_q];
    v_read_fail = u_mstore.ms_v_rd_fail[watch_bank_q];
  end

  always_comb begin
    if (rst_n && a_known_q) assert (a_parity_stored == ^{a_value_q, watch_addr, a_inject_q});
    if (rst_n && v_known_q) assert (v_parity_stored == ^{v_value_q, watch_addr, v_inject_q});
`ifndef MISREAD
    if (rst_n && a_check_q) assert (a_read_fail == a_fail_expect_q);
    if (rst_n && v_check_q) assert (v_read_fail == v_fail_expect_q);
`endif
  end

`ifdef MISREAD
  // The read register of every bank is cut free by the task and tied here to
  // the word that the macro serves, which in the watched bank can be any word
  // chosen by misread_i and misread_word_i. Stored words are not touched.
  logic [EJ_BANK_ADDR_W-1:0] serve_addr[EJ_BANKS];

  for (genvar b = 0; b < EJ_BANKS; b++) begin : g_serve
    logic [EJ_MS_WORD_W-1:0] served_q;

    assign serve_addr[b] = (misread_i && watch_bank == b) ? misread_word_i : rd_addr[b];

    always_ff @(posedge clk) begin
      if (rd_en[b]) served_q <= u_mstore.g_bank[b].u_ram.g_flop.mem[serve_addr[b]];
    end

    always_comb begin
      assume (u_mstore.g_bank[b].u_ram.rd_data_o == served_q);
    end
  end

  // A V read alone that keeps the watched element
  logic v_alone;
  logic v_alone_q;
  logic v_alone_qq;
  logic v_col_q;
  logic v_col_qq;
  logic misread_q;
  logic misread_qq;
  logic [EJ_BANK_ADDR_W-1:0] served_word_q;
  logic [EJ_BANK_ADDR_W-1:0] served_word_qq;
  logic a_wrong;
  logic a_wrong_q;
  logic [EJ_MS_WORD_W-1:0] returned;

  assign v_alone = ms_v_rd_en_i && !ms_a_rd_en_i && holds(
      ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i
  ) && ms_v_rd_keep_i[place(
      ms_v_rd_col_i
  )];

  always_comb begin
    case (watch_bank_q)
      3'd0: returned = u_mstore.g_bank[0].u_ram.rd_data_o;
      3'd1: returned = u_mstore.g_bank[1].u_ram.rd_data_o;
      3'd2: returned = u_mstore.g_bank[2].u_ram.rd_data_o;
      3'd3: returned = u_mstore.g_bank[3].u_ram.rd_data_o;
      3'd4: returned = u_mstore.g_bank[4].u_ram.rd_data_o;
      3'd5: returned = u_mstore.g_bank[5].u_ram.rd_data_o;
      3'd6: returned = u_mstore.g_bank[6].u_ram.rd_data_o;
      default: returned = u_mstore.g_bank[7].u_ram.rd_data_o;
    endcase
    a_wrong = ^{returned[EJ_MS_APAR_BIT], returned[EJ_A_W-1:0], watch_addr};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_alone_q  <= 1'b0;
      v_alone_qq <= 1'b0;
    end else begin
      v_alone_q  <= v_alone;
      v_alone_qq <= v_alone_q;
    end
  end

  always_ff @(posedge clk) begin
    v_col_q <= ms_v_rd_col_i;
    v_col_qq <= v_col_q;
    misread_q <= misread_i;
    misread_qq <= misread_q;
    served_word_q <= serve_addr[watch_bank];
    served_word_qq <= served_word_q;
    a_wrong_q <= a_wrong;
  end

  // A's bit wrong for the named word flags an error of A in the phase of the
  // V read, reported in the watched bank or a lower one
  always_comb begin
    if (rst_n && v_alone_qq) begin
      assert (u_mstore.ms_a_err_q[watch_bank] == a_wrong_q);
      if (a_wrong_q) begin
        assert (ms_perr_valid_o && ms_perr_field_o == EJ_MS_FIELD_A);
        assert (ms_perr_phase_o == (v_col_qq ? EJ_MS_PHASE_SPEC : EJ_MS_PHASE_VPASS));
        assert (ms_perr_bank_o <= watch_bank);
      end
    end
  end

  // non-vacuity: another word served to a V row read and a V column read
  always_comb begin
    if (rst_n) begin
      cover (v_alone_qq && misread_qq && served_word_qq != watch_addr && a_wrong_q && !v_col_qq);
      cover (v_alone_qq && misread_qq && served_word_qq != watch_addr && a_wrong_q && v_col_qq);
    end
  end
`endif

  // non-vacuity: A written by row, V read through a column
  logic a_row_written_q;
  logic v_col_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_row_written_q <= 1'b0;
      v_col_read_q <= 1'b0;
    end else begin
      if (a_write_hit) a_row_written_q <= !ms_a_wr_col_i;
      v_col_read_q <= ms_v_rd_col_i;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (a_check_q && a_row_written_q && watch_row_i == 4'd13 && watch_col_i == 4'd6);
      cover (v_check_q && v_col_read_q && watch_row_i == 4'd2 && watch_col_i == 4'd15);
    end
  end

endmodule
