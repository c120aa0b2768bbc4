module ej_spec_pair_map (
    clk,
    rst_n,
    map_start_i,
    map_stop_i,
    map_sum_first_i,
    map_back_i,
    map_index_i,
    rot_acc0_i,
    rot_acc1_i,
    map_fx_i,
    map_fy_i,
    map_l_i,
    map_ly_i,
    map_tsel_i,
    map_job_exp_i,
    map_u_i,
    map_v_i,
    map_done_o,
    map_stopped_o,
    map_weak_o,
    map_angle_o,
    map_angle_y_o,
    map_mant_o,
    map_expo_o
);

  `include "ej_defs.vh"
  `include "ej_spec_defs.vh"

  localparam DIGIT_W = 2;
  localparam VEC_W = PAIR_LONG_MAX * DIGIT_W;
  localparam TERM_W = 3;
  localparam SP_W = PAIR_SUM_W + 2;
  localparam SG_W = PAIR_SUM_W + 3;
  localparam LEAD_W = 6;
  localparam LEAD_TOP = PAIR_SUM_W - 2;
  localparam INDEX_W = 5;
  localparam WORDS = 32;

  input wire clk;
  input wire rst_n;
  input wire map_start_i;
  input wire map_stop_i;
  input wire map_sum_first_i;
  input wire map_back_i;
  input wire [INDEX_W-1:0] map_index_i;
  // a pairing product stays below 2^34, so the top accumulator bits repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EJ_K_W-1:0] map_fx_i;
  input wire [EJ_K_W-1:0] map_fy_i;
  input wire [EJ_L_W-1:0] map_l_i;
  input wire [EJ_L_W-1:0] map_ly_i;
  input wire [1:0] map_tsel_i;
  input wire [EJ_EXP_W-1:0] map_job_exp_i;
  input wire [EJ_K_MAX*EJ_Q15_W-1:0] map_u_i;
  input wire [EJ_K_MAX*EJ_Q15_W-1:0] map_v_i;
  output wire map_done_o;
  output wire map_stopped_o;
  output wire map_weak_o;
  output wire [EJ_K_MAX*EJ_Q15_W-1:0] map_angle_o;
  output wire [EJ_K_MAX*EJ_Q15_W-1:0] map_angle_y_o;
  output wire [EJ_K_MAX*EJ_PEAK_W-1:0] map_mant_o;
  output wire [EJ_K_MAX*EJ_PEAK_EXP_W-1:0] map_expo_o;

  // states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] MAP_IDLE = 4'd0;
  localparam [STATE_W-1:0] MAP_VEC = 4'd1;
  localparam [STATE_W-1:0] MAP_SUM = 4'd2;
  localparam [STATE_W-1:0] MAP_ADD = 4'd3;
  localparam [STATE_W-1:0] MAP_SCALE = 4'd4;
  localparam [STATE_W-1:0] MAP_CMP = 4'd5;
  localparam [STATE_W-1:0] MAP_RANK = 4'd6;
  localparam [STATE_W-1:0] MAP_FORM = 4'd7;
  localparam [STATE_W-1:0] MAP_DONE = 4'd8;

  // loop indices
  integer digit;
  integer other;
  integer bit_index;
  integer lane;

  reg [STATE_W-1:0] map_state_q;
  reg map_stopped_q;
  reg map_long_y_q;
  reg map_g_mode_q;
  reg [EJ_K_W-1:0] map_long_q;
  reg [EJ_K_W-1:0] map_short_q;
  reg [EJ_L_W-1:0] map_l_long_q;
  reg [EJ_L_W-1:0] map_l_short_q;
  reg [VEC_W-1:0] map_vec_q;
  reg [VEC_W-1:0] map_best_vec_q;
  reg map_have_best_q;
  reg [TERM_W-1:0] map_term_q;
  reg [TERM_W-1:0] map_bit_q;

  // P and G summed over the snapshots, loaded by the first
  reg map_rd_en;
  reg [INDEX_W-1:0] map_rd_addr;
  wire [PAIR_SUM_W-1:0] map_rd_data;
  wire [INDEX_W-1:0] map_back_addr;
  reg [PAIR_SUM_W-1:0] map_back_term;
  reg map_sum_q;
  reg map_sum_first_q;
  reg [INDEX_W-1:0] map_sum_addr_q;
  reg [PAIR_SUM_W-1:0] map_sum_term_q;
  wire [PAIR_SUM_W-1:0] map_sum;

  // P01 and P23 results fill rows of P, G results follow in their lane order
  assign map_back_addr = map_index_i[INDEX_W-1] ? map_index_i :
      {1'b0, map_index_i[2:1], map_index_i[3], map_index_i[0]};

  always @(*) begin
    map_back_term = {PAIR_SUM_W{1'b0}};
    for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
      if (!map_index_i[INDEX_W-1] && (map_index_i[2:1] == lane[1:0])) begin
        map_back_term = map_index_i[0] ? rot_acc1_i[lane*EJ_ACC_W+:PAIR_SUM_W] :
            rot_acc0_i[lane*EJ_ACC_W+:PAIR_SUM_W];
      end
    end
    if (map_index_i[INDEX_W-1]) begin
      case (map_index_i[2:0])
        3'd0: map_back_term = rot_acc0_i[0*EJ_ACC_W+:PAIR_SUM_W];
        3'd1: map_back_term = rot_acc1_i[0*EJ_ACC_W+:PAIR_SUM_W];
        3'd2: map_back_term = rot_acc0_i[1*EJ_ACC_W+:PAIR_SUM_W];
        3'd3: map_back_term = rot_acc0_i[2*EJ_ACC_W+:PAIR_SUM_W];
        3'd4: map_back_term = rot_acc1_i[2*EJ_ACC_W+:PAIR_SUM_W];
        default: map_back_term = rot_acc0_i[3*EJ_ACC_W+:PAIR_SUM_W];
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_sum_q <= 1'b0;
    end else begin
      map_sum_q <= map_back_i;
    end
  end

  always @(posedge clk) begin
    if (map_back_i) begin
      map_sum_first_q <= map_sum_first_i;
      map_sum_addr_q  <= map_back_addr;
      map_sum_term_q  <= map_back_term;
    end
  end

  assign map_sum = (map_sum_first_q ? {PAIR_SUM_W{1'b0}} : map_rd_data) + map_sum_term_q;

  ej_ram_1r1w #(
      .DEPTH (WORDS),
      .WIDTH (PAIR_SUM_W),
      .ADDR_W(INDEX_W)
  ) u_sums (
      .clk(clk),
      .rd_en_i(map_rd_en),
      .rd_addr_i(map_rd_addr),
      .rd_data_o(map_rd_data),
      .wr_en_i(map_sum_q),
      .wr_addr_i(map_sum_addr_q),
      .wr_mask_i({PAIR_SUM_W{1'b1}}),
      .wr_data_i(map_sum)
  );

  // candidate order: a base F_short counter over the map vector, digit 0 most significant
  reg [VEC_W-1:0] map_vec_next;
  reg map_vec_last;
  reg map_carry;
  reg [EJ_K_MAX-1:0] map_hit;
  wire [EJ_K_MAX-1:0] map_all;
  wire map_onto;

  always @(*) begin
    map_vec_next = map_vec_q;
    map_vec_last = 1'b1;
    map_carry = 1'b1;
    map_hit = {EJ_K_MAX{1'b0}};
    for (digit = PAIR_LONG_MAX - 1; digit >= 0; digit = digit - 1) begin
      if (digit < map_long_q) begin
        map_hit[map_vec_q[digit*DIGIT_W+:DIGIT_W]] = 1'b1;
        if ({1'b0, map_vec_q[digit*DIGIT_W+:DIGIT_W]} != map_short_q - 1'b1) begin
          map_vec_last = 1'b0;
        end
        if (map_carry) begin
          if ({1'b0, map_vec_q[digit*DIGIT_W+:DIGIT_W]} == map_short_q - 1'b1) begin
            map_vec_next[digit*DIGIT_W+:DIGIT_W] = {DIGIT_W{1'b0}};
          end else begin
            map_vec_next[digit*DIGIT_W+:DIGIT_W] = map_vec_q[digit*DIGIT_W+:DIGIT_W] + 1'b1;
            map_carry = 1'b0;
          end
        end
      end
    end
  end

  assign map_all  = ~({EJ_K_MAX{1'b1}} << map_short_q);
  assign map_onto = map_hit == map_all;

  // terms of one step: a P of the map and a G of two long-arm angles on one short-arm angle
  reg [VEC_W-1:0] map_term_vec;
  reg [DIGIT_W-1:0] map_digit;
  reg [3:0] map_p_index;
  reg [1:0] map_g_first;
  reg [1:0] map_g_second;
  reg [DIGIT_W-1:0] map_g_first_digit;
  reg [DIGIT_W-1:0] map_g_second_digit;
  reg map_p_use;
  reg map_g_use;
  wire map_rank_use;
  reg map_half_q;
  reg map_p_read_q;
  reg map_g_read_q;
  reg [DIGIT_W-1:0] map_long_digit;
  reg map_first_read_q;
  reg map_second_read_q;
  reg map_form_q;
  reg [DIGIT_W-1:0] map_first_q;
  reg [DIGIT_W-1:0] map_second_q;
  reg [DIGIT_W-1:0] map_form_digit_q;

  always @(*) begin
    case (map_term_q)
      3'd0: {map_g_first, map_g_second} = {2'd0, 2'd1};
      3'd1: {map_g_first, map_g_second} = {2'd0, 2'd2};
      3'd2: {map_g_first, map_g_second} = {2'd0, 2'd3};
      3'd3: {map_g_first, map_g_second} = {2'd1, 2'd2};
      3'd4: {map_g_first, map_g_second} = {2'd1, 2'd3};
      default: {map_g_first, map_g_second} = {2'd2, 2'd3};
    endcase
    map_long_digit = map_term_q[1:0];
    if (map_state_q == MAP_RANK) begin
      map_long_digit = map_half_q ? map_g_second : map_g_first;
    end
    map_term_vec = ((map_state_q == MAP_RANK) || (map_state_q == MAP_FORM)) ? map_best_vec_q :
        map_vec_q;
    map_digit = {DIGIT_W{1'b0}};
    for (digit = 0; digit < PAIR_LONG_MAX; digit = digit + 1) begin
      if (map_long_digit == digit[1:0]) begin
        map_digit = map_term_vec[digit*DIGIT_W+:DIGIT_W];
      end
    end
    map_p_index = map_long_y_q ? {map_digit, map_long_digit} : {map_long_digit, map_digit};
    map_p_use = map_term_q < map_long_q;
    map_g_first_digit = {DIGIT_W{1'b0}};
    map_g_second_digit = {DIGIT_W{1'b0}};
    for (digit = 0; digit < PAIR_LONG_MAX; digit = digit + 1) begin
      if (map_g_first == digit[1:0]) begin
        map_g_first_digit = map_vec_q[digit*DIGIT_W+:DIGIT_W];
      end
      if (map_g_second == digit[1:0]) begin
        map_g_second_digit = map_vec_q[digit*DIGIT_W+:DIGIT_W];
      end
    end
    map_g_use = map_g_mode_q && ({1'b0, map_g_second} < map_long_q) && (map_term_q < 3'd6) &&
        (map_g_first_digit == map_g_second_digit);
  end

  // one array read a cycle, P in the first half of a step and G in the second
  always @(*) begin
    map_rd_en   = 1'b0;
    map_rd_addr = {INDEX_W{1'b0}};
    if (map_back_i) begin
      map_rd_en   = !map_sum_first_i;
      map_rd_addr = map_back_addr;
    end else if (((map_state_q == MAP_SUM) && !map_half_q) || (map_state_q == MAP_FORM)) begin
      map_rd_en   = map_p_use;
      map_rd_addr = {1'b0, map_p_index};
    end else if (map_state_q == MAP_SUM) begin
      map_rd_en   = map_g_use;
      map_rd_addr = {2'b10, map_term_q};
    end else if (map_state_q == MAP_RANK) begin
      map_rd_en   = map_rank_use;
      map_rd_addr = {1'b0, map_p_index};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_p_read_q <= 1'b0;
      map_g_read_q <= 1'b0;
      map_first_read_q <= 1'b0;
      map_second_read_q <= 1'b0;
      map_form_q <= 1'b0;
    end else begin
      map_p_read_q <= (map_state_q == MAP_SUM) && !map_half_q && map_p_use;
      map_g_read_q <= (map_state_q == MAP_SUM) && map_half_q && map_g_use;
      map_first_read_q <= (map_state_q == MAP_RANK) && !map_half_q && map_rank_use;
      map_second_read_q <= (map_state_q == MAP_RANK) && map_half_q && map_rank_use;
      map_form_q <= (map_state_q == MAP_FORM) && map_p_use;
    end
  end

  always @(posedge clk) begin
    map_first_q <= map_g_first;
    map_second_q <= map_g_second;
    map_form_digit_q <= map_term_q[1:0];
  end

  // score by shifts and adds over the bits of the arm lengths
  reg [SP_W-1:0] map_sp_q;
  reg [SG_W-1:0] map_sg_q;
  reg [PAIR_SCORE_W-1:0] map_score_q;
  reg [PAIR_SCORE_W-1:0] map_best_q;
  wire [TERM_W-1:0] map_term_last;
  wire [PAIR_SCORE_W-1:0] map_score_next;
  wire [PAIR_SCORE_W-1:0] map_sp_wide;
  wire [PAIR_SCORE_W-1:0] map_sg_wide;

  assign map_term_last = map_g_mode_q ? 3'd5 : map_long_q - 1'b1;
  assign map_sp_wide = {{(PAIR_SCORE_W - SP_W) {map_sp_q[SP_W-1]}}, map_sp_q};
  assign map_sg_wide = {{(PAIR_SCORE_W - SG_W) {map_sg_q[SG_W-1]}}, map_sg_q};
  assign map_score_next = {map_score_q[PAIR_SCORE_W-2:0], 1'b0} +
      (map_l_long_q[map_bit_q] ? map_sp_wide : {PAIR_SCORE_W{1'b0}}) -
      (map_l_short_q[map_bit_q] ? map_sg_wide : {PAIR_SCORE_W{1'b0}});

  always @(posedge clk) begin
    if (map_state_q == MAP_VEC) begin
      map_sp_q <= {SP_W{1'b0}};
      map_sg_q <= {SG_W{1'b0}};
      map_score_q <= {PAIR_SCORE_W{1'b0}};
    end else begin
      if (map_p_read_q) begin
        map_sp_q <= map_sp_q + {{(SP_W - PAIR_SUM_W) {map_rd_data[PAIR_SUM_W-1]}}, map_rd_data};
      end
      if (map_g_read_q) begin
        map_sg_q <= map_sg_q + {{(SG_W - PAIR_SUM_W) {map_rd_data[PAIR_SUM_W-1]}}, map_rd_data};
      end
      if (map_state_q == MAP_SCALE) begin
        map_score_q <= map_score_next;
      end
    end
    if ((map_state_q == MAP_CMP) && (!map_have_best_q || ($signed(
            map_score_q
        ) > $signed(
            map_best_q
        )))) begin
      map_best_q <= map_score_q;
      map_best_vec_q <= map_vec_q;
    end
  end

  // order of the chosen map's pairs, strongest first
  reg [EJ_K_MAX*DIGIT_W-1:0] map_rank_q;
  reg [PAIR_SUM_W-1:0] map_hold_q;
  wire map_first_before;

  // one compare for each index pair of the G table, with the first power held; an equal
  // power keeps the lower index first
  assign map_rank_use = {1'b0, map_g_second} < map_long_q;
  assign map_first_before = $signed(map_hold_q) >= $signed(map_rd_data);

  always @(posedge clk) begin
    if (map_first_read_q) begin
      map_hold_q <= map_rd_data;
    end
    for (digit = 0; digit < EJ_K_MAX; digit = digit + 1) begin
      if (map_start_i) begin
        map_rank_q[digit*DIGIT_W+:DIGIT_W] <= {DIGIT_W{1'b0}};
      end else if (map_second_read_q && map_first_before && (map_second_q == digit[1:0])) begin
        map_rank_q[digit*DIGIT_W+:DIGIT_W] <= map_rank_q[digit*DIGIT_W+:DIGIT_W] + 1'b1;
      end else if (map_second_read_q && !map_first_before && (map_first_q == digit[1:0])) begin
        map_rank_q[digit*DIGIT_W+:DIGIT_W] <= map_rank_q[digit*DIGIT_W+:DIGIT_W] + 1'b1;
      end
    end
  end

  // power as a truncated mantissa and exponent, from the word read in the cycle before
  wire [PAIR_SUM_W-1:0] map_power;
  reg [LEAD_W-1:0] map_lead;
  // the mantissa is bits 36 to 21 of the normalized power
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PAIR_SUM_W-1:0] map_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  wire map_positive;
  wire [EJ_PEAK_EXP_W-1:0] map_expo;
  reg [DIGIT_W-1:0] map_slot;

  assign map_power = map_rd_data;

  always @(*) begin
    map_slot = {DIGIT_W{1'b0}};
    for (digit = 0; digit < EJ_K_MAX; digit = digit + 1) begin
      if (map_form_digit_q == digit[1:0]) begin
        map_slot = map_rank_q[digit*DIGIT_W+:DIGIT_W];
      end
    end
    map_lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index <= LEAD_TOP; bit_index = bit_index + 1) begin
      if (map_power[bit_index]) begin
        map_lead = bit_index[LEAD_W-1:0];
      end
    end
    map_norm = map_power << (LEAD_TOP[LEAD_W-1:0] - map_lead);
  end

  assign map_positive = !map_power[PAIR_SUM_W-1] && (map_power != {PAIR_SUM_W{1'b0}});
  assign map_expo = {2'b00, map_lead} + {5'd0, map_tsel_i, 1'b0} + map_job_exp_i - 8'd20;

  reg [EJ_K_MAX*EJ_PEAK_W-1:0] map_mant_q;
  reg [EJ_K_MAX*EJ_PEAK_EXP_W-1:0] map_expo_q;
  reg map_weak_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_weak_q <= 1'b0;
    end else if (map_start_i) begin
      map_weak_q <= 1'b0;
    end else if (map_form_q && !map_positive) begin
      map_weak_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (map_start_i) begin
      map_mant_q <= {(EJ_K_MAX * EJ_PEAK_W) {1'b0}};
      map_expo_q <= {(EJ_K_MAX * EJ_PEAK_EXP_W) {1'b0}};
    end else if (map_form_q) begin
      for (digit = 0; digit < EJ_K_MAX; digit = digit + 1) begin
        if (map_slot == digit[1:0]) begin
          map_mant_q[digit*EJ_PEAK_W+:EJ_PEAK_W] <= map_positive ?
              map_norm[LEAD_TOP-:EJ_PEAK_W] : {EJ_PEAK_W{1'b0}};
          map_expo_q[digit*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W] <= map_positive ? map_expo :
              {EJ_PEAK_EXP_W{1'b0}};
        end
      end
    end
  end

  // angles of each slot, from the ranks and the chosen map
  reg [EJ_K_MAX*EJ_Q15_W-1:0] map_angle;
  reg [EJ_K_MAX*EJ_Q15_W-1:0] map_angle_y;
  reg [DIGIT_W-1:0] map_pair_slot;
  reg [DIGIT_W-1:0] map_pair_short;
  reg [EJ_Q15_W-1:0] map_short_angle;

  always @(*) begin
    map_angle   = {(EJ_K_MAX * EJ_Q15_W) {1'b0}};
    map_angle_y = {(EJ_K_MAX * EJ_Q15_W) {1'b0}};
    for (digit = 0; digit < EJ_K_MAX; digit = digit + 1) begin
      map_pair_slot   = map_rank_q[digit*DIGIT_W+:DIGIT_W];
      map_pair_short  = map_best_vec_q[digit*DIGIT_W+:DIGIT_W];
      map_short_angle = {EJ_Q15_W{1'b0}};
      for (other = 0; other < EJ_K_MAX; other = other + 1) begin
        if (map_pair_short == other[1:0]) begin
          map_short_angle = map_long_y_q ? map_u_i[other*EJ_Q15_W+:EJ_Q15_W] :
              map_v_i[other*EJ_Q15_W+:EJ_Q15_W];
        end
      end
      for (other = 0; other < EJ_K_MAX; other = other + 1) begin
        if ((digit < map_long_q) && (map_pair_slot == other[1:0])) begin
          if (map_long_y_q) begin
            map_angle[other*EJ_Q15_W+:EJ_Q15_W]   = map_short_angle;
            map_angle_y[other*EJ_Q15_W+:EJ_Q15_W] = map_v_i[digit*EJ_Q15_W+:EJ_Q15_W];
          end else begin
            map_angle[other*EJ_Q15_W+:EJ_Q15_W]   = map_u_i[digit*EJ_Q15_W+:EJ_Q15_W];
            map_angle_y[other*EJ_Q15_W+:EJ_Q15_W] = map_short_angle;
          end
        end
      end
    end
  end

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_state_q <= MAP_IDLE;
      map_stopped_q <= 1'b0;
      map_long_y_q <= 1'b0;
      map_g_mode_q <= 1'b0;
      map_long_q <= {EJ_K_W{1'b0}};
      map_short_q <= {EJ_K_W{1'b0}};
      map_l_long_q <= {EJ_L_W{1'b0}};
      map_l_short_q <= {EJ_L_W{1'b0}};
      map_vec_q <= {VEC_W{1'b0}};
      map_have_best_q <= 1'b0;
      map_term_q <= {TERM_W{1'b0}};
      map_half_q <= 1'b0;
      map_bit_q <= {TERM_W{1'b0}};
    end else begin
      case (map_state_q)
        MAP_IDLE: begin
          if (map_start_i) begin
            map_stopped_q <= 1'b0;
            map_long_y_q <= map_fy_i > map_fx_i;
            map_g_mode_q <= map_fy_i != map_fx_i;
            map_long_q <= (map_fy_i > map_fx_i) ? map_fy_i : map_fx_i;
            map_short_q <= (map_fy_i > map_fx_i) ? map_fx_i : map_fy_i;
            map_l_long_q <= (map_fy_i > map_fx_i) ? map_ly_i : map_l_i;
            map_l_short_q <= (map_fy_i > map_fx_i) ? map_l_i : map_ly_i;
            map_vec_q <= {VEC_W{1'b0}};
            map_have_best_q <= 1'b0;
            map_state_q <= MAP_VEC;
          end
        end
        MAP_VEC: begin
          // every candidate is a step boundary for an abort
          map_term_q <= {TERM_W{1'b0}};
          map_half_q <= 1'b0;
          if (map_stop_i) begin
            map_stopped_q <= 1'b1;
            map_state_q   <= MAP_DONE;
          end else if (map_onto) begin
            map_state_q <= MAP_SUM;
          end else if (map_vec_last) begin
            map_state_q <= MAP_RANK;
          end else begin
            map_vec_q <= map_vec_next;
          end
        end
        MAP_SUM: begin
          // the G half is skipped when the arms found as many angles, because G is then unused
          if (!map_half_q && map_g_mode_q) begin
            map_half_q <= 1'b1;
          end else begin
            map_half_q <= 1'b0;
            map_term_q <= map_term_q + 1'b1;
            if (map_term_q == map_term_last) begin
              map_state_q <= MAP_ADD;
            end
          end
        end
        MAP_ADD: begin
          map_bit_q   <= EJ_L_W - 1;
          map_state_q <= MAP_SCALE;
        end
        MAP_SCALE: begin
          map_bit_q <= map_bit_q - 1'b1;
          if (map_bit_q == {TERM_W{1'b0}}) begin
            map_state_q <= MAP_CMP;
          end
        end
        MAP_CMP: begin
          map_have_best_q <= 1'b1;
          map_term_q <= {TERM_W{1'b0}};
          if (map_vec_last) begin
            map_state_q <= MAP_RANK;
          end else begin
            map_vec_q   <= map_vec_next;
            map_state_q <= MAP_VEC;
          end
        end
        MAP_RANK: begin
          map_half_q <= !map_half_q;
          if (map_half_q) begin
            map_term_q <= map_term_q + 1'b1;
            if (map_term_q == 3'd5) begin
              map_term_q  <= {TERM_W{1'b0}};
              map_state_q <= MAP_FORM;
            end
          end
        end
        MAP_FORM: begin
          map_term_q <= map_term_q + 1'b1;
          if (map_term_q == map_long_q) begin
            map_state_q <= MAP_DONE;
          end
        end
        MAP_DONE: begin
          map_state_q <= MAP_IDLE;
        end
        default: begin
          map_state_q <= MAP_IDLE;
        end
      endcase
    end
  end

  assign map_done_o = map_state_q == MAP_DONE;
  assign map_stopped_o = map_stopped_q;
  assign map_weak_o = map_weak_q;
  assign map_angle_o = map_angle;
  assign map_angle_y_o = map_angle_y;
  assign map_mant_o = map_mant_q;
  assign map_expo_o = map_expo_q;

endmodule
