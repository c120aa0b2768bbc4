module ej_mstore (
    clk,
    rst_n,
    ms_a_rd_en_i,
    ms_a_rd_col_i,
    ms_a_rd_line_i,
    ms_a_rd_half_i,
    ms_a_rd_data_o,
    ms_a_wr_en_i,
    ms_a_wr_col_i,
    ms_a_wr_line_i,
    ms_a_wr_half_i,
    ms_a_wr_mask_i,
    ms_a_wr_data_i,
    ms_v_rd_en_i,
    ms_v_rd_col_i,
    ms_v_rd_line_i,
    ms_v_rd_half_i,
    ms_v_rd_data_o,
    ms_v_wr_en_i,
    ms_v_wr_col_i,
    ms_v_wr_line_i,
    ms_v_wr_half_i,
    ms_v_wr_mask_i,
    ms_v_wr_data_i,
    ms_a_rd_keep_i,
    ms_a_rd_off_i,
    ms_v_rd_keep_i,
    ms_v_rd_phase_i,
    ms_a_wr_inject_i,
    ms_v_wr_inject_i,
    ms_perr_valid_o,
    ms_perr_field_o,
    ms_perr_bank_o,
    ms_perr_word_o,
    ms_perr_phase_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire [EJ_BANKS-1:0] ms_a_rd_keep_i;
  input wire ms_a_rd_off_i;
  input wire [EJ_BANKS-1:0] ms_v_rd_keep_i;
  input wire [EJ_MS_PHASE_W-1:0] ms_v_rd_phase_i;
  input wire ms_a_wr_inject_i;
  input wire ms_v_wr_inject_i;
  output wire ms_perr_valid_o;
  output wire ms_perr_field_o;
  output wire [2:0] ms_perr_bank_o;
  output wire [EJ_BANK_ADDR_W-1:0] ms_perr_word_o;
  output wire [EJ_MS_PHASE_W-1:0] ms_perr_phase_o;
  input wire ms_a_rd_en_i;
  input wire ms_a_rd_col_i;
  input wire [EJ_IDX_W-1:0] ms_a_rd_line_i;
  input wire ms_a_rd_half_i;
  output wire [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data_o;
  input wire ms_a_wr_en_i;
  input wire ms_a_wr_col_i;
  input wire [EJ_IDX_W-1:0] ms_a_wr_line_i;
  input wire ms_a_wr_half_i;
  input wire [EJ_BANKS-1:0] ms_a_wr_mask_i;
  input wire [EJ_BANKS*EJ_A_W-1:0] ms_a_wr_data_i;
  input wire ms_v_rd_en_i;
  input wire ms_v_rd_col_i;
  input wire [EJ_IDX_W-1:0] ms_v_rd_line_i;
  input wire ms_v_rd_half_i;
  output wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_o;
  input wire ms_v_wr_en_i;
  input wire ms_v_wr_col_i;
  input wire [EJ_IDX_W-1:0] ms_v_wr_line_i;
  input wire ms_v_wr_half_i;
  input wire [EJ_BANKS-1:0] ms_v_wr_mask_i;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_wr_data_i;

  localparam ROT_W = 3;
  localparam WORD_W = EJ_MS_WORD_W;

  // read side: bank b holds element (b - line) mod 8 of the half
  reg [ROT_W-1:0] ms_a_rd_rot_q;
  reg [ROT_W-1:0] ms_v_rd_rot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_a_rd_rot_q <= {ROT_W{1'b0}};
      ms_v_rd_rot_q <= {ROT_W{1'b0}};
    end else begin
      if (ms_a_rd_en_i) begin
        ms_a_rd_rot_q <= ms_a_rd_line_i[ROT_W-1:0];
      end
      if (ms_v_rd_en_i) begin
        ms_v_rd_rot_q <= ms_v_rd_line_i[ROT_W-1:0];
      end
    end
  end

  // V is never written through a column
  wire ms_unused_v_wr_col = ms_v_wr_col_i;

  reg [EJ_BANKS-1:0] ms_a_chk_q;
  reg [EJ_BANKS-1:0] ms_v_chk_q;
  reg ms_chk_a_rd_q;
  reg ms_chk_off_q;
  reg ms_chk_col_q;
  reg [EJ_IDX_W-1:0] ms_chk_line_q;
  reg ms_chk_half_q;
  reg [EJ_MS_PHASE_W-1:0] ms_chk_phase_q;
  reg [EJ_BANKS-1:0] ms_a_err_q;
  reg [EJ_BANKS-1:0] ms_v_err_q;
  reg ms_err_a_rd_q;
  reg ms_err_off_q;
  reg ms_err_col_q;
  reg [EJ_IDX_W-1:0] ms_err_line_q;
  reg ms_err_half_q;
  reg [EJ_MS_PHASE_W-1:0] ms_err_phase_q;

  wire [EJ_BANKS*WORD_W-1:0] ms_bank_word;
  wire [EJ_BANKS-1:0] ms_a_rd_check;
  wire [EJ_BANKS-1:0] ms_v_rd_check;
  wire [EJ_BANKS-1:0] ms_a_rd_fail;
  wire [EJ_BANKS-1:0] ms_v_rd_fail;

  genvar b;
  generate
    for (b = 0; b < EJ_BANKS; b = b + 1) begin : g_bank
      wire [ROT_W-1:0] a_rd_elem;
      wire [ROT_W-1:0] a_wr_elem;
      wire [ROT_W-1:0] v_rd_elem;
      wire [ROT_W-1:0] v_wr_elem;
      wire [EJ_BANK_ADDR_W-1:0] a_rd_addr;
      wire [EJ_BANK_ADDR_W-1:0] a_wr_addr;
      wire [EJ_BANK_ADDR_W-1:0] v_rd_addr;
      wire [EJ_BANK_ADDR_W-1:0] v_wr_addr;
      wire [ROT_W-1:0] chk_elem;
      wire [EJ_BANK_ADDR_W-1:0] chk_addr;
      wire [ROT_W-1:0] a_out_bank;
      wire [ROT_W-1:0] v_out_bank;
      wire a_wr_hit;
      wire v_wr_hit;
      wire rd_en;
      wire [EJ_BANK_ADDR_W-1:0] rd_addr;
      wire wr_en;
      wire [EJ_BANK_ADDR_W-1:0] wr_addr;
      wire [WORD_W-1:0] wr_mask;
      reg [EJ_A_W-1:0] a_rd_word;
      reg [EJ_V_W-1:0] v_rd_word;
      reg [EJ_A_W-1:0] a_wr_word;
      reg [EJ_V_W-1:0] v_wr_word;
      reg a_wr_keep;
      reg v_wr_keep;
      wire a_wr_parity;
      wire v_wr_parity;
      reg [EJ_BANK_DEPTH-1:0] v_parity;
      reg v_parity_rd_q;
      integer e;

      // element of the access that lands in this bank
      assign a_rd_elem = b[ROT_W-1:0] - ms_a_rd_line_i[ROT_W-1:0];
      assign a_wr_elem = b[ROT_W-1:0] - ms_a_wr_line_i[ROT_W-1:0];
      assign v_rd_elem = b[ROT_W-1:0] - ms_v_rd_line_i[ROT_W-1:0];
      assign v_wr_elem = b[ROT_W-1:0] - ms_v_wr_line_i[ROT_W-1:0];

      // row: 2 line + half, column: 2 (8 half + element) + line / 8
      assign a_rd_addr = ms_a_rd_col_i ?
          {ms_a_rd_half_i, a_rd_elem, ms_a_rd_line_i[EJ_IDX_W-1]} :
          {ms_a_rd_line_i, ms_a_rd_half_i};
      assign a_wr_addr = ms_a_wr_col_i ?
          {ms_a_wr_half_i, a_wr_elem, ms_a_wr_line_i[EJ_IDX_W-1]} :
          {ms_a_wr_line_i, ms_a_wr_half_i};
      assign v_rd_addr = ms_v_rd_col_i ?
          {ms_v_rd_half_i, v_rd_elem, ms_v_rd_line_i[EJ_IDX_W-1]} :
          {ms_v_rd_line_i, ms_v_rd_half_i};
      assign v_wr_addr = {ms_v_wr_line_i, ms_v_wr_half_i};

      // one read serves A and V, and a write merges their masks. The units
      // never need two words of one bank port in a cycle.
      assign a_wr_hit = ms_a_wr_en_i & a_wr_keep;
      assign v_wr_hit = ms_v_wr_en_i & v_wr_keep;
      assign rd_en = ms_a_rd_en_i | ms_v_rd_en_i;
      assign rd_addr = ms_a_rd_en_i ? a_rd_addr : v_rd_addr;
      assign wr_en = a_wr_hit | v_wr_hit;
      assign wr_addr = a_wr_hit ? a_wr_addr : v_wr_addr;
      assign wr_mask = {a_wr_hit, {EJ_V_W{v_wr_hit}}, {EJ_A_W{a_wr_hit}}};

      // even parity over field, word address and inject bit
      assign a_wr_parity = ^{a_wr_word, a_wr_addr, ms_a_wr_inject_i};
      assign v_wr_parity = ^{v_wr_word, v_wr_addr, ms_v_wr_inject_i};

      ej_ram_1r1w #(
          .DEPTH (EJ_BANK_DEPTH),
          .WIDTH (WORD_W),
          .ADDR_W(EJ_BANK_ADDR_W)
      ) u_ram (
          .clk      (clk),
          .rd_en_i  (rd_en),
          .rd_addr_i(rd_addr),
          .rd_data_o(ms_bank_word[b*WORD_W+:WORD_W]),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_mask_i(wr_mask),
          .wr_data_i({a_wr_parity, v_wr_word, a_wr_word})
      );

      // V parity bits beside the macro, read with its enable and address
      always @(posedge clk) begin
        if (v_wr_hit) begin
          v_parity[v_wr_addr] <= v_wr_parity;
        end
        if (rd_en) begin
          v_parity_rd_q <= v_parity[rd_addr];
        end
      end

      // only the elements that the pass keeps are checked
      assign ms_a_rd_check[b] = ms_a_rd_en_i & ms_a_rd_keep_i[a_rd_elem];
      assign ms_v_rd_check[b] = ms_v_rd_en_i & ms_v_rd_keep_i[v_rd_elem];

      // Address of the read, formed again from the registered place rather
      // than taken from the macro port, so that a fault on the bank's address
      // path does not also change the address that the check expects.
      assign chk_elem = b[ROT_W-1:0] - ms_chk_line_q[ROT_W-1:0];
      assign chk_addr = ms_chk_col_q ?
          {ms_chk_half_q, chk_elem, ms_chk_line_q[EJ_IDX_W-1]} : {ms_chk_line_q, ms_chk_half_q};

      // parity trees on the macro read data
      assign ms_a_rd_fail[b] = ^{
        ms_bank_word[b*WORD_W+EJ_MS_APAR_BIT], ms_bank_word[b*WORD_W+:EJ_A_W], chk_addr
      };
      assign ms_v_rd_fail[b] = ^{v_parity_rd_q, ms_bank_word[b*WORD_W+EJ_A_W+:EJ_V_W], chk_addr};

      // output element b comes from bank (b + line) mod 8
      assign a_out_bank = b[ROT_W-1:0] + ms_a_rd_rot_q;
      assign v_out_bank = b[ROT_W-1:0] + ms_v_rd_rot_q;

      always @(*) begin
        a_rd_word = {EJ_A_W{1'b0}};
        v_rd_word = {EJ_V_W{1'b0}};
        a_wr_word = {EJ_A_W{1'b0}};
        v_wr_word = {EJ_V_W{1'b0}};
        a_wr_keep = 1'b0;
        v_wr_keep = 1'b0;
        for (e = 0; e < EJ_BANKS; e = e + 1) begin
          if (a_out_bank == e[ROT_W-1:0]) a_rd_word = ms_bank_word[e*WORD_W+:EJ_A_W];
          if (v_out_bank == e[ROT_W-1:0]) v_rd_word = ms_bank_word[e*WORD_W+EJ_A_W+:EJ_V_W];
          if (a_wr_elem == e[ROT_W-1:0]) begin
            a_wr_word = ms_a_wr_data_i[e*EJ_A_W+:EJ_A_W];
            a_wr_keep = ms_a_wr_mask_i[e];
          end
          if (v_wr_elem == e[ROT_W-1:0]) begin
            v_wr_word = ms_v_wr_data_i[e*EJ_V_W+:EJ_V_W];
            v_wr_keep = ms_v_wr_mask_i[e];
          end
        end
      end

      assign ms_a_rd_data_o[b*EJ_A_W+:EJ_A_W] = a_rd_word;
      assign ms_v_rd_data_o[b*EJ_V_W+:EJ_V_W] = v_rd_word;
    end
  endgenerate

  // check stages: the request's check bits and place are registered with the
  // macro access, and the per-bank results of the parity trees one cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_a_chk_q <= {EJ_BANKS{1'b0}};
      ms_v_chk_q <= {EJ_BANKS{1'b0}};
      ms_chk_a_rd_q <= 1'b0;
      ms_chk_off_q <= 1'b0;
      ms_chk_col_q <= 1'b0;
      ms_chk_line_q <= {EJ_IDX_W{1'b0}};
      ms_chk_half_q <= 1'b0;
      ms_chk_phase_q <= {EJ_MS_PHASE_W{1'b0}};
      ms_a_err_q <= {EJ_BANKS{1'b0}};
      ms_v_err_q <= {EJ_BANKS{1'b0}};
      ms_err_a_rd_q <= 1'b0;
      ms_err_off_q <= 1'b0;
      ms_err_col_q <= 1'b0;
      ms_err_line_q <= {EJ_IDX_W{1'b0}};
      ms_err_half_q <= 1'b0;
      ms_err_phase_q <= {EJ_MS_PHASE_W{1'b0}};
    end else begin
      ms_a_chk_q <= ms_a_rd_check;
      ms_v_chk_q <= ms_v_rd_check;
      ms_chk_a_rd_q <= ms_a_rd_en_i;
      ms_chk_off_q <= ms_a_rd_en_i & ms_a_rd_off_i;
      ms_chk_col_q <= ms_a_rd_en_i ? ms_a_rd_col_i : ms_v_rd_col_i;
      ms_chk_line_q <= ms_a_rd_en_i ? ms_a_rd_line_i : ms_v_rd_line_i;
      ms_chk_half_q <= ms_a_rd_en_i ? ms_a_rd_half_i : ms_v_rd_half_i;
      ms_chk_phase_q <= ms_a_rd_en_i ? {EJ_MS_PHASE_W{1'b0}} : ms_v_rd_phase_i;
      // A V read checks A's bit of its word as well, because V's own bit is
      // read from the named word and cannot show that the macro returned another.
      ms_a_err_q <= (ms_a_chk_q | ms_v_chk_q) & ms_a_rd_fail;
      ms_v_err_q <= ms_v_chk_q & ms_v_rd_fail;
      ms_err_a_rd_q <= ms_chk_a_rd_q;
      ms_err_off_q <= ms_chk_off_q;
      ms_err_col_q <= ms_chk_col_q;
      ms_err_line_q <= ms_chk_line_q;
      ms_err_half_q <= ms_chk_half_q;
      ms_err_phase_q <= ms_chk_phase_q;
    end
  end

  // report: A before V, then the lowest bank
  wire ms_err_a;
  wire [EJ_BANKS-1:0] ms_err_banks;
  wire [ROT_W-1:0] ms_err_elem;
  reg [ROT_W-1:0] ms_err_bank;
  integer k;

  assign ms_err_a = |ms_a_err_q;
  assign ms_err_banks = ms_err_a ? ms_a_err_q : ms_v_err_q;

  always @(*) begin
    ms_err_bank = {ROT_W{1'b0}};
    for (k = EJ_BANKS - 1; k >= 0; k = k - 1) begin
      if (ms_err_banks[k]) ms_err_bank = k[ROT_W-1:0];
    end
  end

  // word of the reported bank, as the read addressed it
  assign ms_err_elem = ms_err_bank - ms_err_line_q[ROT_W-1:0];

  assign ms_perr_valid_o = ms_err_a | (|ms_v_err_q);
  assign ms_perr_field_o = ms_err_a ? EJ_MS_FIELD_A : EJ_MS_FIELD_V;
  assign ms_perr_bank_o = ms_err_bank;
  assign ms_perr_word_o = ms_err_col_q ?
      {ms_err_half_q, ms_err_elem, ms_err_line_q[EJ_IDX_W-1]} : {ms_err_line_q, ms_err_half_q};
  // a V read that names its own phase reports it, for A and V errors alike
  assign ms_perr_phase_o = (ms_err_a & ms_err_a_rd_q) ?
      (ms_err_off_q ? EJ_MS_PHASE_OFF : EJ_MS_PHASE_APASS) :
      (ms_err_phase_q != EJ_MS_PHASE_APASS) ? ms_err_phase_q :
      (ms_err_col_q ? EJ_MS_PHASE_SPEC : EJ_MS_PHASE_VPASS);

endmodule
