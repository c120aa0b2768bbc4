module ej_esp_tls (
    clk,
    rst_n,
    tls_start_i,
    tls_stop_i,
    tls_m_i,
    tls_k_i,
    tls_idx_i,
    tls_done_o,
    tls_trace_o,
    tls_angle_o,
    tls_ms_v_rd_en_o,
    tls_ms_v_rd_line_o,
    tls_ms_v_rd_half_o,
    tls_ms_v_rd_keep_o,
    ms_v_rd_data_i,
    tls_ms_a_wr_en_o,
    tls_ms_a_wr_col_o,
    tls_ms_a_wr_line_o,
    tls_ms_a_wr_half_o,
    tls_ms_a_wr_mask_o,
    tls_ms_a_wr_data_o,
    tls_ms_v_wr_en_o,
    tls_ms_v_wr_line_o,
    tls_ms_v_wr_half_o,
    tls_ms_v_wr_mask_o,
    tls_ms_v_wr_data_o,
    tls_rot_valid_o,
    tls_rot_op_o,
    tls_rot_tag_o,
    tls_rot_shift_o,
    tls_rot_a0_o,
    tls_rot_a1_o,
    tls_rot_b0_o,
    tls_rot_b1_o,
    tls_rot_b2_o,
    tls_rot_b3_o,
    rot_valid_i,
    rot_acc0_i,
    rot_acc1_i,
    tls_cor_valid_o,
    tls_cor_op_o,
    tls_cor_tag_o,
    tls_cor_gain_o,
    tls_cor_x_o,
    tls_cor_y_o,
    tls_cor_z_o,
    cor_valid_i,
    cor_z_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  input wire tls_start_i;
  input wire tls_stop_i;
  input wire [EJ_M_W-1:0] tls_m_i;
  input wire [EJ_K_W-1:0] tls_k_i;
  input wire [EJ_K_MAX*EJ_IDX_W-1:0] tls_idx_i;
  output wire tls_done_o;
  output wire [EJ_X_TRACE_W-1:0] tls_trace_o;
  output wire [EJ_Q15_W-1:0] tls_angle_o;
  output wire tls_ms_v_rd_en_o;
  output wire [EJ_IDX_W-1:0] tls_ms_v_rd_line_o;
  output wire tls_ms_v_rd_half_o;
  output wire [EJ_BANKS-1:0] tls_ms_v_rd_keep_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;
  output wire tls_ms_a_wr_en_o;
  output wire tls_ms_a_wr_col_o;
  output wire [EJ_IDX_W-1:0] tls_ms_a_wr_line_o;
  output wire tls_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] tls_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] tls_ms_a_wr_data_o;
  output wire tls_ms_v_wr_en_o;
  output wire [EJ_IDX_W-1:0] tls_ms_v_wr_line_o;
  output wire tls_ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] tls_ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] tls_ms_v_wr_data_o;
  output wire tls_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] tls_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] tls_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] tls_rot_shift_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] tls_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] tls_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] tls_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  output wire tls_cor_valid_o;
  output wire [EJ_COR_OP_W-1:0] tls_cor_op_o;
  output wire [EJ_COR_TAG_W-1:0] tls_cor_tag_o;
  output wire tls_cor_gain_o;
  output wire [EJ_COR_W-1:0] tls_cor_x_o;
  output wire [EJ_COR_W-1:0] tls_cor_y_o;
  output wire [EJ_ANG_W-1:0] tls_cor_z_o;
  input wire cor_valid_i;
  input wire [EJ_ANG_W-1:0] cor_z_i;

  // states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] TLS_IDLE = 4'd0;
  localparam [STATE_W-1:0] TLS_READ = 4'd1;
  localparam [STATE_W-1:0] TLS_DRAIN = 4'd2;
  localparam [STATE_W-1:0] TLS_ROOT = 4'd3;
  localparam [STATE_W-1:0] TLS_LAST = 4'd4;
  localparam [STATE_W-1:0] TLS_WAIT = 4'd5;
  localparam [STATE_W-1:0] TLS_TRACE = 4'd6;
  localparam [STATE_W-1:0] TLS_SHIFT = 4'd7;
  localparam [STATE_W-1:0] TLS_WRITE = 4'd8;
  localparam [STATE_W-1:0] TLS_IDENT = 4'd9;
  localparam [STATE_W-1:0] TLS_VECTOR = 4'd10;
  localparam [STATE_W-1:0] TLS_ANGLE = 4'd11;
  localparam [STATE_W-1:0] TLS_DONE = 4'd12;

  // number widths
  localparam SLOT_W = EJ_V_W + 1;
  localparam Z_W = SLOT_W + 1;
  localparam T_W = EJ_ACC_W + 3;
  localparam SH_W = 7;
  localparam LEAD_W = 6;
  localparam PASS_W = 4;
  localparam ITEM_W = 3;
  localparam PEND_W = 3;
  localparam SLOTS = 4;
  localparam SCALE_W = EJ_ACC_W + 1;
  localparam [EJ_LANE_B_W-1:0] B_ZERO = {EJ_LANE_B_W{1'b0}};
  localparam [EJ_V_W-1:0] V_ONE = {1'b0, {(EJ_V_W - 1) {1'b1}}};
  localparam TLS_G_SHIFT = 5;
  localparam TLS_ANGLE_SHIFT = 8;
  localparam [LEAD_W-1:0] TLS_TRACE_LEAD = 6'd21;

  integer lane;
  integer column;
  integer slot;
  integer element;

  /* verilator lint_off UNUSEDSIGNAL */
  // sqrt 2 as 92682 / 2^16 in shifted copies, rounded as rnd(x, 16)
  function automatic [SLOT_W-1:0] root_two;
    input [SLOT_W-1:0] value;
    reg [SLOT_W+17-1:0] wide;
    reg [SLOT_W+17-1:0] sum;
    begin
      wide = {{17{value[SLOT_W-1]}}, value};
      sum = (wide << 16) + (wide << 14) + (wide << 13) + (wide << 11) + (wide << 9) + (wide << 3) +
          (wide << 1) + 39'd32768 - {38'd0, value[SLOT_W-1]};
      root_two = sum[16+:SLOT_W];
    end
  endfunction

  // b operand of the g pass, rnd(x, 5)
  function automatic [EJ_LANE_B_W-1:0] b_round;
    input [Z_W-1:0] value;
    reg [Z_W-1:0] sum;
    begin
      sum = value + {{(Z_W - TLS_G_SHIFT) {1'b0}}, 5'b10000} - {{(Z_W - 1) {1'b0}}, value[Z_W-1]};
      b_round = sum[TLS_G_SHIFT+:EJ_LANE_B_W];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [EJ_ACC_W-1:0] lane_acc;
    input [EJ_LANES*EJ_ACC_W-1:0] acc;
    input [1:0] pick;
    integer index;
    begin
      lane_acc = {EJ_ACC_W{1'b0}};
      for (index = 0; index < EJ_LANES; index = index + 1) begin
        if (pick == index[1:0]) lane_acc = acc[index*EJ_ACC_W+:EJ_ACC_W];
      end
    end
  endfunction

  // leading one of a non-negative trace
  function automatic [LEAD_W-1:0] lead_one;
    input [T_W-1:0] value;
    integer bit_index;
    begin
      lead_one = {LEAD_W{1'b0}};
      for (bit_index = 0; bit_index < T_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead_one = bit_index[LEAD_W-1:0];
        end
      end
    end
  endfunction

  reg [STATE_W-1:0] tls_state_q;
  reg [EJ_M_W-1:0] tls_m_q;
  reg [EJ_K_W-1:0] tls_k_q;
  reg [EJ_K_MAX*EJ_IDX_W-1:0] tls_idx_q;
  reg [PASS_W-1:0] tls_pass_q;
  reg [2:0] tls_count_q;

  wire tls_two_halves = tls_m_q > 5'd8;
  wire tls_odd = tls_m_q[0];
  wire [PASS_W-1:0] tls_last_pass = {tls_k_q, 1'b0};
  wire tls_single = tls_k_q == 3'd1;

  // row reads
  reg tls_rd_en_q;
  reg [EJ_IDX_W-1:0] tls_rd_line_q;
  reg tls_rd_half_q;
  reg [EJ_BANKS-1:0] tls_rd_keep_q;
  wire [EJ_M_W-1:0] tls_m_less = tls_m_q - 5'd1;
  wire tls_rd_last = (tls_rd_line_q == tls_m_less[EJ_IDX_W-1:0]) &&
      (tls_rd_half_q || !tls_two_halves);
  wire tls_rd_go = (tls_state_q == TLS_READ) && (!tls_rd_en_q || !tls_rd_last);

  reg [EJ_IDX_W-1:0] tls_rd_next_line;
  reg tls_rd_next_half;
  reg [EJ_BANKS-1:0] tls_rd_next_keep;

  always @(*) begin
    tls_rd_next_line = {EJ_IDX_W{1'b0}};
    tls_rd_next_half = 1'b0;
    if (tls_rd_en_q) begin
      if (tls_two_halves && !tls_rd_half_q) begin
        tls_rd_next_line = tls_rd_line_q;
        tls_rd_next_half = 1'b1;
      end else begin
        tls_rd_next_line = tls_rd_line_q + 4'd1;
      end
    end
    for (element = 0; element < EJ_BANKS; element = element + 1) begin
      tls_rd_next_keep[element] = {tls_rd_next_half, element[2:0]} < tls_m_q[EJ_IDX_W-1:0] ||
          tls_m_q[EJ_IDX_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_rd_en_q   <= 1'b0;
      tls_rd_line_q <= {EJ_IDX_W{1'b0}};
      tls_rd_half_q <= 1'b0;
      tls_rd_keep_q <= {EJ_BANKS{1'b0}};
    end else if (tls_rd_go) begin
      tls_rd_en_q   <= 1'b1;
      tls_rd_line_q <= tls_rd_next_line;
      tls_rd_half_q <= tls_rd_next_half;
      tls_rd_keep_q <= tls_rd_next_keep;
    end else begin
      tls_rd_en_q   <= 1'b0;
      tls_rd_line_q <= {EJ_IDX_W{1'b0}};
      tls_rd_half_q <= 1'b0;
      tls_rd_keep_q <= {EJ_BANKS{1'b0}};
    end
  end

  // read data in the window
  reg tls_arr_q;
  reg [EJ_IDX_W-1:0] tls_arr_line_q;
  reg tls_arr_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_arr_q <= 1'b0;
      tls_arr_line_q <= {EJ_IDX_W{1'b0}};
      tls_arr_half_q <= 1'b0;
    end else begin
      tls_arr_q <= tls_rd_en_q;
      tls_arr_line_q <= tls_rd_line_q;
      tls_arr_half_q <= tls_rd_half_q;
    end
  end

  wire tls_arr_row_end = tls_arr_q && (tls_arr_half_q || !tls_two_halves);
  wire [EJ_M_W-1:0] tls_last_pair_row = tls_odd ? tls_m_q - 5'd2 : tls_m_less;
  wire tls_arr_pair = tls_arr_row_end && tls_arr_line_q[0] && (tls_arr_line_q >= 4'd3) &&
      ({1'b0, tls_arr_line_q} <= tls_last_pair_row);
  wire [1:0] tls_arr_slot = tls_arr_line_q[2] || tls_arr_line_q[3] ?
      {1'b1, tls_arr_line_q[0]} : tls_arr_line_q[1:0];

  reg [EJ_V_W-1:0] tls_arr_value[0:EJ_K_MAX-1];
  reg [EJ_K_MAX-1:0] tls_arr_take;

  always @(*) begin
    for (column = 0; column < EJ_K_MAX; column = column + 1) begin
      tls_arr_value[column] = {EJ_V_W{1'b0}};
      for (element = 0; element < EJ_BANKS; element = element + 1) begin
        if (tls_idx_q[column*EJ_IDX_W+:3] == element[2:0]) begin
          tls_arr_value[column] = ms_v_rd_data_i[element*EJ_V_W+:EJ_V_W];
        end
      end
      tls_arr_take[column] = tls_arr_q && (tls_idx_q[column*EJ_IDX_W+3] == tls_arr_half_q) &&
          (column[EJ_K_W-1:0] < tls_k_q);
    end
  end

  // window of rows 2p to 2p + 3, k signal columns each
  // It is cleared while idle, so every lane operand is zero then. Row 2p + 4
  // lands in slot 2 in the cycle that pair p issues, as slots 0 and 1 take
  // slots 2 and 3, which lets the row reads run back to back.
  reg [SLOT_W-1:0] tls_win_q[0:SLOTS-1][0:EJ_K_MAX-1];

  reg tls_issue_q;
  reg tls_issue_last_q;
  reg [EJ_ROT_OP_W-1:0] tls_issue_op_q;
  reg [2:0] tls_root_q;

  wire tls_win_clear = (tls_state_q == TLS_DONE) || (tls_state_q == TLS_IDLE);
  wire tls_win_shift = tls_issue_q && !tls_issue_last_q;
  wire tls_root_step = tls_state_q == TLS_ROOT;
  wire [1:0] tls_root_slot = tls_odd ? 2'd2 : {1'b0, tls_root_q[2]};
  wire [SLOT_W-1:0] tls_root_value = root_two(tls_win_q[tls_root_slot][0]);

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (column = 0; column < EJ_K_MAX; column = column + 1) begin
        if (tls_win_clear) begin
          tls_win_q[slot][column] <= {SLOT_W{1'b0}};
        end else if (tls_root_step && (tls_root_slot == slot[1:0])) begin
          if (column == EJ_K_MAX - 1) begin
            tls_win_q[slot][column] <= tls_root_value;
          end else begin
            tls_win_q[slot][column] <= tls_win_q[slot][column+1];
          end
        end else if (tls_arr_take[column] && (tls_arr_slot == slot[1:0])) begin
          tls_win_q[slot][column] <= {tls_arr_value[column][EJ_V_W-1], tls_arr_value[column]};
        end else if (tls_win_shift && (slot < 2)) begin
          tls_win_q[slot][column] <= tls_win_q[slot+2][column];
        end
      end
    end
  end

  // z rows of the pair: cx and cy of each signal column, the last pair of an
  // odd m sees no fourth row and that of an even m no third, fourth or second z row
  wire tls_mask_e2 = tls_issue_last_q && !tls_odd;
  wire tls_mask_e3 = tls_issue_last_q;
  wire tls_mask_r1 = tls_issue_last_q && !tls_odd;

  reg [Z_W-1:0] tls_cx0[0:EJ_K_MAX-1];
  reg [Z_W-1:0] tls_cx1[0:EJ_K_MAX-1];
  reg [Z_W-1:0] tls_cy0[0:EJ_K_MAX-1];
  reg [Z_W-1:0] tls_cy1[0:EJ_K_MAX-1];
  reg [Z_W-1:0] tls_e0;
  reg [Z_W-1:0] tls_e1;
  reg [Z_W-1:0] tls_e2;
  reg [Z_W-1:0] tls_e3;

  always @(*) begin
    for (column = 0; column < EJ_K_MAX; column = column + 1) begin
      tls_e0 = {tls_win_q[0][column][SLOT_W-1], tls_win_q[0][column]};
      tls_e1 = {tls_win_q[1][column][SLOT_W-1], tls_win_q[1][column]};
      tls_e2 = tls_mask_e2 ? {Z_W{1'b0}} : {tls_win_q[2][column][SLOT_W-1], tls_win_q[2][column]};
      tls_e3 = tls_mask_e3 ? {Z_W{1'b0}} : {tls_win_q[3][column][SLOT_W-1], tls_win_q[3][column]};
      tls_cx0[column] = tls_e0 + tls_e2;
      tls_cy0[column] = tls_e3 - tls_e1;
      tls_cx1[column] = tls_mask_r1 ? {Z_W{1'b0}} : tls_e1 + tls_e3;
      tls_cy1[column] = tls_mask_r1 ? {Z_W{1'b0}} : tls_e0 - tls_e2;
    end
  end

  // lane request stage
  // The z sums of the pair are registered and the request leaves one cycle
  // after the pair is in the window, so that the lane ports see only the b
  // rounding and the lane select. The sums are zero in every other cycle.
  reg tls_req_q;
  reg [EJ_ROT_OP_W-1:0] tls_req_op_q;
  reg [Z_W-1:0] tls_cx0_q[0:EJ_K_MAX-1];
  reg [Z_W-1:0] tls_cx1_q[0:EJ_K_MAX-1];
  reg [Z_W-1:0] tls_cy0_q[0:EJ_K_MAX-1];
  reg [Z_W-1:0] tls_cy1_q[0:EJ_K_MAX-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_req_q <= 1'b0;
      tls_req_op_q <= {EJ_ROT_OP_W{1'b0}};
    end else begin
      tls_req_q <= tls_issue_q;
      tls_req_op_q <= tls_issue_op_q;
    end
  end

  always @(posedge clk) begin
    for (column = 0; column < EJ_K_MAX; column = column + 1) begin
      tls_cx0_q[column] <= tls_issue_q ? tls_cx0[column] : {Z_W{1'b0}};
      tls_cx1_q[column] <= tls_issue_q ? tls_cx1[column] : {Z_W{1'b0}};
      tls_cy0_q[column] <= tls_issue_q ? tls_cy0[column] : {Z_W{1'b0}};
      tls_cy1_q[column] <= tls_issue_q ? tls_cy1[column] : {Z_W{1'b0}};
    end
  end

  // lane operands: lane l holds columns l and k + l of z as b, and as a either
  // its own column (diagonal passes) or the row column of the pass
  wire tls_pass_own = tls_pass_q < 4'd2;
  wire tls_pass_own_y = tls_pass_q[0];
  wire tls_row_y = tls_pass_q > {1'b0, tls_k_q} + 4'd1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PASS_W-1:0] tls_row_col = tls_row_y ? tls_pass_q - {1'b0, tls_k_q} - 4'd2 : tls_pass_q - 4'd2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] tls_row_sel = tls_row_col[1:0];
  wire [Z_W-1:0] tls_row_z0 = tls_row_y ? tls_cy0_q[tls_row_sel] : tls_cx0_q[tls_row_sel];
  wire [Z_W-1:0] tls_row_z1 = tls_row_y ? tls_cy1_q[tls_row_sel] : tls_cx1_q[tls_row_sel];

  reg [EJ_LANES*EJ_LANE_A_W-1:0] tls_a0;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] tls_a1;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] tls_b0;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] tls_b1;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] tls_b2;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] tls_b3;
  reg [Z_W-1:0] tls_lane_z0;
  reg [Z_W-1:0] tls_lane_z1;

  always @(*) begin
    for (lane = 0; lane < EJ_LANES; lane = lane + 1) begin
      if (!tls_pass_own) begin
        tls_lane_z0 = tls_row_z0;
        tls_lane_z1 = tls_row_z1;
      end else if (tls_pass_own_y) begin
        tls_lane_z0 = tls_cy0_q[lane];
        tls_lane_z1 = tls_cy1_q[lane];
      end else begin
        tls_lane_z0 = tls_cx0_q[lane];
        tls_lane_z1 = tls_cx1_q[lane];
      end
      tls_a0[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = {tls_lane_z0[Z_W-1], tls_lane_z0};
      tls_a1[lane*EJ_LANE_A_W+:EJ_LANE_A_W] = {tls_lane_z1[Z_W-1], tls_lane_z1};
      tls_b0[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = b_round(tls_cx0_q[lane]);
      tls_b1[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = b_round(tls_cx1_q[lane]);
      tls_b2[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = b_round(tls_cy0_q[lane]);
      tls_b3[lane*EJ_LANE_B_W+:EJ_LANE_B_W] = b_round(tls_cy1_q[lane]);
    end
  end

  // pair requests and results in flight
  // A running dotacc sum clamps at 40 bits, where the g of the arithmetic adds
  // clamped pairs, and the two differ only when an accumulator clamps. The
  // count rises with tls_issue_q, so it includes the request stage.
  reg [PEND_W-1:0] tls_pend_q;
  reg tls_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_issue_q <= 1'b0;
      tls_issue_last_q <= 1'b0;
      tls_issue_op_q <= {EJ_ROT_OP_W{1'b0}};
      tls_pend_q <= {PEND_W{1'b0}};
    end else begin
      tls_issue_q <= tls_arr_pair || (tls_state_q == TLS_LAST);
      tls_issue_last_q <= tls_state_q == TLS_LAST;
      tls_issue_op_q <= {EJ_ROT_OP_W{1'b0}};
      if (tls_arr_pair || (tls_state_q == TLS_LAST)) begin
        tls_issue_op_q <= tls_first_q ? EJ_ROT_OP_DOT : EJ_ROT_OP_DOTACC;
      end
      tls_pend_q <= tls_pend_q + {{(PEND_W - 1) {1'b0}}, tls_issue_q} -
          {{(PEND_W - 1) {1'b0}}, rot_valid_i && (tls_state_q != TLS_IDLE)};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_first_q <= 1'b0;
    end else if (tls_state_q == TLS_IDLE || tls_state_q == TLS_WAIT) begin
      tls_first_q <= 1'b1;
    end else if (tls_arr_pair) begin
      tls_first_q <= 1'b0;
    end
  end

  // entries of the pass in the lane accumulators, lane l acc0 (i, l) and acc1 (i, k + l)
  reg [ITEM_W-1:0] tls_item_q;
  reg tls_item_col_q;
  wire [1:0] tls_item_lane = tls_item_q[2:1];
  wire tls_item_acc = tls_item_q[0];

  reg tls_item_valid;
  reg [2:0] tls_item_row;
  reg [2:0] tls_item_col;

  always @(*) begin
    tls_item_row   = tls_row_y ? tls_k_q + tls_row_col[2:0] : tls_row_col[2:0];
    tls_item_col   = tls_item_acc ? tls_k_q + {1'b0, tls_item_lane} : {1'b0, tls_item_lane};
    tls_item_valid = 1'b0;
    if ({1'b0, tls_item_lane} < tls_k_q) begin
      if (tls_pass_q == 4'd1) begin
        tls_item_row   = tls_item_col;
        tls_item_valid = tls_item_acc;
      end else if (tls_row_y) begin
        tls_item_valid = tls_item_acc && (tls_item_lane > tls_row_sel);
      end else begin
        tls_item_valid = tls_item_acc || (tls_item_lane >= tls_row_sel);
      end
    end
  end

  wire tls_item_diag = tls_item_row == tls_item_col;
  wire tls_item_mirror = tls_item_valid && !tls_item_diag && !tls_item_col_q && !tls_single;
  wire [PASS_W-1:0] tls_item_last = tls_last_pass - 4'd1;
  wire tls_item_end = {1'b0, tls_item_q} == tls_item_last;

  // accumulator of the next trace or write step
  // The lane results arrive late in the cycle, so the accumulator that the
  // next step uses is selected a cycle ahead into tls_g_q. The accumulators
  // hold still from the end of a pass until the next pass issues.
  reg [1:0] tls_g_lane;
  reg tls_g_acc;
  reg [EJ_ACC_W-1:0] tls_g_q;

  always @(*) begin
    tls_g_lane = 2'd0;
    tls_g_acc  = 1'b0;
    case (tls_state_q)
      TLS_WAIT: begin
        tls_g_acc = tls_pass_own && tls_pass_own_y;
      end
      TLS_TRACE: begin
        tls_g_lane = tls_count_q[1:0] + 2'd1;
        tls_g_acc  = tls_pass_own_y;
      end
      TLS_WRITE: begin
        {tls_g_lane, tls_g_acc} = tls_item_mirror ? tls_item_q :
            tls_item_q + {{(ITEM_W - 1) {1'b0}}, 1'b1};
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    tls_g_q <= lane_acc(tls_g_acc ? rot_acc1_i : rot_acc0_i, tls_g_lane);
  end

  // trace of g and the scale
  reg [T_W-1:0] tls_t_q;
  reg [SH_W-1:0] tls_sh_q;
  wire [LEAD_W-1:0] tls_t_lead = lead_one(tls_t_q);

  reg [SCALE_W-1:0] tls_scale_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SCALE_W-1:0] tls_scale_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [EJ_A_W-1:0] tls_ag;

  always @(*) begin
    tls_scale_sum = {tls_g_q[EJ_ACC_W-1], tls_g_q};
    tls_scale_shifted = tls_scale_sum;
    tls_ag = tls_scale_sum[EJ_A_W-1:0];
    if (tls_sh_q[SH_W-1]) begin
      tls_ag = tls_scale_sum[EJ_A_W-1:0] << (~tls_sh_q + 7'd1);
    end else if (tls_sh_q != {SH_W{1'b0}}) begin
      tls_scale_sum = tls_scale_sum + ({{(SCALE_W - 1) {1'b0}}, 1'b1} << (tls_sh_q - 7'd1)) -
          {{(SCALE_W - 1) {1'b0}}, tls_g_q[EJ_ACC_W-1]};
      tls_scale_shifted = $signed(tls_scale_sum) >>> tls_sh_q;
      tls_ag = tls_scale_shifted[EJ_A_W-1:0];
    end
  end

  // writes of ag and of the identity
  reg tls_a_wr_q;
  reg tls_a_wr_col_q;
  reg [EJ_IDX_W-1:0] tls_a_wr_line_q;
  reg [EJ_BANKS-1:0] tls_a_wr_mask_q;
  reg [EJ_A_W-1:0] tls_a_wr_value_q;
  reg tls_v_wr_q;
  reg [EJ_IDX_W-1:0] tls_v_wr_line_q;
  reg [EJ_X_TRACE_W-1:0] tls_trace_q;
  reg [EJ_COR_W-1:0] tls_x_q;
  reg [EJ_COR_W-1:0] tls_y_q;
  reg tls_cor_q;
  reg [EJ_Q15_W-1:0] tls_angle_q;

  wire tls_write_step = (tls_state_q == TLS_WRITE) && tls_item_valid;
  wire tls_write_store = tls_write_step && !tls_single;
  wire [EJ_BANKS-1:0] tls_identity_mask = ~({EJ_BANKS{1'b1}} << {tls_k_q, 1'b0});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_a_wr_q <= 1'b0;
      tls_a_wr_col_q <= 1'b0;
      tls_a_wr_line_q <= {EJ_IDX_W{1'b0}};
      tls_a_wr_mask_q <= {EJ_BANKS{1'b0}};
      tls_v_wr_q <= 1'b0;
      tls_v_wr_line_q <= {EJ_IDX_W{1'b0}};
    end else begin
      tls_a_wr_q <= tls_write_store;
      tls_a_wr_col_q <= tls_write_store && tls_item_col_q;
      tls_a_wr_line_q <= tls_write_store ? {1'b0, tls_item_row} : {EJ_IDX_W{1'b0}};
      tls_a_wr_mask_q <= tls_write_store ? {{(EJ_BANKS - 1) {1'b0}}, 1'b1} << tls_item_col :
          {EJ_BANKS{1'b0}};
      tls_v_wr_q <= tls_state_q == TLS_IDENT;
      tls_v_wr_line_q <= {EJ_IDX_W{1'b0}};
      if (tls_state_q == TLS_IDENT) begin
        tls_v_wr_line_q <= {1'b0, tls_item_q};
      end
    end
  end

  always @(posedge clk) begin
    if (tls_write_store) begin
      tls_a_wr_value_q <= tls_ag;
    end else if (tls_state_q == TLS_IDLE) begin
      tls_a_wr_value_q <= {EJ_A_W{1'b0}};
    end
  end

  // trace of ag, and the 2 x 2 vector of k = 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_trace_q <= {EJ_X_TRACE_W{1'b0}};
      tls_x_q <= {EJ_COR_W{1'b0}};
      tls_y_q <= {EJ_COR_W{1'b0}};
    end else if (tls_start_i) begin
      tls_trace_q <= {EJ_X_TRACE_W{1'b0}};
      tls_x_q <= {EJ_COR_W{1'b0}};
      tls_y_q <= {EJ_COR_W{1'b0}};
    end else if (tls_write_step && !tls_item_col_q) begin
      if (tls_item_diag) begin
        tls_trace_q <= tls_trace_q + {{(EJ_X_TRACE_W - EJ_A_W) {tls_ag[EJ_A_W-1]}}, tls_ag};
        if (tls_item_row == 3'd0) begin
          tls_x_q <= tls_x_q + tls_ag;
        end else begin
          tls_x_q <= tls_x_q - tls_ag;
        end
      end else begin
        tls_y_q <= {tls_ag[EJ_A_W-2:0], 1'b0};
      end
    end
  end

  // angle of k = 1, the fold of x < 0 restored as a half turn
  wire [EJ_ANG_W-1:0] tls_z_full = tls_x_q[EJ_COR_W-1] ? cor_z_i + 24'h800000 : cor_z_i;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EJ_ANG_W-1:0] tls_z_round = tls_z_full + 24'd128 - {23'd0, tls_z_full[EJ_ANG_W-1]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_cor_q   <= 1'b0;
      tls_angle_q <= {EJ_Q15_W{1'b0}};
    end else begin
      tls_cor_q <= tls_state_q == TLS_VECTOR;
      if (tls_start_i) begin
        tls_angle_q <= {EJ_Q15_W{1'b0}};
      end else if ((tls_state_q == TLS_ANGLE) && cor_valid_i) begin
        tls_angle_q <= tls_z_round[TLS_ANGLE_SHIFT+:EJ_Q15_W];
      end
    end
  end

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tls_state_q <= TLS_IDLE;
      tls_m_q <= {EJ_M_W{1'b0}};
      tls_k_q <= {EJ_K_W{1'b0}};
      tls_idx_q <= {(EJ_K_MAX * EJ_IDX_W) {1'b0}};
      tls_pass_q <= {PASS_W{1'b0}};
      tls_count_q <= 3'd0;
      tls_root_q <= 3'd0;
      tls_item_q <= {ITEM_W{1'b0}};
      tls_item_col_q <= 1'b0;
      tls_t_q <= {T_W{1'b0}};
      tls_sh_q <= {SH_W{1'b0}};
    end else begin
      case (tls_state_q)
        TLS_IDLE: begin
          if (tls_start_i) begin
            tls_m_q <= tls_m_i;
            tls_k_q <= tls_k_i;
            tls_idx_q <= tls_idx_i;
            tls_pass_q <= {PASS_W{1'b0}};
            tls_t_q <= {T_W{1'b0}};
            tls_sh_q <= {SH_W{1'b0}};
            tls_state_q <= TLS_READ;
          end
        end
        TLS_READ: begin
          tls_count_q <= 3'd0;
          if (tls_rd_en_q && tls_rd_last) begin
            tls_state_q <= TLS_DRAIN;
          end
        end
        TLS_DRAIN: begin
          tls_count_q <= tls_count_q + 3'd1;
          tls_root_q  <= 3'd0;
          if (tls_count_q == 3'd2) begin
            tls_state_q <= TLS_ROOT;
          end
        end
        TLS_ROOT: begin
          tls_root_q <= tls_root_q + 3'd1;
          if (tls_root_q[1:0] == 2'd3 && (tls_odd || tls_root_q[2])) begin
            tls_state_q <= TLS_LAST;
          end
        end
        TLS_LAST: begin
          tls_state_q <= TLS_WAIT;
        end
        TLS_WAIT: begin
          tls_count_q <= 3'd0;
          tls_item_q <= {ITEM_W{1'b0}};
          tls_item_col_q <= 1'b0;
          if (!tls_issue_q && tls_pend_q == {PEND_W{1'b0}}) begin
            if (tls_stop_i) begin
              tls_state_q <= TLS_DONE;
            end else if (tls_pass_own) begin
              tls_state_q <= TLS_TRACE;
            end else begin
              tls_state_q <= TLS_WRITE;
            end
          end
        end
        TLS_TRACE: begin
          tls_count_q <= tls_count_q + 3'd1;
          tls_t_q <= tls_t_q + {{(T_W - EJ_ACC_W) {1'b0}}, tls_g_q};
          if (tls_count_q + 3'd1 == tls_k_q) begin
            if (tls_pass_own_y) begin
              tls_state_q <= TLS_SHIFT;
            end else begin
              tls_pass_q  <= tls_pass_q + 4'd1;
              tls_state_q <= TLS_READ;
            end
          end
        end
        TLS_SHIFT: begin
          if (tls_t_q != {T_W{1'b0}}) begin
            tls_sh_q <= {1'b0, tls_t_lead} - {1'b0, TLS_TRACE_LEAD};
          end
          tls_state_q <= TLS_WRITE;
        end
        TLS_WRITE: begin
          if (tls_item_mirror) begin
            tls_item_col_q <= 1'b1;
          end else begin
            tls_item_col_q <= 1'b0;
            tls_item_q <= tls_item_q + {{(ITEM_W - 1) {1'b0}}, 1'b1};
            if (tls_item_end) begin
              tls_item_q <= {ITEM_W{1'b0}};
              if (tls_pass_q != tls_last_pass) begin
                tls_pass_q  <= tls_pass_q + 4'd1;
                tls_state_q <= TLS_READ;
              end else if (tls_single) begin
                tls_state_q <= TLS_VECTOR;
              end else begin
                tls_state_q <= TLS_IDENT;
              end
            end
          end
        end
        TLS_IDENT: begin
          tls_item_q <= tls_item_q + {{(ITEM_W - 1) {1'b0}}, 1'b1};
          if (tls_item_end) begin
            tls_state_q <= TLS_DONE;
          end
        end
        TLS_VECTOR: begin
          tls_state_q <= TLS_ANGLE;
        end
        TLS_ANGLE: begin
          if (cor_valid_i) begin
            tls_state_q <= TLS_DONE;
          end
        end
        TLS_DONE: begin
          tls_state_q <= TLS_IDLE;
        end
        default: begin
          tls_state_q <= TLS_IDLE;
        end
      endcase
    end
  end

  // identity row r of v over the 2k x 2k block
  reg [EJ_BANKS*EJ_V_W-1:0] tls_v_data;

  always @(*) begin
    for (element = 0; element < EJ_BANKS; element = element + 1) begin
      tls_v_data[element*EJ_V_W+:EJ_V_W] = (tls_v_wr_q && (tls_v_wr_line_q == element[3:0])) ?
          V_ONE : {EJ_V_W{1'b0}};
    end
  end

  assign tls_done_o = tls_state_q == TLS_DONE;
  assign tls_trace_o = tls_trace_q;
  assign tls_angle_o = tls_angle_q;

  assign tls_ms_v_rd_en_o = tls_rd_en_q;
  assign tls_ms_v_rd_line_o = tls_rd_line_q;
  assign tls_ms_v_rd_half_o = tls_rd_half_q;
  assign tls_ms_v_rd_keep_o = tls_rd_keep_q;

  assign tls_ms_a_wr_en_o = tls_a_wr_q;
  assign tls_ms_a_wr_col_o = tls_a_wr_col_q;
  assign tls_ms_a_wr_line_o = tls_a_wr_line_q;
  assign tls_ms_a_wr_half_o = 1'b0;
  assign tls_ms_a_wr_mask_o = tls_a_wr_mask_q;
  assign tls_ms_a_wr_data_o = {EJ_BANKS{tls_a_wr_value_q}};
  assign tls_ms_v_wr_en_o = tls_v_wr_q;
  assign tls_ms_v_wr_line_o = tls_v_wr_line_q;
  assign tls_ms_v_wr_half_o = 1'b0;
  assign tls_ms_v_wr_mask_o = tls_v_wr_q ? tls_identity_mask : {EJ_BANKS{1'b0}};
  assign tls_ms_v_wr_data_o = tls_v_data;

  assign tls_rot_valid_o = tls_req_q;
  assign tls_rot_op_o = tls_req_op_q;
  assign tls_rot_tag_o = {EJ_ROT_TAG_W{1'b0}};
  assign tls_rot_shift_o = {EJ_ROT_SHIFT_W{1'b0}};
  assign tls_rot_a0_o = tls_a0;
  assign tls_rot_a1_o = tls_a1;
  assign tls_rot_b0_o = tls_b0;
  assign tls_rot_b1_o = tls_b1;
  assign tls_rot_b2_o = tls_b2;
  assign tls_rot_b3_o = tls_b3;

  assign tls_cor_valid_o = tls_cor_q;
  assign tls_cor_op_o = tls_cor_q ? EJ_COR_OP_VECTOR : EJ_COR_OP_ROTATE;
  assign tls_cor_tag_o = {EJ_COR_TAG_W{1'b0}};
  assign tls_cor_gain_o = 1'b0;
  assign tls_cor_x_o = tls_cor_q ? tls_x_q : {EJ_COR_W{1'b0}};
  assign tls_cor_y_o = tls_cor_q ? tls_y_q : {EJ_COR_W{1'b0}};
  assign tls_cor_z_o = {EJ_ANG_W{1'b0}};

endmodule
