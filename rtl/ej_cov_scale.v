module ej_cov_scale (
    clk,
    rst_n,
    cov_start_i,
    cov_m_i,
    cov_load_i,
    cov_diag_valid_i,
    cov_diag_last_i,
    cov_diag_i,
    cov_val_valid_i,
    cov_val_odd_i,
    cov_val_diag_i,
    cov_val_live_i,
    cov_val_slot_i,
    cov_val_row_i,
    cov_val_pair_i,
    cov_val_i,
    scale_exp_valid_o,
    scale_sh_o,
    scale_zero_o,
    scale_busy_o,
    scale_trace_o,
    scale_ms_a_wr_en_o,
    scale_ms_a_wr_col_o,
    scale_ms_a_wr_line_o,
    scale_ms_a_wr_half_o,
    scale_ms_a_wr_mask_o,
    scale_ms_a_wr_data_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  localparam PAIR_W = EJ_IDX_W - 1;
  localparam SH_W = 5;
  localparam LOG_W = 6;
  localparam EXP_STAGES = 2;

  input wire clk;
  input wire rst_n;
  input wire cov_start_i;
  input wire [EJ_M_W-1:0] cov_m_i;
  input wire [EJ_LOAD_W-1:0] cov_load_i;
  input wire cov_diag_valid_i;
  input wire cov_diag_last_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] cov_diag_i;
  input wire cov_val_valid_i;
  input wire cov_val_odd_i;
  input wire cov_val_diag_i;
  input wire cov_val_live_i;
  input wire cov_val_slot_i;
  input wire [EJ_IDX_W-1:0] cov_val_row_i;
  input wire [PAIR_W-1:0] cov_val_pair_i;
  input wire [EJ_COV_ACC_W-1:0] cov_val_i;
  output wire scale_exp_valid_o;
  output wire [SH_W-1:0] scale_sh_o;
  output wire scale_zero_o;
  output wire scale_busy_o;
  output wire [EJ_X_TRACE_W-1:0] scale_trace_o;
  output wire scale_ms_a_wr_en_o;
  output wire scale_ms_a_wr_col_o;
  output wire [EJ_IDX_W-1:0] scale_ms_a_wr_line_o;
  output wire scale_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] scale_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] scale_ms_a_wr_data_o;

  localparam [LOG_W-1:0] A_TOP = 6'd21;
  localparam [EJ_LOAD_W-1:0] LOAD_MAX = 6'd46;
  localparam [EJ_COV_TRACE_W-1:0] ONE = {{(EJ_COV_TRACE_W - 1) {1'b0}}, 1'b1};
  localparam [EJ_COV_TRACE_W-1:0] NONE = {EJ_COV_TRACE_W{1'b0}};

  integer i;

  // trace of the diagonal groups of every snapshot
  reg [EJ_ACC_W:0] scale_low_s1;
  reg [EJ_ACC_W:0] scale_high_s1;
  reg scale_valid_s1;
  reg scale_last_s1;
  reg [EJ_ACC_W+1:0] scale_sum_s2;
  reg scale_valid_s2;
  reg scale_last_s2;
  reg [EJ_COV_TRACE_W-1:0] scale_trace_q;
  reg scale_trace_done_q;

  always @(posedge clk) begin
    scale_low_s1 <= {1'b0, cov_diag_i[0+:EJ_ACC_W]} + {1'b0, cov_diag_i[EJ_ACC_W+:EJ_ACC_W]};
    scale_high_s1 <= {1'b0, cov_diag_i[2*EJ_ACC_W+:EJ_ACC_W]} +
        {1'b0, cov_diag_i[3*EJ_ACC_W+:EJ_ACC_W]};
    scale_sum_s2 <= {1'b0, scale_low_s1} + {1'b0, scale_high_s1};
    if (cov_start_i) begin
      scale_trace_q <= NONE;
    end else if (scale_valid_s2) begin
      scale_trace_q <= scale_trace_q + {{(EJ_COV_TRACE_W - EJ_ACC_W - 2) {1'b0}}, scale_sum_s2};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_s1 <= 1'b0;
      scale_last_s1 <= 1'b0;
      scale_valid_s2 <= 1'b0;
      scale_last_s2 <= 1'b0;
      scale_trace_done_q <= 1'b0;
    end else begin
      scale_valid_s1 <= cov_diag_valid_i;
      scale_last_s1 <= cov_diag_valid_i & cov_diag_last_i;
      scale_valid_s2 <= scale_valid_s1;
      scale_last_s2 <= scale_last_s1;
      scale_trace_done_q <= scale_last_s2;
    end
  end

  // loading and exponent
  reg [EXP_STAGES-1:0] scale_stage_q;
  reg [EJ_COV_TRACE_W-1:0] scale_delta_q;
  reg [EJ_COV_TRACE_W-1:0] scale_loaded_q;
  reg [SH_W-1:0] scale_sh_q;
  reg scale_zero_q;
  reg scale_exp_valid_q;
  reg [LOG_W-1:0] scale_lead;

  wire scale_load_on = cov_load_i != {EJ_LOAD_W{1'b0}} && cov_load_i <= LOAD_MAX;
  wire [EJ_LOAD_W-1:0] scale_load_half = cov_load_i - 1'b1;
  wire [LOG_W-1:0] scale_sh_wide = scale_lead - A_TOP;
  wire [EJ_COV_TRACE_W-1:0] scale_round = scale_trace_q + (ONE << scale_load_half);
  wire [EJ_COV_TRACE_W-1:0] scale_bias = scale_sh_q == {SH_W{1'b0}} ? NONE : ONE << (scale_sh_q - 1'b1);

  function [EJ_COV_TRACE_W-1:0] csa_sum;
    input [EJ_COV_TRACE_W-1:0] a;
    input [EJ_COV_TRACE_W-1:0] b;
    input [EJ_COV_TRACE_W-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [EJ_COV_TRACE_W-1:0] csa_carry;
    input [EJ_COV_TRACE_W-1:0] a;
    input [EJ_COV_TRACE_W-1:0] b;
    input [EJ_COV_TRACE_W-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // trace plus M times the loading, from the bits of M in a carry-save tree
  function [EJ_COV_TRACE_W-1:0] loaded_trace;
    input [EJ_COV_TRACE_W-1:0] trace;
    input [EJ_COV_TRACE_W-1:0] delta;
    input [EJ_M_W-1:0] m;
    reg [EJ_COV_TRACE_W-1:0] term0;
    reg [EJ_COV_TRACE_W-1:0] term1;
    reg [EJ_COV_TRACE_W-1:0] term2;
    reg [EJ_COV_TRACE_W-1:0] term3;
    reg [EJ_COV_TRACE_W-1:0] term4;
    reg [EJ_COV_TRACE_W-1:0] sum1;
    reg [EJ_COV_TRACE_W-1:0] carry1;
    reg [EJ_COV_TRACE_W-1:0] sum2;
    reg [EJ_COV_TRACE_W-1:0] carry2;
    reg [EJ_COV_TRACE_W-1:0] sum3;
    reg [EJ_COV_TRACE_W-1:0] carry3;
    reg [EJ_COV_TRACE_W-1:0] sum4;
    reg [EJ_COV_TRACE_W-1:0] carry4;
    begin
      term0 = m[0] ? delta : NONE;
      term1 = m[1] ? delta << 1 : NONE;
      term2 = m[2] ? delta << 2 : NONE;
      term3 = m[3] ? delta << 3 : NONE;
      term4 = m[4] ? delta << 4 : NONE;

      sum1 = csa_sum(trace, term0, term1);
      carry1 = csa_carry(trace, term0, term1);
      sum2 = csa_sum(term2, term3, term4);
      carry2 = csa_carry(term2, term3, term4);

      sum3 = csa_sum(sum1, carry1, sum2);
      carry3 = csa_carry(sum1, carry1, sum2);

      sum4 = csa_sum(sum3, carry3, carry2);
      carry4 = csa_carry(sum3, carry3, carry2);

      loaded_trace = sum4 + carry4;
    end
  endfunction

  always @* begin
    scale_lead = {LOG_W{1'b0}};
    for (i = 0; i < EJ_COV_TRACE_W; i = i + 1) begin
      if (scale_loaded_q[i]) begin
        scale_lead = i[LOG_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_stage_q <= {EXP_STAGES{1'b0}};
      scale_exp_valid_q <= 1'b0;
    end else begin
      scale_stage_q <= {scale_stage_q[EXP_STAGES-2:0], scale_trace_done_q};
      if (cov_start_i) begin
        scale_exp_valid_q <= 1'b0;
      end else if (scale_stage_q[EXP_STAGES-1]) begin
        scale_exp_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    // loading, the trace shifted right with rounding
    if (scale_trace_done_q) begin
      scale_delta_q <= scale_load_on ? scale_round >> cov_load_i : NONE;
    end
    if (scale_stage_q[0]) begin
      scale_loaded_q <= loaded_trace(scale_trace_q, scale_delta_q, cov_m_i);
    end

    // shift that places the loaded trace in [2^21, 2^22)
    if (scale_stage_q[1]) begin
      scale_sh_q <= scale_lead < A_TOP ? {SH_W{1'b0}} : scale_sh_wide[SH_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_zero_q <= 1'b0;
    end else if (scale_stage_q[1]) begin
      scale_zero_q <= scale_loaded_q == NONE;
    end
  end

  // rounding of one value per cycle: loading, rounding constant, shift
  reg scale_wb_valid_q;
  reg scale_wb_odd_q;
  reg scale_wb_diag_q;
  reg scale_wb_live_q;
  reg scale_wb_slot_q;
  reg [EJ_IDX_W-1:0] scale_wb_row_q;
  reg [PAIR_W-1:0] scale_wb_pair_q;
  reg [EJ_COV_TRACE_W-1:0] scale_wb_val_q;
  reg scale_wc_valid_q;
  reg scale_wc_odd_q;
  reg scale_wc_diag_q;
  reg scale_wc_live_q;
  reg scale_wc_slot_q;
  reg [EJ_IDX_W-1:0] scale_wc_row_q;
  reg [PAIR_W-1:0] scale_wc_pair_q;
  reg [EJ_COV_TRACE_W-1:0] scale_wc_val_q;
  reg scale_wd_valid_q;
  reg scale_wd_odd_q;
  reg scale_wd_diag_q;
  reg scale_wd_live_q;
  reg scale_wd_slot_q;
  reg [EJ_IDX_W-1:0] scale_wd_row_q;
  reg [PAIR_W-1:0] scale_wd_pair_q;
  reg [EJ_A_W-1:0] scale_wd_code_q;

  wire [EJ_COV_TRACE_W-1:0] scale_val_wide = {
    {(EJ_COV_TRACE_W - EJ_COV_ACC_W) {cov_val_i[EJ_COV_ACC_W-1]}}, cov_val_i
  };
  wire scale_wb_neg = scale_wb_val_q[EJ_COV_TRACE_W-1] & (scale_sh_q != {SH_W{1'b0}});
  wire [EJ_COV_TRACE_W-1:0] scale_wc_shifted = $signed(scale_wc_val_q) >>> scale_sh_q;

  always @(posedge clk) begin
    scale_wb_val_q  <= scale_val_wide + (cov_val_diag_i ? scale_delta_q : NONE);
    scale_wc_val_q  <= scale_wb_val_q + scale_bias - {{(EJ_COV_TRACE_W - 1) {1'b0}}, scale_wb_neg};
    scale_wd_code_q <= scale_wc_shifted[EJ_A_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_wb_valid_q <= 1'b0;
      scale_wb_odd_q   <= 1'b0;
      scale_wb_diag_q  <= 1'b0;
      scale_wb_live_q  <= 1'b0;
      scale_wb_slot_q  <= 1'b0;
      scale_wb_row_q   <= {EJ_IDX_W{1'b0}};
      scale_wb_pair_q  <= {PAIR_W{1'b0}};
      scale_wc_valid_q <= 1'b0;
      scale_wc_odd_q   <= 1'b0;
      scale_wc_diag_q  <= 1'b0;
      scale_wc_live_q  <= 1'b0;
      scale_wc_slot_q  <= 1'b0;
      scale_wc_row_q   <= {EJ_IDX_W{1'b0}};
      scale_wc_pair_q  <= {PAIR_W{1'b0}};
      scale_wd_valid_q <= 1'b0;
      scale_wd_odd_q   <= 1'b0;
      scale_wd_diag_q  <= 1'b0;
      scale_wd_live_q  <= 1'b0;
      scale_wd_slot_q  <= 1'b0;
      scale_wd_row_q   <= {EJ_IDX_W{1'b0}};
      scale_wd_pair_q  <= {PAIR_W{1'b0}};
    end else begin
      scale_wb_valid_q <= cov_val_valid_i;
      scale_wb_odd_q   <= cov_val_odd_i;
      scale_wb_diag_q  <= cov_val_diag_i;
      scale_wb_live_q  <= cov_val_live_i;
      scale_wb_slot_q  <= cov_val_slot_i;
      scale_wb_row_q   <= cov_val_row_i;
      scale_wb_pair_q  <= cov_val_pair_i;
      scale_wc_valid_q <= scale_wb_valid_q;
      scale_wc_odd_q   <= scale_wb_odd_q;
      scale_wc_diag_q  <= scale_wb_diag_q;
      scale_wc_live_q  <= scale_wb_live_q;
      scale_wc_slot_q  <= scale_wb_slot_q;
      scale_wc_row_q   <= scale_wb_row_q;
      scale_wc_pair_q  <= scale_wb_pair_q;
      scale_wd_valid_q <= scale_wc_valid_q;
      scale_wd_odd_q   <= scale_wc_odd_q;
      scale_wd_diag_q  <= scale_wc_diag_q;
      scale_wd_live_q  <= scale_wc_live_q;
      scale_wd_slot_q  <= scale_wc_slot_q;
      scale_wd_row_q   <= scale_wc_row_q;
      scale_wd_pair_q  <= scale_wc_pair_q;
    end
  end

  // row segment, then the column segment of the same two entries
  reg [EJ_A_W-1:0] scale_even_code_q;
  reg scale_even_live_q;
  reg scale_col_pending_q;
  reg [EJ_X_TRACE_W-1:0] scale_a_trace_q;
  reg scale_wr_en_q;
  reg scale_wr_col_q;
  reg [EJ_IDX_W-1:0] scale_wr_line_q;
  reg scale_wr_half_q;
  reg [EJ_BANKS-1:0] scale_wr_mask_q;
  reg [2*EJ_A_W-1:0] scale_wr_codes_q;

  wire [2:0] scale_pos = {scale_wd_pair_q[1:0], 1'b0};
  wire [EJ_BANKS-1:0] scale_mask = ({{(EJ_BANKS - 1) {1'b0}}, scale_even_live_q} << scale_pos) |
      ({{(EJ_BANKS - 1) {1'b0}}, scale_wd_live_q} << (scale_pos + 1'b1));
  wire scale_row_write = scale_wd_valid_q & scale_wd_odd_q;

  always @(posedge clk) begin
    if (scale_wd_valid_q && !scale_wd_odd_q) begin
      scale_even_code_q <= scale_wd_code_q;
    end
    if (scale_row_write) begin
      scale_wr_codes_q <= {scale_wd_code_q, scale_even_code_q};
    end
    if (cov_start_i) begin
      scale_a_trace_q <= {EJ_X_TRACE_W{1'b0}};
    end else if (scale_wd_valid_q && scale_wd_diag_q) begin
      scale_a_trace_q <= scale_a_trace_q + {{(EJ_X_TRACE_W - EJ_A_W) {1'b0}}, scale_wd_code_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_even_live_q <= 1'b0;
      scale_wr_line_q   <= {EJ_IDX_W{1'b0}};
      scale_wr_half_q   <= 1'b0;
      scale_wr_mask_q   <= {EJ_BANKS{1'b0}};
    end else begin
      if (scale_wd_valid_q && !scale_wd_odd_q) begin
        scale_even_live_q <= scale_wd_live_q;
      end
      if (scale_row_write) begin
        scale_wr_line_q <= scale_wd_row_q;
        scale_wr_half_q <= scale_wd_pair_q[PAIR_W-1];
        scale_wr_mask_q <= scale_mask;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_col_pending_q <= 1'b0;
      scale_wr_en_q <= 1'b0;
      scale_wr_col_q <= 1'b0;
    end else begin
      scale_col_pending_q <= scale_row_write & scale_wd_slot_q;
      scale_wr_en_q <= scale_row_write ? scale_wd_slot_q : scale_col_pending_q;
      scale_wr_col_q <= ~scale_row_write & scale_col_pending_q;
    end
  end

  // high bits are copies of the sign once the shift has placed the code
  wire scale_unused = ^{scale_sh_wide[LOG_W-1], scale_wc_shifted[EJ_COV_TRACE_W-1:EJ_A_W]};

  assign scale_exp_valid_o = scale_exp_valid_q;
  assign scale_sh_o = scale_sh_q;
  assign scale_zero_o = scale_zero_q;
  assign scale_busy_o = scale_valid_s1 | scale_valid_s2 | scale_wb_valid_q | scale_wc_valid_q |
      scale_wd_valid_q | scale_col_pending_q | scale_wr_en_q;
  assign scale_trace_o = scale_a_trace_q;
  assign scale_ms_a_wr_en_o = scale_wr_en_q;
  assign scale_ms_a_wr_col_o = scale_wr_col_q;
  assign scale_ms_a_wr_line_o = scale_wr_line_q;
  assign scale_ms_a_wr_half_o = scale_wr_half_q;
  assign scale_ms_a_wr_mask_o = scale_wr_mask_q;
  assign scale_ms_a_wr_data_o = {(EJ_BANKS / 2) {scale_wr_codes_q}};

endmodule
