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
  localparam WORD_W = EJ_A_W + EJ_V_W;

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

  wire [EJ_BANKS*WORD_W-1:0] ms_bank_word;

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

      // One read serves A and V, and a write merges their masks. The units
      // never need two words of one bank port in a cycle.
      assign a_wr_hit = ms_a_wr_en_i & a_wr_keep;
      assign v_wr_hit = ms_v_wr_en_i & v_wr_keep;
      assign rd_en = ms_a_rd_en_i | ms_v_rd_en_i;
      assign rd_addr = ms_a_rd_en_i ? a_rd_addr : v_rd_addr;
      assign wr_en = a_wr_hit | v_wr_hit;
      assign wr_addr = a_wr_hit ? a_wr_addr : v_wr_addr;
      assign wr_mask = {{EJ_V_W{v_wr_hit}}, {EJ_A_W{a_wr_hit}}};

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
          .wr_data_i({v_wr_word, a_wr_word})
      );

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

  // store parity, not yet used
  assign ms_perr_valid_o = 1'b0;
  assign ms_perr_field_o = 1'b0;
  assign ms_perr_bank_o  = 3'd0;
  assign ms_perr_word_o  = {EJ_BANK_ADDR_W{1'b0}};
  assign ms_perr_phase_o = {EJ_MS_PHASE_W{1'b0}};
  wire ej_mstore_unused_ms_a_rd_keep_i = |ms_a_rd_keep_i;
  wire ej_mstore_unused_ms_a_rd_off_i = |ms_a_rd_off_i;
  wire ej_mstore_unused_ms_v_rd_keep_i = |ms_v_rd_keep_i;
  wire ej_mstore_unused_ms_a_wr_inject_i = |ms_a_wr_inject_i;
  wire ej_mstore_unused_ms_v_wr_inject_i = |ms_v_wr_inject_i;

endmodule
