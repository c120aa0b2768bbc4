module ej_jac_rows (
    clk,
    rst_n,
    row_own_i,
    row_prime_i,
    row_m_i,
    row_wide_i,
    row_cur_p_i,
    row_cur_q_i,
    row_cur_col_pair_i,
    row_cur_col_side_i,
    row_cur_omc_i,
    row_cur_sin_i,
    row_nxt_p_i,
    row_nxt_q_i,
    row_nxt_col_pair_i,
    row_nxt_col_side_i,
    row_rd_valid_i,
    row_rd_off_i,
    row_rd_vrow_i,
    row_rd_buf_i,
    row_rd_slot_i,
    row_rd_first_i,
    row_rd_last_i,
    row_rd_line_i,
    row_rd_half_i,
    ms_a_rd_data_i,
    ms_v_rd_data_i,
    row_iss_valid_i,
    row_iss_vrow_i,
    row_iss_index_i,
    row_iss_cycle_i,
    row_thr_issue_i,
    row_thr_value_i,
    row_piv_clear_i,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    row_rot_valid_o,
    row_rot_op_o,
    row_rot_tag_o,
    row_rot_vsat_o,
    row_rot_a0_o,
    row_rot_a1_o,
    row_rot_b0_o,
    row_rot_b1_o,
    row_ms_a_wr_en_o,
    row_ms_a_wr_line_o,
    row_ms_a_wr_half_o,
    row_ms_a_wr_mask_o,
    row_ms_a_wr_data_o,
    row_ms_v_wr_en_o,
    row_ms_v_wr_line_o,
    row_ms_v_wr_half_o,
    row_ms_v_wr_mask_o,
    row_ms_v_wr_data_o,
    row_piv_row_done_o,
    row_piv_diag_o,
    row_piv_apq_o
);

  `include "ej_defs.vh"

  parameter M_MAX = EJ_M_MAX;

  localparam PAIRS = M_MAX / 2;
  localparam PAIR_W = 3;
  localparam IDX_W = $clog2(M_MAX);
  localparam HALF = 8;
  localparam HALVES = M_MAX / HALF;
  localparam COLS_W = M_MAX * EJ_A_W;
  localparam ROW_W = 2 * COLS_W;
  localparam LANE_A_W = EJ_LANES * EJ_LANE_A_W;
  localparam LANE_B_W = EJ_LANES * EJ_LANE_B_W;
  localparam P2_DELAY = 7 - EJ_ROT_LAT;
  localparam P2_TAG_W = EJ_ROT_TAG_W - 2;
  localparam TOP_SHIFT = EJ_A_W - EJ_LANE_B_W;

  // tag kinds
  localparam [1:0] TAG_P1 = 2'd0;
  localparam [1:0] TAG_P2 = 2'd1;
  localparam [1:0] TAG_V = 2'd2;
  localparam [1:0] TAG_MISC = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire row_own_i;
  input wire row_prime_i;
  input wire [EJ_M_W-1:0] row_m_i;
  input wire row_wide_i;
  input wire [PAIRS*EJ_IDX_W-1:0] row_cur_p_i;
  input wire [PAIRS*EJ_IDX_W-1:0] row_cur_q_i;
  input wire [M_MAX*PAIR_W-1:0] row_cur_col_pair_i;
  input wire [M_MAX-1:0] row_cur_col_side_i;
  input wire [PAIRS*EJ_OMC_W-1:0] row_cur_omc_i;
  input wire [PAIRS*EJ_SIN_W-1:0] row_cur_sin_i;
  input wire [PAIRS*EJ_IDX_W-1:0] row_nxt_p_i;
  input wire [PAIRS*EJ_IDX_W-1:0] row_nxt_q_i;
  input wire [M_MAX*PAIR_W-1:0] row_nxt_col_pair_i;
  input wire [M_MAX-1:0] row_nxt_col_side_i;
  input wire row_rd_valid_i;
  input wire row_rd_off_i;
  input wire row_rd_vrow_i;
  input wire row_rd_buf_i;
  input wire row_rd_slot_i;
  input wire row_rd_first_i;
  input wire row_rd_last_i;
  input wire [EJ_IDX_W-1:0] row_rd_line_i;
  input wire row_rd_half_i;
  input wire [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data_i;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;
  input wire row_iss_valid_i;
  input wire row_iss_vrow_i;
  input wire [EJ_IDX_W-1:0] row_iss_index_i;
  input wire [1:0] row_iss_cycle_i;
  input wire row_thr_issue_i;
  input wire [EJ_LANE_A_W-1:0] row_thr_value_i;
  input wire row_piv_clear_i;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  output wire row_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] row_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] row_rot_tag_o;
  output wire row_rot_vsat_o;
  output wire [LANE_A_W-1:0] row_rot_a0_o;
  output wire [LANE_A_W-1:0] row_rot_a1_o;
  output wire [LANE_B_W-1:0] row_rot_b0_o;
  output wire [LANE_B_W-1:0] row_rot_b1_o;
  output wire row_ms_a_wr_en_o;
  output wire [EJ_IDX_W-1:0] row_ms_a_wr_line_o;
  output wire row_ms_a_wr_half_o;
  output wire [EJ_BANKS-1:0] row_ms_a_wr_mask_o;
  output wire [EJ_BANKS*EJ_A_W-1:0] row_ms_a_wr_data_o;
  output wire row_ms_v_wr_en_o;
  output wire [EJ_IDX_W-1:0] row_ms_v_wr_line_o;
  output wire row_ms_v_wr_half_o;
  output wire [EJ_BANKS-1:0] row_ms_v_wr_mask_o;
  output wire [EJ_BANKS*EJ_V_W-1:0] row_ms_v_wr_data_o;
  output reg [M_MAX-1:0] row_piv_row_done_o;
  output reg [M_MAX*EJ_A_W-1:0] row_piv_diag_o;
  output reg [PAIRS*EJ_A_W-1:0] row_piv_apq_o;

  // table reads, written as plain multiplexers
  function automatic [EJ_IDX_W-1:0] pick_index;
    input [PAIRS*EJ_IDX_W-1:0] table_bus;
    input [PAIR_W-1:0] sel;
    integer e;
    begin
      pick_index = {EJ_IDX_W{1'b0}};
      for (e = 0; e < PAIRS; e = e + 1) begin
        if (sel == e[PAIR_W-1:0]) pick_index = table_bus[e*EJ_IDX_W+:EJ_IDX_W];
      end
    end
  endfunction

  function automatic [PAIR_W-1:0] pick_pair;
    input [M_MAX*PAIR_W-1:0] table_bus;
    input [EJ_IDX_W-1:0] sel;
    integer e;
    begin
      pick_pair = {PAIR_W{1'b0}};
      for (e = 0; e < M_MAX; e = e + 1) begin
        if (sel == e[EJ_IDX_W-1:0]) pick_pair = table_bus[e*PAIR_W+:PAIR_W];
      end
    end
  endfunction

  function automatic [EJ_LANE_B_W-1:0] pick_coef;
    input [PAIRS*EJ_LANE_B_W-1:0] table_bus;
    input [PAIR_W-1:0] sel;
    integer e;
    begin
      pick_coef = {EJ_LANE_B_W{1'b0}};
      for (e = 0; e < PAIRS; e = e + 1) begin
        if (sel == e[PAIR_W-1:0]) pick_coef = table_bus[e*EJ_LANE_B_W+:EJ_LANE_B_W];
      end
    end
  endfunction

  function automatic [EJ_A_W-1:0] pick_element;
    input [ROW_W-1:0] row_bus;
    input [EJ_IDX_W:0] sel;
    integer e;
    begin
      pick_element = {EJ_A_W{1'b0}};
      for (e = 0; e < 2 * M_MAX; e = e + 1) begin
        if (sel == e[EJ_IDX_W:0]) pick_element = row_bus[e*EJ_A_W+:EJ_A_W];
      end
    end
  endfunction

  // element {row, column} of a buffered row pair, each row M_MAX long
  function automatic [EJ_A_W-1:0] pick_input;
    input [ROW_W-1:0] row_bus;
    input [EJ_IDX_W:0] sel;
    integer r;
    integer c;
    begin
      pick_input = {EJ_A_W{1'b0}};
      for (r = 0; r < 2; r = r + 1) begin
        for (c = 0; c < M_MAX; c = c + 1) begin
          if (sel == {r[0], c[EJ_IDX_W-1:0]}) pick_input = row_bus[(r*M_MAX+c)*EJ_A_W+:EJ_A_W];
        end
      end
    end
  endfunction

  function automatic [EJ_V_W-1:0] pick_vector;
    input [M_MAX*EJ_V_W-1:0] row_bus;
    input [EJ_IDX_W-1:0] sel;
    integer e;
    begin
      pick_vector = {EJ_V_W{1'b0}};
      for (e = 0; e < M_MAX; e = e + 1) begin
        if (sel == e[EJ_IDX_W-1:0]) pick_vector = row_bus[e*EJ_V_W+:EJ_V_W];
      end
    end
  endfunction

  // a row spans both halves of a store line only above M = 8
  wire row_wide;

  assign row_wide = (M_MAX > HALF) && row_wide_i;

  // read data, with every element outside the matrix as zero
  reg [HALF*EJ_A_W-1:0] rd_data;
  reg [HALF-1:0] rd_keep;
  reg [EJ_IDX_W:0] rd_col;
  integer t;

  always @(*) begin
    for (t = 0; t < HALF; t = t + 1) begin
      rd_col = {1'b0, row_rd_half_i, t[2:0]};
      rd_keep[t] = rd_col < row_m_i && {1'b0, row_rd_line_i} < row_m_i &&
          !(row_rd_off_i && rd_col[EJ_IDX_W-1:0] == row_rd_line_i);
      if (row_rd_vrow_i) begin
        rd_data[t*EJ_A_W+:EJ_A_W] = {
          {(EJ_A_W - EJ_V_W) {ms_v_rd_data_i[t*EJ_V_W+EJ_V_W-1]}}, ms_v_rd_data_i[t*EJ_V_W+:EJ_V_W]
        };
      end else begin
        rd_data[t*EJ_A_W+:EJ_A_W] = ms_a_rd_data_i[t*EJ_A_W+:EJ_A_W];
      end
      if (!rd_keep[t]) begin
        rd_data[t*EJ_A_W+:EJ_A_W] = {EJ_A_W{1'b0}};
      end
    end
  end

  // row buffers, two row pairs of two halves each
  wire [2*ROW_W-1:0] inbuf_q;

  genvar g;
  generate
    for (g = 0; g < 4 * HALVES; g = g + 1) begin : g_inbuf
      localparam LINE = g / HALVES;
      localparam SIDE = g % HALVES;
      reg [HALF*EJ_A_W-1:0] half_q;

      // up to M = 8 only the first half is read, and the second is filled
      // with zeros beside it. The lanes of unused pairs take their operands
      // from it, and unknown data there would add to the saturation count.
      always @(posedge clk) begin
        if (row_rd_valid_i && {row_rd_buf_i, row_rd_slot_i} == LINE[1:0] &&
            (row_rd_half_i == SIDE[0] || !row_wide)) begin
          half_q <= (row_rd_half_i == SIDE[0]) ? rd_data : {(HALF * EJ_A_W) {1'b0}};
        end
      end

      assign inbuf_q[g*HALF*EJ_A_W+:HALF*EJ_A_W] = half_q;
    end
  endgenerate

  // operand crossbar from the row buffer
  wire [ROW_W-1:0] xb_rows;
  wire [PAIR_W-1:0] xb_pair;
  reg [LANE_A_W-1:0] xb_a0;
  reg [LANE_A_W-1:0] xb_a1;
  reg [LANE_B_W-1:0] xb_b0;
  reg [LANE_B_W-1:0] xb_b1;
  reg [PAIR_W-1:0] xb_block;
  reg [EJ_IDX_W-1:0] xb_p;
  reg [EJ_IDX_W-1:0] xb_q;
  reg [PAIR_W-1:0] xb_coef;
  reg xb_row_first;
  reg [EJ_IDX_W:0] xb_sel0;
  reg [EJ_IDX_W:0] xb_sel1;
  integer j;

  assign xb_rows = row_iss_index_i[0] ? inbuf_q[2*ROW_W-1:ROW_W] : inbuf_q[ROW_W-1:0];
  assign xb_pair = row_iss_index_i[PAIR_W-1:0];

  always @(*) begin
    for (j = 0; j < EJ_LANES; j = j + 1) begin
      if (row_iss_vrow_i) begin
        xb_block = row_wide ? {row_iss_cycle_i[0], j[1:0]} : {1'b0, j[1:0]};
      end else begin
        xb_block = row_wide ? {row_iss_cycle_i[1:0], j[1]} : {1'b0, row_iss_cycle_i[0], j[1]};
      end
      xb_p = pick_index(row_cur_p_i, xb_block);
      xb_q = pick_index(row_cur_q_i, xb_block);
      xb_row_first = xb_pair <= xb_block;
      if (row_iss_vrow_i) begin
        xb_sel0 = {1'b0, xb_p};
        xb_sel1 = {1'b0, xb_q};
        xb_coef = xb_block;
      end else if (!j[0]) begin
        xb_sel0 = {1'b0, xb_p};
        xb_sel1 = xb_row_first ? {1'b1, xb_p} : {1'b0, xb_q};
        xb_coef = xb_row_first ? xb_pair : xb_block;
      end else begin
        xb_sel0 = xb_row_first ? {1'b0, xb_q} : {1'b1, xb_p};
        xb_sel1 = {1'b1, xb_q};
        xb_coef = xb_row_first ? xb_pair : xb_block;
      end
      xb_a0[j*EJ_LANE_A_W+:EJ_LANE_A_W] = pick_input(xb_rows, xb_sel0);
      xb_a1[j*EJ_LANE_A_W+:EJ_LANE_A_W] = pick_input(xb_rows, xb_sel1);
      xb_b0[j*EJ_LANE_B_W+:EJ_LANE_B_W] = pick_coef(row_cur_omc_i, xb_coef);
      xb_b1[j*EJ_LANE_B_W+:EJ_LANE_B_W] = pick_coef(row_cur_sin_i, xb_coef);
    end
  end

  // first-pass results held until their second pass
  reg [P2_DELAY:0] dl_valid;
  reg [(P2_DELAY+1)*P2_TAG_W-1:0] dl_tag;
  reg [(P2_DELAY+1)*LANE_A_W-1:0] dl_r0;
  reg [(P2_DELAY+1)*LANE_A_W-1:0] dl_r1;
  wire rot_p1;
  wire rot_p2;
  wire rot_vrow;

  assign rot_p1   = row_own_i && rot_valid_i && rot_tag_i[7:6] == TAG_P1;
  assign rot_p2   = row_own_i && rot_valid_i && rot_tag_i[7:6] == TAG_P2;
  assign rot_vrow = row_own_i && rot_valid_i && rot_tag_i[7:6] == TAG_V;

  always @(*) begin
    dl_valid[0] = rot_p1;
    dl_tag[P2_TAG_W-1:0] = rot_tag_i[P2_TAG_W-1:0];
    dl_r0[LANE_A_W-1:0] = rot_r0_i;
    dl_r1[LANE_A_W-1:0] = rot_r1_i;
  end

  genvar d;
  generate
    for (d = 1; d <= P2_DELAY; d = d + 1) begin : g_delay
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dl_valid[d] <= 1'b0;
          dl_tag[d*P2_TAG_W+:P2_TAG_W] <= {P2_TAG_W{1'b0}};
        end else begin
          dl_valid[d] <= dl_valid[d-1];
          dl_tag[d*P2_TAG_W+:P2_TAG_W] <= dl_tag[(d-1)*P2_TAG_W+:P2_TAG_W];
        end
      end

      always @(posedge clk) begin
        dl_r0[d*LANE_A_W+:LANE_A_W] <= dl_r0[(d-1)*LANE_A_W+:LANE_A_W];
        dl_r1[d*LANE_A_W+:LANE_A_W] <= dl_r1[(d-1)*LANE_A_W+:LANE_A_W];
      end
    end
  endgenerate

  // second pass operands: the 2x2 block is transposed between the passes
  wire [P2_TAG_W-1:0] p2_tag;
  wire [LANE_A_W-1:0] p2_r0;
  wire [LANE_A_W-1:0] p2_r1;
  reg  [LANE_A_W-1:0] p2_a0;
  reg  [LANE_A_W-1:0] p2_a1;
  reg  [LANE_B_W-1:0] p2_b0;
  reg  [LANE_B_W-1:0] p2_b1;
  reg  [  PAIR_W-1:0] p2_block;
  reg  [  PAIR_W-1:0] p2_coef;

  assign p2_tag = dl_tag[P2_DELAY*P2_TAG_W+:P2_TAG_W];
  assign p2_r0  = dl_r0[P2_DELAY*LANE_A_W+:LANE_A_W];
  assign p2_r1  = dl_r1[P2_DELAY*LANE_A_W+:LANE_A_W];

  always @(*) begin
    for (j = 0; j < 2; j = j + 1) begin
      p2_block = row_wide ? {p2_tag[2:1], j[0]} : {1'b0, p2_tag[1], j[0]};
      p2_coef = (p2_tag[5:3] <= p2_block) ? p2_block : p2_tag[5:3];
      p2_a0[2*j*EJ_LANE_A_W+:EJ_LANE_A_W] = p2_r0[2*j*EJ_A_W+:EJ_A_W];
      p2_a1[2*j*EJ_LANE_A_W+:EJ_LANE_A_W] = p2_r0[(2*j+1)*EJ_A_W+:EJ_A_W];
      p2_a0[(2*j+1)*EJ_LANE_A_W+:EJ_LANE_A_W] = p2_r1[2*j*EJ_A_W+:EJ_A_W];
      p2_a1[(2*j+1)*EJ_LANE_A_W+:EJ_LANE_A_W] = p2_r1[(2*j+1)*EJ_A_W+:EJ_A_W];
      p2_b0[2*j*EJ_LANE_B_W+:2*EJ_LANE_B_W] = {2{pick_coef(row_cur_omc_i, p2_coef)}};
      p2_b1[2*j*EJ_LANE_B_W+:2*EJ_LANE_B_W] = {2{pick_coef(row_cur_sin_i, p2_coef)}};
    end
  end

  // norm pass operands: each element against its own top bits
  reg [LANE_A_W-1:0] op_a0;
  reg [LANE_A_W-1:0] op_a1;
  reg [LANE_B_W-1:0] op_b0;
  reg [LANE_B_W-1:0] op_b1;

  always @(*) begin
    for (j = 0; j < EJ_LANES; j = j + 1) begin
      op_a0[j*EJ_LANE_A_W+:EJ_LANE_A_W] = rd_data[2*j*EJ_A_W+:EJ_A_W];
      op_a1[j*EJ_LANE_A_W+:EJ_LANE_A_W] = rd_data[(2*j+1)*EJ_A_W+:EJ_A_W];
      op_b0[j*EJ_LANE_B_W+:EJ_LANE_B_W] = rd_data[2*j*EJ_A_W+TOP_SHIFT+:EJ_LANE_B_W];
      op_b1[j*EJ_LANE_B_W+:EJ_LANE_B_W] = rd_data[(2*j+1)*EJ_A_W+TOP_SHIFT+:EJ_LANE_B_W];
    end
  end

  // lane requests
  reg rot_valid_q;
  reg [EJ_ROT_OP_W-1:0] rot_op_q;
  reg [EJ_ROT_TAG_W-1:0] rot_tag_q;
  reg rot_vsat_q;
  reg [LANE_A_W-1:0] rot_a0_q;
  reg [LANE_A_W-1:0] rot_a1_q;
  reg [LANE_B_W-1:0] rot_b0_q;
  reg [LANE_B_W-1:0] rot_b1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_q <= 1'b0;
      rot_op_q <= EJ_ROT_OP_ROTATE;
      rot_tag_q <= {EJ_ROT_TAG_W{1'b0}};
      rot_vsat_q <= 1'b0;
    end else begin
      rot_valid_q <= dl_valid[P2_DELAY] || row_iss_valid_i || row_rd_off_i || row_thr_issue_i;
      rot_op_q <= EJ_ROT_OP_ROTATE;
      rot_tag_q <= {EJ_ROT_TAG_W{1'b0}};
      rot_vsat_q <= 1'b0;
      if (dl_valid[P2_DELAY]) begin
        rot_tag_q <= {TAG_P2, p2_tag[5:0]};
      end else if (row_iss_valid_i) begin
        rot_vsat_q <= row_iss_vrow_i;
        rot_tag_q <= row_iss_vrow_i ? {TAG_V, row_iss_index_i, row_iss_cycle_i[0], 1'b0} :
            {TAG_P1, row_iss_index_i[PAIR_W-1:0], row_iss_cycle_i, 1'b0};
      end else if (row_rd_off_i) begin
        rot_op_q  <= row_rd_first_i ? EJ_ROT_OP_DOT : EJ_ROT_OP_DOTACC;
        rot_tag_q <= {TAG_MISC, 5'd0, row_rd_last_i};
      end else if (row_thr_issue_i) begin
        rot_op_q  <= EJ_ROT_OP_DOT;
        rot_tag_q <= {TAG_MISC, 6'd0};
      end
    end
  end

  always @(posedge clk) begin
    rot_a0_q <= {LANE_A_W{1'b0}};
    rot_a1_q <= {LANE_A_W{1'b0}};
    rot_b0_q <= {LANE_B_W{1'b0}};
    rot_b1_q <= {LANE_B_W{1'b0}};
    if (dl_valid[P2_DELAY]) begin
      rot_a0_q <= p2_a0;
      rot_a1_q <= p2_a1;
      if (!row_prime_i) begin
        rot_b0_q <= p2_b0;
        rot_b1_q <= p2_b1;
      end
    end else if (row_iss_valid_i) begin
      rot_a0_q <= xb_a0;
      rot_a1_q <= xb_a1;
      if (row_iss_vrow_i || !row_prime_i) begin
        rot_b0_q <= xb_b0;
        rot_b1_q <= xb_b1;
      end
    end else if (row_rd_off_i) begin
      rot_a0_q <= op_a0;
      rot_a1_q <= op_a1;
      rot_b0_q <= op_b0;
      rot_b1_q <= op_b1;
    end else if (row_thr_issue_i) begin
      rot_a0_q[EJ_LANE_A_W-1:0] <= row_thr_value_i;
      rot_b0_q[EJ_LANE_B_W-1:0] <= row_thr_value_i[TOP_SHIFT+:EJ_LANE_B_W];
    end
  end

  assign row_rot_valid_o = rot_valid_q;
  assign row_rot_op_o = rot_op_q;
  assign row_rot_tag_o = rot_tag_q;
  assign row_rot_vsat_o = rot_vsat_q;
  assign row_rot_a0_o = rot_a0_q;
  assign row_rot_a1_o = rot_a1_q;
  assign row_rot_b0_o = rot_b0_q;
  assign row_rot_b1_o = rot_b1_q;

  // second-pass results in (pp, pq, qp, qq) order per block
  localparam BLOCK_W = 4 * EJ_A_W;
  localparam OBUF_W = PAIRS * BLOCK_W;
  localparam OB_CYCLES = PAIRS / 2;
  wire [2*OBUF_W-1:0] obuf_q;
  reg [2*BLOCK_W-1:0] ob_blocks;
  reg [PAIR_W-1:0] ob_block;
  wire [PAIR_W-1:0] ob_pair;
  wire [1:0] ob_cycle;
  wire ob_last;

  assign ob_pair  = rot_tag_i[5:3];
  assign ob_cycle = row_wide ? rot_tag_i[2:1] : {1'b0, rot_tag_i[1]};
  assign ob_last  = row_wide ? &rot_tag_i[2:1] : rot_tag_i[1];

  always @(*) begin
    for (j = 0; j < 2; j = j + 1) begin
      ob_block = {ob_cycle, 1'b0} + j[PAIR_W-1:0];
      if (ob_pair <= ob_block) begin
        ob_blocks[j*BLOCK_W+:BLOCK_W] = {
          rot_r1_i[(2*j+1)*EJ_A_W+:EJ_A_W],
          rot_r0_i[(2*j+1)*EJ_A_W+:EJ_A_W],
          rot_r1_i[2*j*EJ_A_W+:EJ_A_W],
          rot_r0_i[2*j*EJ_A_W+:EJ_A_W]
        };
      end else begin
        ob_blocks[j*BLOCK_W+:BLOCK_W] = {
          rot_r1_i[(2*j+1)*EJ_A_W+:EJ_A_W],
          rot_r1_i[2*j*EJ_A_W+:EJ_A_W],
          rot_r0_i[(2*j+1)*EJ_A_W+:EJ_A_W],
          rot_r0_i[2*j*EJ_A_W+:EJ_A_W]
        };
      end
      if (ob_pair == ob_block && !row_prime_i) begin
        ob_blocks[j*BLOCK_W+EJ_A_W+:2*EJ_A_W] = {(2 * EJ_A_W) {1'b0}};
      end
    end
  end

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_obuf
      localparam SLOT = ((g / OB_CYCLES) << 2) + g % OB_CYCLES;
      reg [2*BLOCK_W-1:0] blocks_q;

      always @(posedge clk) begin
        if (rot_p2 && {ob_pair[0], ob_cycle} == SLOT[2:0]) begin
          blocks_q <= ob_blocks;
        end
      end

      assign obuf_q[g*2*BLOCK_W+:2*BLOCK_W] = blocks_q;
    end
  endgenerate

  // V results in (p, q) order per block
  localparam VBLOCK_W = 2 * EJ_V_W;
  localparam VBUF_W = PAIRS * VBLOCK_W;
  localparam VB_CYCLES = PAIRS / EJ_LANES;
  wire [2*VBUF_W-1:0] vbuf_q;
  reg [EJ_LANES*VBLOCK_W-1:0] vb_blocks;
  wire [EJ_IDX_W-1:0] vb_row;
  wire vb_cycle;

  assign vb_row   = rot_tag_i[5:2];
  assign vb_cycle = row_wide & rot_tag_i[1];

  always @(*) begin
    for (j = 0; j < EJ_LANES; j = j + 1) begin
      vb_blocks[j*VBLOCK_W+:VBLOCK_W] = {rot_r1_i[j*EJ_A_W+:EJ_V_W], rot_r0_i[j*EJ_A_W+:EJ_V_W]};
    end
  end

  generate
    for (g = 0; g < 2 * VB_CYCLES; g = g + 1) begin : g_vbuf
      localparam SLOT = ((g / VB_CYCLES) << 1) + g % VB_CYCLES;
      reg [EJ_LANES*VBLOCK_W-1:0] blocks_q;

      always @(posedge clk) begin
        if (rot_vrow && {vb_row[0], vb_cycle} == SLOT[1:0]) begin
          blocks_q <= vb_blocks;
        end
      end

      assign vbuf_q[g*EJ_LANES*VBLOCK_W+:EJ_LANES*VBLOCK_W] = blocks_q;
    end
  endgenerate

  // A row writes
  reg aw_active_q;
  reg [1:0] aw_cycle_q;
  reg [PAIR_W-1:0] aw_pair_q;
  reg a_wr_en_q;
  reg [EJ_IDX_W-1:0] a_wr_line_q;
  reg a_wr_half_q;
  reg [EJ_BANKS-1:0] a_wr_mask_q;
  reg [HALF*EJ_A_W-1:0] a_wr_data_q;
  wire [OBUF_W-1:0] aw_buf;
  wire aw_second;
  wire aw_half;
  wire aw_end;
  wire [EJ_IDX_W-1:0] aw_row;
  reg [HALF*EJ_A_W-1:0] aw_data;
  reg [HALF-1:0] aw_mask;
  reg [EJ_IDX_W-1:0] aw_col;
  reg [PAIR_W-1:0] aw_block;

  assign aw_buf = aw_pair_q[0] ? obuf_q[2*OBUF_W-1:OBUF_W] : obuf_q[OBUF_W-1:0];
  assign aw_second = row_wide ? aw_cycle_q[1] : aw_cycle_q[0];
  assign aw_half = row_wide & aw_cycle_q[0];
  assign aw_end = row_wide ? &aw_cycle_q : aw_cycle_q[0];
  assign aw_row = aw_second ? pick_index(
      row_cur_q_i, aw_pair_q
  ) : pick_index(
      row_cur_p_i, aw_pair_q
  );

  always @(*) begin
    for (t = 0; t < HALF; t = t + 1) begin
      aw_col = {aw_half, t[2:0]};
      aw_block = pick_pair(row_cur_col_pair_i, aw_col);
      aw_data[t*EJ_A_W+:EJ_A_W] =
          pick_element(aw_buf, {aw_block, aw_second, row_cur_col_side_i[aw_col[IDX_W-1:0]]});
      aw_mask[t] = {1'b0, aw_col} < row_m_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_active_q <= 1'b0;
      aw_cycle_q  <= 2'd0;
      aw_pair_q   <= {PAIR_W{1'b0}};
      a_wr_en_q   <= 1'b0;
      a_wr_line_q <= {EJ_IDX_W{1'b0}};
      a_wr_half_q <= 1'b0;
      a_wr_mask_q <= {EJ_BANKS{1'b0}};
    end else begin
      if (rot_p2 && ob_last) begin
        aw_active_q <= 1'b1;
        aw_cycle_q  <= 2'd0;
        aw_pair_q   <= ob_pair;
      end else if (aw_active_q) begin
        aw_active_q <= !aw_end;
        aw_cycle_q  <= aw_cycle_q + 1'b1;
      end
      a_wr_en_q   <= aw_active_q && !row_prime_i && {1'b0, aw_row} < row_m_i;
      a_wr_line_q <= aw_active_q ? aw_row : {EJ_IDX_W{1'b0}};
      a_wr_half_q <= aw_active_q & aw_half;
      a_wr_mask_q <= aw_active_q ? aw_mask : {EJ_BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    a_wr_data_q <= aw_data;
  end

  assign row_ms_a_wr_en_o   = a_wr_en_q;
  assign row_ms_a_wr_line_o = a_wr_line_q;
  assign row_ms_a_wr_half_o = a_wr_half_q;
  assign row_ms_a_wr_mask_o = a_wr_mask_q;
  assign row_ms_a_wr_data_o = a_wr_data_q;

  // V row writes
  reg vw_active_q;
  reg vw_half_q;
  reg [EJ_IDX_W-1:0] vw_row_q;
  reg v_wr_en_q;
  reg [EJ_IDX_W-1:0] v_wr_line_q;
  reg v_wr_half_q;
  reg [EJ_BANKS-1:0] v_wr_mask_q;
  reg [HALF*EJ_V_W-1:0] v_wr_data_q;
  wire [VBUF_W-1:0] vw_buf;
  reg [HALF*EJ_V_W-1:0] vw_data;
  reg [HALF-1:0] vw_mask;
  reg [EJ_IDX_W-1:0] vw_col;
  reg [PAIR_W-1:0] vw_block;

  assign vw_buf = vw_row_q[0] ? vbuf_q[2*VBUF_W-1:VBUF_W] : vbuf_q[VBUF_W-1:0];

  always @(*) begin
    for (t = 0; t < HALF; t = t + 1) begin
      vw_col = {vw_half_q, t[2:0]};
      vw_block = pick_pair(row_cur_col_pair_i, vw_col);
      vw_data[t*EJ_V_W+:EJ_V_W] =
          pick_vector(vw_buf, {vw_block, row_cur_col_side_i[vw_col[IDX_W-1:0]]});
      vw_mask[t] = {1'b0, vw_col} < row_m_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vw_active_q <= 1'b0;
      vw_half_q <= 1'b0;
      vw_row_q <= {EJ_IDX_W{1'b0}};
      v_wr_en_q <= 1'b0;
      v_wr_line_q <= {EJ_IDX_W{1'b0}};
      v_wr_half_q <= 1'b0;
      v_wr_mask_q <= {EJ_BANKS{1'b0}};
    end else begin
      if (rot_vrow && vb_cycle == row_wide) begin
        vw_active_q <= 1'b1;
        vw_half_q <= 1'b0;
        vw_row_q <= vb_row;
      end else if (vw_active_q) begin
        vw_active_q <= row_wide && !vw_half_q;
        vw_half_q   <= 1'b1;
      end
      v_wr_en_q   <= vw_active_q;
      v_wr_line_q <= vw_active_q ? vw_row_q : {EJ_IDX_W{1'b0}};
      v_wr_half_q <= vw_active_q & vw_half_q;
      v_wr_mask_q <= vw_active_q ? vw_mask : {EJ_BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    v_wr_data_q <= vw_data;
  end

  assign row_ms_v_wr_en_o   = v_wr_en_q;
  assign row_ms_v_wr_line_o = v_wr_line_q;
  assign row_ms_v_wr_half_o = v_wr_half_q;
  assign row_ms_v_wr_mask_o = v_wr_mask_q;
  assign row_ms_v_wr_data_o = v_wr_data_q;

  // pivots of the next step, taken as each row pair completes
  wire piv_take;
  reg [EJ_IDX_W-1:0] piv_row;
  reg [EJ_IDX_W-1:0] piv_partner;
  reg [PAIR_W-1:0] piv_next_pair;
  reg [PAIR_W-1:0] piv_block;
  reg [M_MAX-1:0] piv_row_done_d;
  reg [M_MAX*EJ_A_W-1:0] piv_diag_d;
  reg [PAIRS*EJ_A_W-1:0] piv_apq_d;

  assign piv_take = aw_active_q && aw_cycle_q == 2'd0;

  always @(*) begin
    piv_row_done_d = row_piv_row_done_o;
    piv_diag_d = row_piv_diag_o;
    piv_apq_d = row_piv_apq_o;
    piv_row = {EJ_IDX_W{1'b0}};
    piv_partner = {EJ_IDX_W{1'b0}};
    piv_next_pair = {PAIR_W{1'b0}};
    piv_block = {PAIR_W{1'b0}};
    for (j = 0; j < 2; j = j + 1) begin
      piv_row = j[0] ? pick_index(row_cur_q_i, aw_pair_q) : pick_index(row_cur_p_i, aw_pair_q);
      piv_next_pair = pick_pair(row_nxt_col_pair_i, piv_row);
      piv_partner = row_nxt_col_side_i[piv_row[IDX_W-1:0]] ?
          pick_index(row_nxt_p_i, piv_next_pair) : pick_index(row_nxt_q_i, piv_next_pair);
      piv_block = pick_pair(row_cur_col_pair_i, piv_partner);
      if ({1'b0, piv_row} < row_m_i) begin
        for (t = 0; t < M_MAX; t = t + 1) begin
          if (piv_row == t[EJ_IDX_W-1:0]) begin
            piv_row_done_d[t] = 1'b1;
            piv_diag_d[t*EJ_A_W+:EJ_A_W] = pick_element(aw_buf, {aw_pair_q, j[0], j[0]});
          end
        end
        for (t = 0; t < PAIRS; t = t + 1) begin
          if (piv_next_pair == t[PAIR_W-1:0] && !row_nxt_col_side_i[piv_row[IDX_W-1:0]] && {1'b0, piv_partner} < row_m_i) begin
            piv_apq_d[t*EJ_A_W+:EJ_A_W] =
                pick_element(aw_buf, {piv_block, j[0], row_cur_col_side_i[piv_partner[IDX_W-1:0]]});
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_piv_row_done_o <= {M_MAX{1'b0}};
    end else if (row_piv_clear_i) begin
      row_piv_row_done_o <= {M_MAX{1'b0}};
    end else if (piv_take) begin
      row_piv_row_done_o <= piv_row_done_d;
    end
  end

  // the phantom's pair is never captured and must read as a_pq = 0
  always @(posedge clk) begin
    if (row_piv_clear_i) begin
      row_piv_apq_o <= {(PAIRS * EJ_A_W) {1'b0}};
    end else if (piv_take) begin
      row_piv_diag_o <= piv_diag_d;
      row_piv_apq_o  <= piv_apq_d;
    end
  end

endmodule
