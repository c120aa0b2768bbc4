module ej_jac_pass (
    clk,
    rst_n,
    pass_m_i,
    pass_wide_i,
    pass_half_i,
    pass_groups_i,
    pass_cur_p_i,
    pass_cur_q_i,
    pass_a_start_i,
    pass_a_prime_i,
    pass_v_start_i,
    pass_off_start_i,
    pass_a_active_o,
    pass_a_prime_o,
    pass_a_end_o,
    pass_a_handoff_o,
    pass_v_active_o,
    pass_v_end_o,
    pass_ms_a_rd_en_o,
    pass_ms_a_rd_line_o,
    pass_ms_a_rd_half_o,
    pass_ms_a_rd_keep_o,
    pass_ms_a_rd_off_o,
    pass_ms_v_rd_en_o,
    pass_ms_v_rd_line_o,
    pass_ms_v_rd_half_o,
    pass_ms_v_rd_keep_o,
    pass_rd_valid_o,
    pass_rd_off_o,
    pass_rd_vrow_o,
    pass_rd_buf_o,
    pass_rd_slot_o,
    pass_rd_first_o,
    pass_rd_last_o,
    pass_rd_line_o,
    pass_rd_half_o,
    pass_iss_valid_o,
    pass_iss_vrow_o,
    pass_iss_index_o,
    pass_iss_cycle_o
);

  `include "ej_defs.vh"

  parameter M_MAX = EJ_M_MAX;

  localparam PAIRS = M_MAX / 2;
  localparam PAIR_W = 3;
  localparam CNT_W = 8;
  localparam GROUP_W = 4;
  localparam CYCLE_W = 2;

  input wire clk;
  input wire rst_n;
  input wire [EJ_M_W-1:0] pass_m_i;
  input wire pass_wide_i;
  input wire [EJ_IDX_W-1:0] pass_half_i;
  input wire [GROUP_W-1:0] pass_groups_i;
  input wire [PAIRS*EJ_IDX_W-1:0] pass_cur_p_i;
  input wire [PAIRS*EJ_IDX_W-1:0] pass_cur_q_i;
  input wire pass_a_start_i;
  input wire pass_a_prime_i;
  input wire pass_v_start_i;
  input wire pass_off_start_i;
  output wire pass_a_active_o;
  output wire pass_a_prime_o;
  output wire pass_a_end_o;
  output wire pass_a_handoff_o;
  output wire pass_v_active_o;
  output wire pass_v_end_o;
  output wire pass_ms_a_rd_en_o;
  output wire [EJ_IDX_W-1:0] pass_ms_a_rd_line_o;
  output wire pass_ms_a_rd_half_o;
  output wire [EJ_BANKS-1:0] pass_ms_a_rd_keep_o;
  output wire pass_ms_a_rd_off_o;
  output wire pass_ms_v_rd_en_o;
  output wire [EJ_IDX_W-1:0] pass_ms_v_rd_line_o;
  output wire pass_ms_v_rd_half_o;
  output wire [EJ_BANKS-1:0] pass_ms_v_rd_keep_o;
  output wire pass_rd_valid_o;
  output wire pass_rd_off_o;
  output wire pass_rd_vrow_o;
  output wire pass_rd_buf_o;
  output wire pass_rd_slot_o;
  output wire pass_rd_first_o;
  output wire pass_rd_last_o;
  output wire [EJ_IDX_W-1:0] pass_rd_line_o;
  output wire pass_rd_half_o;
  output wire pass_iss_valid_o;
  output wire pass_iss_vrow_o;
  output wire [EJ_IDX_W-1:0] pass_iss_index_o;
  output wire [CYCLE_W-1:0] pass_iss_cycle_o;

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

  // pass lengths
  wire [CNT_W-1:0] ap_end;
  wire [CNT_W-1:0] ap_done;
  wire [CNT_W-1:0] ap_lead;
  wire [CNT_W-1:0] row_cycles;
  wire [CNT_W-1:0] vp_end;
  wire [CNT_W-1:0] vp_done;
  wire [CNT_W-1:0] vp_lead;
  wire [CNT_W-1:0] ap_vp_start;

  // a pass issues its first lane request after the reads and captures of
  // one row pair (or row), and is done once its last writes have left
  assign ap_lead = pass_wide_i ? 8'd5 : 8'd3;
  assign ap_end = {pass_groups_i, 4'd0} + ap_lead + 8'd2;
  assign ap_done = ap_end + EJ_ROT_LAT + (pass_wide_i ? 8'd7 : 8'd5);
  assign row_cycles = pass_wide_i ? {2'd0, pass_m_i, 1'b0} : {3'd0, pass_m_i};
  assign vp_lead = pass_wide_i ? 8'd3 : 8'd2;
  assign vp_end = row_cycles + vp_lead + 8'd2;
  assign vp_done = vp_end + EJ_ROT_LAT + (pass_wide_i ? 8'd5 : 8'd4);

  // up to M = 8 the V reads wait for the last A write, which would otherwise
  // meet a V read of the same macro word.
  assign ap_vp_start = pass_wide_i ? ap_end : ap_done;

  // slot decode of the row-pair schedule, {valid, pair, cycle}
  function automatic [5:0] ap_slot;
    input [CNT_W:0] count;
    input wide;
    input [GROUP_W-1:0] groups;
    input [EJ_IDX_W-1:0] half;
    reg [2:0] pair;
    reg [1:0] cycle;
    begin
      if (wide) begin
        pair  = {count[5:4], count[2]};
        cycle = count[1:0];
      end else begin
        pair  = {1'b0, count[2:1]};
        cycle = {1'b0, count[0]};
      end
      ap_slot = {
        !count[CNT_W] && count[CNT_W-1:4] < groups && !count[3] && {1'b0, pair} < half, pair, cycle
      };
    end
  endfunction

  // row decode of the row-by-row schedule, {valid, row, cycle}
  function automatic [5:0] row_slot;
    input [CNT_W:0] count;
    input wide;
    input [EJ_M_W-1:0] size;
    reg [EJ_M_W-1:0] row;
    begin
      row = wide ? count[EJ_M_W:1] : count[EJ_M_W-1:0];
      row_slot = {
        !count[CNT_W] && (wide ? count[CNT_W-1:EJ_M_W+1] == 0 : count[CNT_W-1:EJ_M_W] == 0) &&
            row < size,
        row[EJ_IDX_W-1:0],
        wide & count[0]
      };
    end
  endfunction

  // elements of a read that belong to the matrix: a row below M, and
  // columns below M
  function automatic [EJ_BANKS-1:0] read_keep;
    input [EJ_IDX_W-1:0] line;
    input half;
    input [EJ_M_W-1:0] size;
    integer t;
    begin
      for (t = 0; t < EJ_BANKS; t = t + 1) begin
        read_keep[t] = {1'b0, line} < size && {1'b0, half, t[2:0]} < size;
      end
    end
  endfunction

  // pass counters
  reg ap_active_q;
  reg ap_prime_q;
  reg [CNT_W-1:0] ap_cnt_q;
  reg vp_active_q;
  reg [CNT_W-1:0] vp_cnt_q;
  reg op_active_q;
  reg [CNT_W-1:0] op_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_active_q <= 1'b0;
      ap_prime_q <= 1'b0;
      ap_cnt_q <= {CNT_W{1'b0}};
      vp_active_q <= 1'b0;
      vp_cnt_q <= {CNT_W{1'b0}};
      op_active_q <= 1'b0;
      op_cnt_q <= {CNT_W{1'b0}};
    end else begin
      if (pass_a_start_i) begin
        ap_active_q <= 1'b1;
        ap_prime_q <= pass_a_prime_i;
        ap_cnt_q <= {CNT_W{1'b0}};
      end else if (ap_active_q) begin
        ap_active_q <= ap_cnt_q != ap_done;
        ap_cnt_q <= ap_cnt_q + 1'b1;
      end
      if (pass_v_start_i) begin
        vp_active_q <= 1'b1;
        vp_cnt_q <= {CNT_W{1'b0}};
      end else if (vp_active_q) begin
        vp_active_q <= vp_cnt_q != vp_done;
        vp_cnt_q <= vp_cnt_q + 1'b1;
      end
      if (pass_off_start_i) begin
        op_active_q <= 1'b1;
        op_cnt_q <= {CNT_W{1'b0}};
      end else if (op_active_q) begin
        op_active_q <= op_cnt_q != row_cycles;
        op_cnt_q <= op_cnt_q + 1'b1;
      end
    end
  end

  assign pass_a_active_o = ap_active_q;
  assign pass_a_prime_o = ap_prime_q;
  assign pass_a_end_o = ap_cnt_q == ap_end;
  assign pass_a_handoff_o = ap_cnt_q == ap_vp_start;
  assign pass_v_active_o = vp_active_q;
  assign pass_v_end_o = vp_cnt_q == vp_end;

  // read requests
  wire [5:0] ap_rd_slot;
  wire [5:0] vp_rd_slot;
  wire [5:0] op_rd_slot;
  wire [EJ_IDX_W-1:0] ap_rd_row;
  wire ap_rd_second;
  wire ap_rd_half;

  assign ap_rd_slot = ap_slot({1'b0, ap_cnt_q}, pass_wide_i, pass_groups_i, pass_half_i);
  assign vp_rd_slot = row_slot({1'b0, vp_cnt_q}, pass_wide_i, pass_m_i);
  assign op_rd_slot = row_slot({1'b0, op_cnt_q}, pass_wide_i, pass_m_i);
  assign ap_rd_second = pass_wide_i ? ap_rd_slot[1] : ap_rd_slot[0];
  assign ap_rd_half = pass_wide_i & ap_rd_slot[0];
  assign ap_rd_row = ap_rd_second ? pick_index(
      pass_cur_q_i, ap_rd_slot[4:2]
  ) : pick_index(
      pass_cur_p_i, ap_rd_slot[4:2]
  );

  reg a_rd_en_q;
  reg [EJ_IDX_W-1:0] a_rd_line_q;
  reg a_rd_half_q;
  reg v_rd_en_q;
  reg [EJ_IDX_W-1:0] v_rd_line_q;
  reg v_rd_half_q;
  reg [EJ_BANKS-1:0] a_rd_keep_q;
  reg a_rd_off_q;
  reg [EJ_BANKS-1:0] v_rd_keep_q;

  // capture info, one stage for the request and one for the data
  reg rd1_buf_valid_q;
  reg rd1_off_q;
  reg rd1_vrow_q;
  reg rd1_buf_q;
  reg rd1_slot_q;
  reg rd1_first_q;
  reg rd1_last_q;
  reg rd2_buf_valid_q;
  reg rd2_off_q;
  reg rd2_vrow_q;
  reg rd2_buf_q;
  reg rd2_slot_q;
  reg rd2_first_q;
  reg rd2_last_q;
  reg [EJ_IDX_W-1:0] rd2_line_q;
  reg rd2_half_q;
  wire ap_reading;
  wire vp_reading;
  wire op_reading;

  assign ap_reading = ap_active_q && ap_rd_slot[5];
  assign vp_reading = vp_active_q && vp_rd_slot[5];
  assign op_reading = op_active_q && op_rd_slot[5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_rd_en_q <= 1'b0;
      a_rd_line_q <= {EJ_IDX_W{1'b0}};
      a_rd_half_q <= 1'b0;
      v_rd_en_q <= 1'b0;
      v_rd_line_q <= {EJ_IDX_W{1'b0}};
      v_rd_half_q <= 1'b0;
      a_rd_keep_q <= {EJ_BANKS{1'b0}};
      a_rd_off_q <= 1'b0;
      v_rd_keep_q <= {EJ_BANKS{1'b0}};
      rd1_buf_valid_q <= 1'b0;
      rd1_off_q <= 1'b0;
      rd1_vrow_q <= 1'b0;
      rd1_buf_q <= 1'b0;
      rd1_slot_q <= 1'b0;
      rd1_first_q <= 1'b0;
      rd1_last_q <= 1'b0;
      rd2_buf_valid_q <= 1'b0;
      rd2_off_q <= 1'b0;
      rd2_vrow_q <= 1'b0;
      rd2_buf_q <= 1'b0;
      rd2_slot_q <= 1'b0;
      rd2_first_q <= 1'b0;
      rd2_last_q <= 1'b0;
      rd2_line_q <= {EJ_IDX_W{1'b0}};
      rd2_half_q <= 1'b0;
    end else begin
      a_rd_en_q   <= ap_reading || op_reading;
      a_rd_line_q <= {EJ_IDX_W{1'b0}};
      a_rd_half_q <= 1'b0;
      a_rd_keep_q <= {EJ_BANKS{1'b0}};
      a_rd_off_q  <= 1'b0;
      if (ap_reading) begin
        a_rd_line_q <= ap_rd_row;
        a_rd_half_q <= ap_rd_half;
        a_rd_keep_q <= read_keep(ap_rd_row, ap_rd_half, pass_m_i);
      end else if (op_reading) begin
        a_rd_line_q <= op_rd_slot[4:1];
        a_rd_half_q <= op_rd_slot[0];
        a_rd_keep_q <= read_keep(op_rd_slot[4:1], op_rd_slot[0], pass_m_i);
        a_rd_off_q  <= 1'b1;
      end
      v_rd_en_q <= vp_reading;
      v_rd_line_q <= vp_reading ? vp_rd_slot[4:1] : {EJ_IDX_W{1'b0}};
      v_rd_half_q <= vp_reading & vp_rd_slot[0];
      v_rd_keep_q <= vp_reading ? read_keep(
          vp_rd_slot[4:1], vp_rd_slot[0], pass_m_i
      ) : {EJ_BANKS{1'b0}};
      rd1_buf_valid_q <= ap_reading || vp_reading;
      rd1_off_q <= op_reading;
      rd1_vrow_q <= vp_reading;
      rd1_buf_q <= vp_reading ? vp_rd_slot[1] : ap_rd_slot[2];
      rd1_slot_q <= ap_reading && ap_rd_second;
      rd1_first_q <= op_cnt_q == 0;
      rd1_last_q <= op_cnt_q == row_cycles - 1'b1;
      rd2_buf_valid_q <= rd1_buf_valid_q;
      rd2_off_q <= rd1_off_q;
      rd2_vrow_q <= rd1_vrow_q;
      rd2_buf_q <= rd1_buf_q;
      rd2_slot_q <= rd1_slot_q;
      rd2_first_q <= rd1_first_q;
      rd2_last_q <= rd1_last_q;
      rd2_line_q <= rd1_vrow_q ? v_rd_line_q : a_rd_line_q;
      rd2_half_q <= rd1_vrow_q ? v_rd_half_q : a_rd_half_q;
    end
  end

  assign pass_ms_a_rd_en_o = a_rd_en_q;
  assign pass_ms_a_rd_line_o = a_rd_line_q;
  assign pass_ms_a_rd_half_o = a_rd_half_q;
  assign pass_ms_a_rd_keep_o = a_rd_keep_q;
  assign pass_ms_a_rd_off_o = a_rd_off_q;
  assign pass_ms_v_rd_en_o = v_rd_en_q;
  assign pass_ms_v_rd_line_o = v_rd_line_q;
  assign pass_ms_v_rd_half_o = v_rd_half_q;
  assign pass_ms_v_rd_keep_o = v_rd_keep_q;

  assign pass_rd_valid_o = rd2_buf_valid_q;
  assign pass_rd_off_o = rd2_off_q;
  assign pass_rd_vrow_o = rd2_vrow_q;
  assign pass_rd_buf_o = rd2_buf_q;
  assign pass_rd_slot_o = rd2_slot_q;
  assign pass_rd_first_o = rd2_first_q;
  assign pass_rd_last_o = rd2_last_q;
  assign pass_rd_line_o = rd2_line_q;
  assign pass_rd_half_o = rd2_half_q;

  // issue slots, a fixed lead behind the reads
  wire [CNT_W:0] ap_iss_count;
  wire [CNT_W:0] vp_iss_count;
  wire [5:0] ap_iss_slot;
  wire [5:0] vp_iss_slot;
  reg iss_valid_q;
  reg iss_vrow_q;
  reg [EJ_IDX_W-1:0] iss_index_q;
  reg [CYCLE_W-1:0] iss_cycle_q;

  assign ap_iss_count = {1'b0, ap_cnt_q} - {1'b0, ap_lead};
  assign vp_iss_count = {1'b0, vp_cnt_q} - {1'b0, vp_lead};
  assign ap_iss_slot  = ap_slot(ap_iss_count, pass_wide_i, pass_groups_i, pass_half_i);
  assign vp_iss_slot  = row_slot(vp_iss_count, pass_wide_i, pass_m_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_q <= 1'b0;
      iss_vrow_q  <= 1'b0;
      iss_index_q <= {EJ_IDX_W{1'b0}};
      iss_cycle_q <= 2'd0;
    end else begin
      iss_valid_q <= (ap_active_q && ap_iss_slot[5]) || (vp_active_q && vp_iss_slot[5]);
      iss_vrow_q  <= vp_active_q && vp_iss_slot[5];
      if (vp_active_q && vp_iss_slot[5]) begin
        iss_index_q <= vp_iss_slot[4:1];
        iss_cycle_q <= {1'b0, vp_iss_slot[0]};
      end else begin
        iss_index_q <= {1'b0, ap_iss_slot[4:2]};
        iss_cycle_q <= ap_iss_slot[1:0];
      end
    end
  end

  assign pass_iss_valid_o = iss_valid_q;
  assign pass_iss_vrow_o  = iss_vrow_q;
  assign pass_iss_index_o = iss_index_q;
  assign pass_iss_cycle_o = iss_cycle_q;

endmodule
