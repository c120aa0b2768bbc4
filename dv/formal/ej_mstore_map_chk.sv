module ej_mstore_map_chk (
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
    input logic [8*5-1:0] a_wr_addr,
    input logic [8*5-1:0] v_rd_addr,
    input logic [8*5-1:0] v_wr_addr,
    input logic [7:0] bank_rd_en,
    input logic [8*5-1:0] bank_rd_addr,
    input logic [7:0] bank_wr_en,
    input logic [8*5-1:0] bank_wr_addr,
    input logic [8*32-1:0] flip_count,
    input logic [8*32-1:0] misread_count
);

  localparam BANKS = 8;
  localparam ELEM_W = 3;
  localparam ADDR_W = 5;
  localparam A_W = 24;
  localparam V_W = 21;

  function automatic logic [BANKS-1:0] banks_hit(logic [BANKS*ELEM_W-1:0] elem);
    logic [BANKS-1:0] seen;
    seen = '0;
    for (int b = 0; b < BANKS; b++) seen[elem[ELEM_W*b+:ELEM_W]] = 1'b1;
    return seen;
  endfunction

  // bank (i + j) mod 8, address 2i + j / 8
  function automatic logic placed(logic col, logic [3:0] line, logic half,
                                  logic [BANKS*ELEM_W-1:0] elem, logic [BANKS*ADDR_W-1:0] addr);
    logic [3:0] row;
    logic [3:0] column;
    placed = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      row = col ? {half, elem[ELEM_W*b+:ELEM_W]} : line;
      column = col ? line : {half, elem[ELEM_W*b+:ELEM_W]};
      if (row[ELEM_W-1:0] + column[ELEM_W-1:0] != b[ELEM_W-1:0]) placed = 1'b0;
      if (addr[ADDR_W*b+:ADDR_W] != {row, column[3]}) placed = 1'b0;
    end
  endfunction

  a_rd_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ms_a_rd_en_i |-> banks_hit(
      a_rd_elem
  ) == '1 && placed(
      ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i, a_rd_elem, a_rd_addr
  ));
  a_wr_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ms_a_wr_en_i |-> banks_hit(
      a_wr_elem
  ) == '1 && placed(
      ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i, a_wr_elem, a_wr_addr
  ));
  v_rd_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ms_v_rd_en_i |-> banks_hit(
      v_rd_elem
  ) == '1 && placed(
      ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, v_rd_elem, v_rd_addr
  ));
  v_wr_banks :
  assert property (@(posedge clk) disable iff (!rst_n) ms_v_wr_en_i |-> banks_hit(
      v_wr_elem
  ) == '1 && placed(
      ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i, v_wr_elem, v_wr_addr
  ));

  // the macro returns unknown data for a read of the word written in the same cycle
  function automatic logic word_clash(logic [BANKS-1:0] rd_en, logic [BANKS*ADDR_W-1:0] rd_addr,
                                      logic [BANKS-1:0] wr_en, logic [BANKS*ADDR_W-1:0] wr_addr);
    word_clash = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (rd_en[b] && wr_en[b] && rd_addr[ADDR_W*b+:ADDR_W] == wr_addr[ADDR_W*b+:ADDR_W]) begin
        word_clash = 1'b1;
      end
    end
  endfunction

  read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) !word_clash(
      bank_rd_en, bank_rd_addr, bank_wr_en, bank_wr_addr
  ));

  // The macro model counts the bits that the testbench flips but names neither
  // the word nor the bit, so a flip drops every element of its bank from the
  // check until the element is written again.
  logic [ 8*32-1:0] flip_count_q;
  logic [BANKS-1:0] flipped;

  always_ff @(posedge clk) begin
    flip_count_q <= flip_count;
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) flipped[b] = flip_count[32*b+:32] != flip_count_q[32*b+:32];
  end

  // a read served by a misread of the model returns another word
  logic [8*32-1:0] misread_count_q;
  logic misread;

  always_ff @(posedge clk) begin
    misread_count_q <= misread_count;
  end

  assign misread = misread_count != misread_count_q;

  function automatic logic in_flipped(logic [7:0] index);
    logic [2:0] bank;
    bank = index[6:4] + index[2:0];
    return flipped[bank];
  endfunction

  // shadow matrices
  logic [A_W-1:0] a_value_q [16][16];
  logic [V_W-1:0] v_value_q [16][16];
  logic [  255:0] a_known_q;
  logic [  255:0] v_known_q;

  function automatic logic [7:0] element(logic col, logic [3:0] line, logic half, int t);
    logic [3:0] along;
    along = {half, 3'(t)};
    return col ? {along, line} : {line, along};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_known_q <= '0;
      v_known_q <= '0;
    end else begin
      for (int e = 0; e < 256; e++) begin
        if (in_flipped(8'(e))) begin
          a_known_q[e] <= 1'b0;
          v_known_q[e] <= 1'b0;
        end
      end
      for (int t = 0; t < BANKS; t++) begin
        if (ms_a_wr_en_i && ms_a_wr_mask_i[t]) begin
          a_known_q[element(ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i, t)] <= 1'b1;
        end
        if (ms_v_wr_en_i && ms_v_wr_mask_i[t]) begin
          v_known_q[element(ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i, t)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < BANKS; t++) begin
      logic [7:0] a_index;
      logic [7:0] v_index;
      a_index = element(ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i, t);
      v_index = element(ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i, t);
      if (ms_a_wr_en_i && ms_a_wr_mask_i[t]) begin
        a_value_q[a_index[7:4]][a_index[3:0]] <= ms_a_wr_data_i[A_W*t+:A_W];
      end
      if (ms_v_wr_en_i && ms_v_wr_mask_i[t]) begin
        v_value_q[v_index[7:4]][v_index[3:0]] <= ms_v_wr_data_i[V_W*t+:V_W];
      end
    end
  end

  // a read sees the value from before a same-cycle write
  logic a_check_q;
  logic v_check_q;
  logic [BANKS-1:0] a_expect_known_q;
  logic [BANKS-1:0] v_expect_known_q;
  logic [BANKS*A_W-1:0] a_expect_q;
  logic [BANKS*V_W-1:0] v_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_check_q <= 1'b0;
      v_check_q <= 1'b0;
    end else begin
      a_check_q <= ms_a_rd_en_i;
      v_check_q <= ms_v_rd_en_i;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < BANKS; t++) begin
      logic [7:0] a_index;
      logic [7:0] v_index;
      a_index = element(ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i, t);
      v_index = element(ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, t);
      a_expect_known_q[t] <= a_known_q[a_index] && !in_flipped(a_index);
      v_expect_known_q[t] <= v_known_q[v_index] && !in_flipped(v_index);
      a_expect_q[A_W*t+:A_W] <= a_value_q[a_index[7:4]][a_index[3:0]];
      v_expect_q[V_W*t+:V_W] <= v_value_q[v_index[7:4]][v_index[3:0]];
    end
  end

  function automatic logic a_matches();
    a_matches = 1'b1;
    for (int t = 0; t < BANKS; t++) begin
      if (a_expect_known_q[t] && ms_a_rd_data_o[A_W*t+:A_W] != a_expect_q[A_W*t+:A_W]) begin
        a_matches = 1'b0;
      end
    end
  endfunction

  function automatic logic v_matches();
    v_matches = 1'b1;
    for (int t = 0; t < BANKS; t++) begin
      if (v_expect_known_q[t] && ms_v_rd_data_o[V_W*t+:V_W] != v_expect_q[V_W*t+:V_W]) begin
        v_matches = 1'b0;
      end
    end
  endfunction

  a_read_returns_write :
  assert property (@(posedge clk) disable iff (!rst_n) a_check_q && !misread |-> a_matches());
  v_read_returns_write :
  assert property (@(posedge clk) disable iff (!rst_n) v_check_q && !misread |-> v_matches());

  a_column_after_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_a_wr_en_i && !ms_a_wr_col_i ##[1:$] ms_a_rd_en_i && ms_a_rd_col_i);

endmodule

bind ej_mstore ej_mstore_map_chk u_mstore_map_chk (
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
    .bank_rd_en({
      g_bank[7].rd_en,
      g_bank[6].rd_en,
      g_bank[5].rd_en,
      g_bank[4].rd_en,
      g_bank[3].rd_en,
      g_bank[2].rd_en,
      g_bank[1].rd_en,
      g_bank[0].rd_en
    }),
    .bank_rd_addr({
      g_bank[7].rd_addr,
      g_bank[6].rd_addr,
      g_bank[5].rd_addr,
      g_bank[4].rd_addr,
      g_bank[3].rd_addr,
      g_bank[2].rd_addr,
      g_bank[1].rd_addr,
      g_bank[0].rd_addr
    }),
    .bank_wr_en({
      g_bank[7].wr_en,
      g_bank[6].wr_en,
      g_bank[5].wr_en,
      g_bank[4].wr_en,
      g_bank[3].wr_en,
      g_bank[2].wr_en,
      g_bank[1].wr_en,
      g_bank[0].wr_en
    }),
    .bank_wr_addr({
      g_bank[7].wr_addr,
      g_bank[6].wr_addr,
      g_bank[5].wr_addr,
      g_bank[4].wr_addr,
      g_bank[3].wr_addr,
      g_bank[2].wr_addr,
      g_bank[1].wr_addr,
      g_bank[0].wr_addr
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
