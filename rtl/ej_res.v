module ej_res (
    clk,
    rst_n,
    spec_ctx_valid_i,
    res_ctx_ready_o,
    spec_ctx_i,
    spec_ctx_hold_i,
    reg_res_base_i,
    reg_res_size_i,
    reg_res_cons_i,
    reg_ring_clear_i,
    res_prod_o,
    res_rec_valid_o,
    dma_rec_ready_i,
    res_rec_addr_o,
    res_rec_data_o,
    dma_rec_done_valid_i,
    dma_rec_done_err_i,
    res_rec_done_o,
    res_wr_err_o,
    res_wr_err_index_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"
  `include "ej_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire spec_ctx_valid_i;
  output wire res_ctx_ready_o;
  // the record takes only the result fields, the tag and the ring position
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_CTX_W-1:0] spec_ctx_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire spec_ctx_hold_i;
  // the ring base ignores its low six bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_ADDR_W-1:0] reg_res_base_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EJ_RING_SIZE_W-1:0] reg_res_size_i;
  input wire [EJ_RING_IDX_W-1:0] reg_res_cons_i;
  input wire reg_ring_clear_i;
  output wire [EJ_RING_IDX_W-1:0] res_prod_o;
  output wire res_rec_valid_o;
  input wire dma_rec_ready_i;
  output wire [EJ_ADDR_W-1:0] res_rec_addr_o;
  output wire [EJ_REC_W-1:0] res_rec_data_o;
  input wire dma_rec_done_valid_i;
  input wire dma_rec_done_err_i;
  output wire res_rec_done_o;
  output wire res_wr_err_o;
  output wire [EJ_RING_IDX_W-1:0] res_wr_err_index_o;

  localparam TAG_W = 32;
  localparam BYTE_W = 8;
  localparam WORD_W = 32;
  localparam HALF_W = 16;
  localparam SLOT_W = EJ_ADDR_W - EJ_RES_RING_ALIGN;
  localparam [EJ_FLAG_W-1:0] ARM0_FLAGS = (1 << EJ_FLAG_SWEEP_CAP) | (1 << EJ_FLAG_FEWER_PEAKS);

  // context fields
  wire [EJ_CODE_W-1:0] ctx_code;
  wire [EJ_FLAG_W-1:0] ctx_flag;
  wire [TAG_W-1:0] ctx_tag;
  wire ctx_ring;
  wire [EJ_RING_IDX_W-1:0] ctx_index;
  wire [EJ_K_W-1:0] ctx_k;
  wire [EJ_SWEEP_W-1:0] ctx_sweeps;
  wire [EJ_EXP_W-1:0] ctx_exp;
  wire [EJ_SAT_W-1:0] ctx_sat;
  wire [EJ_NOISE_W-1:0] ctx_noise;
  wire ctx_arm;
  wire ctx_two_d;
  wire ctx_weak_pair;
  wire [EJ_SWEEP_W-1:0] ctx_sweeps2;
  wire [EJ_ESP_QR_W-1:0] ctx_qr2;

  assign ctx_code = spec_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W];
  assign ctx_flag = spec_ctx_i[EJ_X_FLAG_LSB+:EJ_FLAG_W];
  assign ctx_tag = spec_ctx_i[EJ_X_TAG_LSB+:TAG_W];
  assign ctx_ring = spec_ctx_i[EJ_X_RING_LSB];
  assign ctx_index = spec_ctx_i[EJ_X_INDEX_LSB+:EJ_RING_IDX_W];
  assign ctx_k = spec_ctx_i[EJ_X_K_LSB+:EJ_K_W];
  assign ctx_sweeps = spec_ctx_i[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W];
  assign ctx_exp = spec_ctx_i[EJ_X_EXP_LSB+:EJ_EXP_W];
  assign ctx_sat = spec_ctx_i[EJ_X_SAT_LSB+:EJ_SAT_W];
  assign ctx_noise = spec_ctx_i[EJ_X_NOISE_LSB+:EJ_NOISE_W];
  assign ctx_arm = spec_ctx_i[EJ_X_ARM_LSB];
  assign ctx_two_d = spec_ctx_i[EJ_X_ALT_M_LSB+:EJ_M_W] != {EJ_M_W{1'b0}};
  assign ctx_weak_pair = spec_ctx_i[EJ_X_WEAK_PAIR_LSB];
  assign ctx_sweeps2 = spec_ctx_i[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W];
  assign ctx_qr2 = spec_ctx_i[EJ_X_QR2_LSB+:EJ_ESP_QR_W];

  // Arm 0 of a 2-D job that ends well writes no record. Its x-arm fields wait
  // here for arm 1, whose context carries the pairs and the y-arm fields.
  wire rec_ok;
  wire ctx_hold;
  wire ctx_pairs;
  reg held_q;
  reg [EJ_SWEEP_W-1:0] held_sweeps_q;
  reg [EJ_EXP_W-1:0] held_exp_q;
  reg [EJ_NOISE_W-1:0] held_noise_q;
  reg [EJ_FLAG_W-1:0] held_flag_q;
  reg [EJ_SWEEP_W-1:0] held_sweeps2_q;
  reg [EJ_ESP_QR_W-1:0] held_qr2_q;

  assign rec_ok = ctx_code == EJ_CODE_OK;
  // ej_spec decodes the hold from its flops, which leaves one gate between
  // this port and the ready
  assign ctx_hold = spec_ctx_hold_i;
  assign ctx_pairs = ctx_two_d & ctx_arm & rec_ok;

  wire [EJ_SWEEP_W-1:0] arm0_sweeps = held_q ? held_sweeps_q : {EJ_SWEEP_W{1'b0}};
  wire [EJ_EXP_W-1:0] arm0_exp = held_q ? held_exp_q : {EJ_EXP_W{1'b0}};
  wire [EJ_NOISE_W-1:0] arm0_noise = held_q ? held_noise_q : {EJ_NOISE_W{1'b0}};
  wire [EJ_FLAG_W-1:0] arm0_flag = (held_q & ctx_pairs) ? held_flag_q : {EJ_FLAG_W{1'b0}};
  wire [EJ_SWEEP_W-1:0] arm0_sweeps2 = held_q ? held_sweeps2_q : {EJ_SWEEP_W{1'b0}};
  wire [EJ_ESP_QR_W-1:0] arm0_qr2 = held_q ? held_qr2_q : {EJ_ESP_QR_W{1'b0}};

  // second solve and qr steps, the larger of the two arms in a 2-D record
  wire [EJ_SWEEP_W-1:0] rec_sweeps2 = (ctx_pairs && (arm0_sweeps2 > ctx_sweeps2)) ?
      arm0_sweeps2 : ctx_sweeps2;
  wire [EJ_ESP_QR_W-1:0] rec_qr2 = (ctx_pairs && (arm0_qr2 > ctx_qr2)) ? arm0_qr2 : ctx_qr2;

  // record image
  reg [EJ_REC_W-1:0] rec_d;

  integer n;

  // entries at and beyond k stay zero, flags only go with code ok
  always @(*) begin
    rec_d = {EJ_REC_W{1'b0}};
    if (ctx_code == EJ_CODE_DESC_ERROR) begin
      rec_d[EJ_R_TAG_LSB+EJ_DESC_ERR_RING_BIT] = ctx_ring;
      rec_d[EJ_R_TAG_LSB+:EJ_RING_IDX_W] = ctx_index;
    end else begin
      rec_d[EJ_R_TAG_LSB+:TAG_W] = ctx_tag;
    end
    rec_d[EJ_R_STATUS_LSB+EJ_ST_CODE_LSB+:EJ_CODE_W] = ctx_code;
    if (rec_ok) begin
      rec_d[EJ_R_STATUS_LSB+EJ_ST_FLAG_LSB+:EJ_FLAG_W] = ctx_flag | arm0_flag;
      rec_d[EJ_R_STATUS_LSB+EJ_ST_TWO_D_BIT] = ctx_two_d;
      rec_d[EJ_R_K_LSB+:EJ_K_W] = ctx_k;
      rec_d[EJ_R_SAT_LSB+:EJ_SAT_W] = ctx_sat;
      rec_d[EJ_R_SWEEPS2_LSB+:EJ_SWEEP_W] = rec_sweeps2;
      rec_d[EJ_R_QR2_LSB+:EJ_ESP_QR_W] = rec_qr2;
      for (n = 0; n < EJ_K_MAX; n = n + 1) begin
        if (n < ctx_k) begin
          rec_d[EJ_R_ANGLE_LSB+n*HALF_W+:EJ_Q15_W] =
              spec_ctx_i[EJ_X_ANGLE_LSB+n*EJ_Q15_W+:EJ_Q15_W];
          rec_d[EJ_R_PEAKM_LSB+n*HALF_W+:EJ_PEAK_W] =
              spec_ctx_i[EJ_X_PEAKM_LSB+n*EJ_PEAK_W+:EJ_PEAK_W];
          rec_d[EJ_R_PEAKE_LSB+n*BYTE_W+:EJ_PEAK_EXP_W] =
              spec_ctx_i[EJ_X_PEAKE_LSB+n*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W];
        end
      end

      // 2-D record: x arm from the held arm 0, y arm and v in the eigenvalue bytes
      if (ctx_pairs) begin
        rec_d[EJ_R_STATUS_LSB+EJ_ST_WEAK_PAIR_BIT] = ctx_weak_pair;
        rec_d[EJ_R_SWEEPS_LSB+:EJ_SWEEP_W] = arm0_sweeps;
        rec_d[EJ_R_EXP_LSB+:EJ_EXP_W] = arm0_exp;
        rec_d[EJ_R_NOISE_LSB+:WORD_W] = {
          {(WORD_W - EJ_NOISE_W) {arm0_noise[EJ_NOISE_W-1]}}, arm0_noise
        };
        rec_d[EJ_R_SWEEPS_Y_LSB+:EJ_SWEEP_W] = ctx_sweeps;
        rec_d[EJ_R_EXP_Y_LSB+:EJ_EXP_W] = ctx_exp;
        rec_d[EJ_R_NOISE_Y_LSB+:WORD_W] = {
          {(WORD_W - EJ_NOISE_W) {ctx_noise[EJ_NOISE_W-1]}}, ctx_noise
        };
        for (n = 0; n < EJ_K_MAX; n = n + 1) begin
          if (n < ctx_k) begin
            rec_d[EJ_R_ANGLE_Y_LSB+n*HALF_W+:EJ_Q15_W] =
                spec_ctx_i[EJ_X_ANGLE_Y_LSB+n*EJ_Q15_W+:EJ_Q15_W];
          end
        end
      end else begin
        rec_d[EJ_R_SWEEPS_LSB+:EJ_SWEEP_W] = ctx_sweeps;
        rec_d[EJ_R_EXP_LSB+:EJ_EXP_W] = ctx_exp;
        rec_d[EJ_R_NOISE_LSB+:WORD_W] = {
          {(WORD_W - EJ_NOISE_W) {ctx_noise[EJ_NOISE_W-1]}}, ctx_noise
        };
        for (n = 0; n < EJ_K_MAX; n = n + 1) begin
          if (n < ctx_k) begin
            rec_d[EJ_R_EIG_LSB+n*EJ_R_EIG_W+:EJ_R_EIG_W] = {
              {(EJ_R_EIG_W - EJ_A_W) {spec_ctx_i[EJ_X_EIG_LSB+n*EJ_A_W+EJ_A_W-1]}},
              spec_ctx_i[EJ_X_EIG_LSB+n*EJ_A_W+:EJ_A_W]
            };
          end
        end
      end
    end
  end

  // result ring position
  reg res_live_q;
  reg res_busy_q;
  reg rec_valid_q;
  reg [EJ_REC_W-1:0] rec_q;
  reg [EJ_ADDR_W-1:0] rec_addr_q;
  reg [EJ_RING_IDX_W-1:0] prod_q;
  reg rec_done_q;
  reg wr_err_q;
  reg [EJ_RING_IDX_W-1:0] wr_err_index_q;

  wire [EJ_RING_SIZE_W-1:0] prod_inc;
  wire [EJ_RING_IDX_W-1:0] prod_next;
  wire ring_full;
  wire ctx_take;
  wire hold_take;
  wire rec_take;
  wire [SLOT_W-1:0] slot_addr;

  assign prod_inc = {1'b0, prod_q} + 1'b1;
  assign prod_next = (prod_inc == reg_res_size_i) ? {EJ_RING_IDX_W{1'b0}} : prod_inc[EJ_RING_IDX_W-1:0];
  // a ring of size 0 counts as full until software sets a size
  assign ring_full = (prod_next == reg_res_cons_i) | (reg_res_size_i == {EJ_RING_SIZE_W{1'b0}});

  // a held arm 0 needs no ring space and may pass a record write in progress
  assign res_ctx_ready_o = res_live_q & (ctx_hold ? ~held_q : ~res_busy_q & ~ring_full);
  assign hold_take = res_ctx_ready_o & spec_ctx_valid_i & ctx_hold;
  assign ctx_take = res_ctx_ready_o & spec_ctx_valid_i & ~ctx_hold;
  assign rec_take = rec_valid_q & dma_rec_ready_i;
  assign slot_addr = reg_res_base_i[EJ_ADDR_W-1:EJ_RES_RING_ALIGN] +
      {{(SLOT_W - EJ_RING_IDX_W) {1'b0}}, prod_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_live_q  <= 1'b0;
      res_busy_q  <= 1'b0;
      rec_valid_q <= 1'b0;
    end else begin
      res_live_q <= 1'b1;
      if (ctx_take) begin
        res_busy_q <= 1'b1;
      end else if (dma_rec_done_valid_i) begin
        res_busy_q <= 1'b0;
      end
      if (ctx_take) begin
        rec_valid_q <= 1'b1;
      end else if (rec_take) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  // any record consumes the held arm 0, so none of it reaches a later job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (hold_take) begin
      held_q <= 1'b1;
    end else if (ctx_take) begin
      held_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hold_take) begin
      held_sweeps_q <= ctx_sweeps;
      held_exp_q <= ctx_exp;
      held_noise_q <= ctx_noise;
      held_flag_q <= ctx_flag & ARM0_FLAGS;
      held_sweeps2_q <= ctx_sweeps2;
      held_qr2_q <= ctx_qr2;
    end
  end

  always @(posedge clk) begin
    if (ctx_take) begin
      rec_q <= rec_d;
      rec_addr_q <= {slot_addr, {EJ_RES_RING_ALIGN{1'b0}}};
    end
  end

  // the producer index stays on a failed write and the next record reuses the slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_q <= {EJ_RING_IDX_W{1'b0}};
      rec_done_q <= 1'b0;
      wr_err_q <= 1'b0;
      wr_err_index_q <= {EJ_RING_IDX_W{1'b0}};
    end else begin
      if (reg_ring_clear_i) begin
        prod_q <= {EJ_RING_IDX_W{1'b0}};
      end else if (dma_rec_done_valid_i & ~dma_rec_done_err_i) begin
        prod_q <= prod_next;
      end
      rec_done_q <= dma_rec_done_valid_i;
      wr_err_q   <= dma_rec_done_valid_i & dma_rec_done_err_i;
      if (dma_rec_done_valid_i & dma_rec_done_err_i) begin
        wr_err_index_q <= prod_q;
      end
    end
  end

  assign res_prod_o = prod_q;
  assign res_rec_valid_o = rec_valid_q;
  assign res_rec_addr_o = rec_addr_q;
  assign res_rec_data_o = rec_q;
  assign res_rec_done_o = rec_done_q;
  assign res_wr_err_o = wr_err_q;
  assign res_wr_err_index_o = wr_err_index_q;

endmodule
