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
    input logic [7:0] v_wr_hit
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
        )];
        v_expect[21*t+:21] <= shadow_v[row_of(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        )][col_of(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        )];
        v_expect_known[t] <= known_v[row_of(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        )][col_of(
            ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t
        )];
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
  assert property (@(posedge clk) disable iff (!rst_n) a_pending |-> !a_mismatch);
  v_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) v_pending |-> !v_mismatch);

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
    })
);
