module ej_prep_fill (
    clk,
    rst_n,
    prep_zram_wr_en_i,
    prep_zram_wr_addr_i,
    prep_zram_wr_data_i,
    prep_fill_start_i,
    prep_fill_y_i,
    prep_fill_count_i,
    prep_fill_offset_i,
    prep_fill_snap_i,
    prep_fill_nbits_i,
    prep_snap_drop_i,
    prep_win_clear_i,
    fill_busy_o,
    fill_done_o,
    prep_snap_o,
    prep_snap_valid_o
);

  `include "ej_defs.vh"

  // calibrated part: 24-bit, at most 2^22 in magnitude
  localparam Z_W = EJ_LANE_A_W;
  localparam PART2_W = 2 * Z_W;
  localparam ZWORD_W = EJ_LANES * PART2_W;
  localparam WORD_W = EJ_SNAP_WORD_W;
  localparam WORD_CNT_W = WORD_W + 1;
  localparam STEP_W = WORD_W + 1;
  localparam [STEP_W-1:0] STEP_TWO = 4'd2;
  localparam ZADDR_W = EJ_SNAP_IDX_W + WORD_W;
  localparam ZWORDS = EJ_SNAPS_MAX * EJ_SNAP_BEATS_MAX;
  localparam NBITS_W = 5;
  localparam SUM_W = Z_W + 1;
  localparam SPREAD_W = SUM_W + EJ_SNAP_W - 1;
  localparam X_W = EJ_SNAP_W + 1;
  localparam BIAS_W = 8;
  localparam [NBITS_W-1:0] ROUND_FROM = 5'd16;
  localparam signed [X_W-1:0] PART_MAX = 17'sh07fff;
  localparam signed [X_W-1:0] PART_MIN = -17'sh08000;

  input wire clk;
  input wire rst_n;
  input wire prep_zram_wr_en_i;
  input wire [ZADDR_W-1:0] prep_zram_wr_addr_i;
  input wire [ZWORD_W-1:0] prep_zram_wr_data_i;
  input wire prep_fill_start_i;
  input wire prep_fill_y_i;
  input wire [EJ_L_W-1:0] prep_fill_count_i;
  input wire [EJ_CH_W-1:0] prep_fill_offset_i;
  input wire [EJ_SNAP_IDX_W-1:0] prep_fill_snap_i;
  input wire [NBITS_W-1:0] prep_fill_nbits_i;
  input wire prep_snap_drop_i;
  input wire prep_win_clear_i;
  output wire fill_busy_o;
  output wire fill_done_o;
  output wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_o;
  output wire prep_snap_valid_o;

  integer i;

  // layout of the running fill
  reg fill_y_q;
  reg [EJ_L_W-1:0] fill_count_q;
  reg [1:0] fill_rot_q;
  reg [WORD_W-1:0] fill_base_q;
  reg [EJ_SNAP_IDX_W-1:0] fill_snap_q;
  reg [NBITS_W-1:0] fill_nbits_q;
  reg [BIAS_W-1:0] fill_bias_q;
  reg [BIAS_W-1:0] fill_bias_neg_q;

  wire [WORD_CNT_W-1:0] fill_words = prep_fill_count_i[EJ_L_W-1:2] +
      {{(WORD_CNT_W - 1) {1'b0}}, |prep_fill_count_i[1:0]};
  wire [STEP_W-1:0] fill_step_end = prep_fill_y_i ? fill_words + 1'b1 : fill_words - 1'b1;
  wire [NBITS_W-1:0] fill_bias_pos = prep_fill_nbits_i - ROUND_FROM;
  wire [BIAS_W-1:0] fill_bias = prep_fill_nbits_i >= ROUND_FROM ?
      {{(BIAS_W - 1) {1'b0}}, 1'b1} << fill_bias_pos : {BIAS_W{1'b0}};

  // read stage
  reg fill_rd_q;
  reg [STEP_W-1:0] fill_step_q;
  reg [STEP_W-1:0] fill_step_last_q;
  wire [WORD_W-1:0] fill_rd_word = !fill_y_q ? fill_step_q[WORD_W-1:0] :
      fill_step_q == {STEP_W{1'b0}} ? {WORD_W{1'b0}} :
      fill_base_q + fill_step_q[WORD_W-1:0] - 1'b1;
  wire [ZWORD_W-1:0] fill_zram_rd_data;

  // add stage
  reg fill_v1_q;
  reg fill_last_v1_q;
  reg [STEP_W-1:0] fill_step_v1_q;
  reg [ZWORD_W-1:0] fill_carry_q;
  reg [PART2_W-1:0] fill_corner_q;
  reg [2*ZWORD_W-PART2_W-1:0] fill_pair;
  reg [ZWORD_W-1:0] fill_lanes;
  reg [EJ_LANES*2*SUM_W-1:0] fill_sum;
  wire fill_out_v1 = !fill_y_q || fill_step_v1_q >= STEP_TWO;
  wire [STEP_W-1:0] fill_word_v1 = fill_y_q ? fill_step_v1_q - STEP_TWO : fill_step_v1_q;

  // shift stage
  reg fill_v2_q;
  reg fill_last_v2_q;
  reg [WORD_W-1:0] fill_word_v2_q;
  reg [EJ_LANES*2*SUM_W-1:0] fill_sum_v2_q;
  reg [EJ_LANES*EJ_CPLX_W-1:0] fill_xword;
  reg [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_q;
  reg prep_snap_valid_q;

  // z plus the rounding constant of rnd(z, s), zero for s <= 0
  function [SUM_W-1:0] round_bias;
    input [Z_W-1:0] part;
    input [BIAS_W-1:0] bias;
    input [BIAS_W-1:0] bias_neg;
    reg [BIAS_W-1:0] add;
    begin
      add = part[Z_W-1] ? bias_neg : bias;
      round_bias = {part[Z_W-1], part} + {{(SUM_W - BIAS_W) {1'b0}}, add};
    end
  endfunction

  // the sum placed 15 bits up and shifted right by n gives z >> s and z << -s alike
  function [EJ_SNAP_W-1:0] norm_part;
    input [SUM_W-1:0] sum;
    input [NBITS_W-1:0] nbits;
    reg [SPREAD_W-1:0] spread;
    reg [X_W-1:0] x;
    begin
      spread = {sum, {(EJ_SNAP_W - 1) {1'b0}}};
      x = spread[{1'b0, nbits}+:X_W];
      if ($signed(x) > PART_MAX) begin
        norm_part = PART_MAX[EJ_SNAP_W-1:0];
      end else if ($signed(x) < PART_MIN) begin
        norm_part = PART_MIN[EJ_SNAP_W-1:0];
      end else begin
        norm_part = x[EJ_SNAP_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (prep_fill_start_i) begin
      fill_y_q <= prep_fill_y_i;
      fill_count_q <= prep_fill_count_i;
      fill_rot_q <= prep_fill_offset_i[1:0];
      fill_base_q <= prep_fill_offset_i[EJ_CH_W-1:2];
      fill_snap_q <= prep_fill_snap_i;
      fill_step_last_q <= fill_step_end;
      fill_nbits_q <= prep_fill_nbits_i;
      fill_bias_q <= fill_bias;
      fill_bias_neg_q <= fill_bias - {{(BIAS_W - 1) {1'b0}}, |fill_bias};
    end
  end

  // word reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_rd_q <= 1'b0;
      fill_step_q <= {STEP_W{1'b0}};
      fill_v1_q <= 1'b0;
      fill_v2_q <= 1'b0;
      prep_snap_valid_q <= 1'b0;
    end else begin
      fill_v1_q <= fill_rd_q;
      fill_v2_q <= fill_v1_q & fill_out_v1;
      if (prep_fill_start_i) begin
        fill_rd_q   <= 1'b1;
        fill_step_q <= {STEP_W{1'b0}};
      end else if (fill_rd_q) begin
        fill_rd_q   <= fill_step_q != fill_step_last_q;
        fill_step_q <= fill_step_q + 1'b1;
      end
      if (prep_win_clear_i || prep_snap_drop_i) begin
        prep_snap_valid_q <= 1'b0;
      end else if (fill_done_o) begin
        prep_snap_valid_q <= 1'b1;
      end
    end
  end

  // calibrated words, {snapshot, channel group}
  ej_ram_1r1w #(
      .DEPTH (ZWORDS),
      .WIDTH (ZWORD_W),
      .ADDR_W(ZADDR_W)
  ) u_zram (
      .clk(clk),
      .rd_en_i(fill_rd_q),
      .rd_addr_i({fill_snap_q, fill_rd_word}),
      .rd_data_o(fill_zram_rd_data),
      .wr_en_i(prep_zram_wr_en_i),
      .wr_addr_i(prep_zram_wr_addr_i),
      .wr_mask_i({(ZWORD_W) {1'b1}}),
      .wr_data_i(prep_zram_wr_data_i)
  );

  // fill tags beside the fill valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_step_v1_q <= {STEP_W{1'b0}};
      fill_last_v1_q <= 1'b0;
      fill_word_v2_q <= {WORD_W{1'b0}};
      fill_last_v2_q <= 1'b0;
    end else begin
      fill_step_v1_q <= fill_step_q;
      fill_last_v1_q <= fill_step_q == fill_step_last_q;
      fill_word_v2_q <= fill_word_v1[WORD_W-1:0];
      fill_last_v2_q <= fill_last_v1_q;
    end
  end

  // The macro gives no data in a cycle after a read without enable, so the y arm
  // keeps the corner and the word before in registers.
  always @(posedge clk) begin
    if (fill_v1_q) begin
      fill_carry_q <= fill_zram_rd_data;
      if (fill_step_v1_q == {STEP_W{1'b0}}) begin
        fill_corner_q <= fill_zram_rd_data[PART2_W-1:0];
      end
    end
  end

  // rotator, corner and element mask
  always @* begin
    fill_pair = {fill_zram_rd_data[ZWORD_W-PART2_W-1:0], fill_carry_q};
    case (fill_rot_q)
      2'd0: fill_lanes = fill_pair[ZWORD_W-1:0];
      2'd1: fill_lanes = fill_pair[PART2_W+:ZWORD_W];
      2'd2: fill_lanes = fill_pair[2*PART2_W+:ZWORD_W];
      default: fill_lanes = fill_pair[3*PART2_W+:ZWORD_W];
    endcase
    if (!fill_y_q) begin
      fill_lanes = fill_zram_rd_data;
    end
    if (fill_y_q && fill_word_v1 == {STEP_W{1'b0}}) begin
      fill_lanes[PART2_W-1:0] = fill_corner_q;
    end
    for (i = 0; i < EJ_LANES; i = i + 1) begin
      if ({1'b0, fill_word_v1[WORD_W-1:0], i[1:0]} >= fill_count_q) begin
        fill_lanes[i*PART2_W+:PART2_W] = {PART2_W{1'b0}};
      end
    end
  end

  always @* begin
    fill_sum   = {EJ_LANES * 2 * SUM_W{1'b0}};
    fill_xword = {EJ_LANES * EJ_CPLX_W{1'b0}};
    for (i = 0; i < 2 * EJ_LANES; i = i + 1) begin
      fill_sum[i*SUM_W+:SUM_W] = round_bias(fill_lanes[i*Z_W+:Z_W], fill_bias_q, fill_bias_neg_q);
      fill_xword[i*EJ_SNAP_W+:EJ_SNAP_W] = norm_part(fill_sum_v2_q[i*SUM_W+:SUM_W], fill_nbits_q);
    end
  end

  always @(posedge clk) begin
    if (fill_v1_q) begin
      fill_sum_v2_q <= fill_sum;
    end
  end

  // prepared snapshot, words beyond the layout stay cleared
  always @(posedge clk) begin
    if (prep_win_clear_i) begin
      prep_snap_q <= {EJ_CH_MAX * EJ_CPLX_W{1'b0}};
    end else if (fill_v2_q) begin
      for (i = 0; i < EJ_SNAP_BEATS_MAX; i = i + 1) begin
        if (fill_word_v2_q == i[WORD_W-1:0]) begin
          prep_snap_q[i*EJ_LANES*EJ_CPLX_W+:EJ_LANES*EJ_CPLX_W] <= fill_xword;
        end
      end
    end
  end

  assign fill_busy_o = fill_rd_q | fill_v1_q | fill_v2_q;
  assign fill_done_o = fill_v2_q & fill_last_v2_q;
  assign prep_snap_o = prep_snap_q;
  assign prep_snap_valid_o = prep_snap_valid_q;

endmodule
