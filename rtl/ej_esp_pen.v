module ej_esp_pen (
    clk,
    rst_n,
    pen_start_i,
    pen_stop_i,
    pen_k_i,
    pen_idx_i,
    pen_done_o,
    pen_h_o,
    pen_h_load_i,
    pen_h_i,
    pen_q_o,
    pen_d_o,
    pen_m_o,
    pen_ms_v_rd_en_o,
    pen_ms_v_rd_line_o,
    pen_ms_v_rd_half_o,
    pen_ms_v_rd_keep_o,
    ms_v_rd_data_i,
    pen_rot_valid_o,
    pen_rot_op_o,
    pen_rot_tag_o,
    pen_rot_shift_o,
    pen_rot_a0_o,
    pen_rot_a1_o,
    pen_rot_b0_o,
    pen_rot_b1_o,
    pen_rot_b2_o,
    pen_rot_b3_o,
    rot_valid_i,
    rot_tag_i,
    rot_r0_i,
    rot_r1_i,
    rot_acc0_i,
    rot_acc1_i
);

  `include "ej_defs.vh"
  `include "ej_esp_pen.vh"

  // working word, wide enough for every entry of a rotated pencil and its minors
  localparam W = 22;
  localparam SLOTS = 36;
  localparam SUM_W = 42;
  localparam Q_W = 6;
  localparam CNT_W = 3;
  localparam Y_BASE = 16;
  localparam B_BASE = 32;
  localparam [EJ_LANE_B_W-1:0] T_MAX = {1'b0, {(EJ_LANE_B_W - 1) {1'b1}}};
  localparam [EJ_ROT_SHIFT_W-1:0] PENCIL_SHIFT = 6'd16;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_READ = 3'd1;
  localparam [STATE_W-1:0] ST_FETCH = 3'd2;
  localparam [STATE_W-1:0] ST_MOVE = 3'd3;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd4;

  // lane tag: kind in the top two bits, destination slot below
  localparam [1:0] TAG_PAIR = 2'd0;
  localparam [1:0] TAG_LAST = 2'd1;
  localparam [1:0] TAG_R0 = 2'd2;
  localparam [1:0] TAG_R1 = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire pen_start_i;
  input wire pen_stop_i;
  input wire [EJ_K_W-1:0] pen_k_i;
  input wire [EJ_K_MAX*EJ_IDX_W-1:0] pen_idx_i;
  output wire pen_done_o;
  output wire [16*EJ_A_W-1:0] pen_h_o;
  input wire pen_h_load_i;
  input wire [16*EJ_A_W-1:0] pen_h_i;
  output wire [Q_W-1:0] pen_q_o;
  output wire [EJ_A_W-1:0] pen_d_o;
  output wire [2:0] pen_m_o;
  output wire pen_ms_v_rd_en_o;
  output wire [EJ_IDX_W-1:0] pen_ms_v_rd_line_o;
  output wire pen_ms_v_rd_half_o;
  output wire [EJ_BANKS-1:0] pen_ms_v_rd_keep_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;
  output wire pen_rot_valid_o;
  output wire [EJ_ROT_OP_W-1:0] pen_rot_op_o;
  output wire [EJ_ROT_TAG_W-1:0] pen_rot_tag_o;
  output wire [EJ_ROT_SHIFT_W-1:0] pen_rot_shift_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] pen_rot_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] pen_rot_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] pen_rot_b3_o;
  input wire rot_valid_i;
  input wire [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r0_i;
  input wire [EJ_LANES*EJ_A_W-1:0] rot_r1_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;

  // loop indices
  integer slot;
  integer slot_w;
  integer position;
  integer lane;
  integer elem;
  integer column;
  integer row;
  integer keep_elem;

  // pencil constants
  function automatic [EJ_LANE_B_W-1:0] pencil_cos;
    input [EJ_K_W-1:0] k;
    input [2:0] m;
    begin
      case ({
        k, m
      })
        {3'd2, 3'd1}, {3'd2, 3'd2} : pencil_cos = 18'd32768;
        {3'd3, 3'd1}, {3'd3, 3'd3} : pencil_cos = 18'd46341;
        {3'd3, 3'd2} : pencil_cos = 18'd0;
        {3'd4, 3'd1}, {3'd4, 3'd4} : pencil_cos = 18'd53020;
        {3'd4, 3'd2}, {3'd4, 3'd3} : pencil_cos = 18'd20252;
        default: pencil_cos = 18'd65536;
      endcase
    end
  endfunction

  function automatic [EJ_LANE_B_W-1:0] pencil_sin;
    input [EJ_K_W-1:0] k;
    input [2:0] m;
    begin
      case ({
        k, m
      })
        {3'd2, 3'd1} : pencil_sin = 18'd56756;
        {3'd2, 3'd2} : pencil_sin = -18'sd56756;
        {3'd3, 3'd1} : pencil_sin = 18'd46341;
        {3'd3, 3'd2} : pencil_sin = 18'd65536;
        {3'd3, 3'd3} : pencil_sin = -18'sd46341;
        {3'd4, 3'd1} : pencil_sin = 18'd38521;
        {3'd4, 3'd2} : pencil_sin = 18'd62328;
        {3'd4, 3'd3} : pencil_sin = -18'sd62328;
        {3'd4, 3'd4} : pencil_sin = -18'sd38521;
        default: pencil_sin = 18'd0;
      endcase
    end
  endfunction

  function automatic [EJ_A_W-1:0] widen;
    input [W-1:0] value;
    begin
      widen = {{(EJ_A_W - W) {value[W-1]}}, value};
    end
  endfunction

  // control
  reg [STATE_W-1:0] state_q;
  reg [PEN_GROUP_W-1:0] group_q;
  reg [PEN_PASS_W-1:0] pass_q;
  reg [EJ_K_W-1:0] k_q;
  reg [EJ_K_MAX*EJ_IDX_W-1:0] idx_q;
  reg [2:0] m_q;
  reg [1:0] row_q;
  reg [3:0] item_q;
  reg [1:0] pair_q;
  reg [1:0] fetch_q;
  reg [1:0] read_step_q;
  reg [CNT_W-1:0] pending_q;
  reg busy_q;
  reg done_q;

  // results
  reg [W-1:0] best_q;
  reg [2:0] best_m_q;
  reg [W-1:0] largest_q;

  // working slots: X 0 .. 15, Y 16 .. 31, B 32 .. 35. Y holds E22' of one rotation
  // only, so the chosen rotation is formed again in a pass of its own before the
  // cofactors. X then takes the cofactors, Y the rows of N and H, B one E12' row.
  // Y is kept at the full width of H, because ej_esp_qr reduces H in place there.
  reg [16*W-1:0] file_x_q;
  reg [16*EJ_A_W-1:0] file_y_q;
  reg [(SLOTS-B_BASE)*W-1:0] file_b_q;

  wire k_valid = (k_q >= 3'd2) && (k_q <= 3'd4);
  wire k2 = (k_q == 3'd2);
  wire k3 = (k_q == 3'd3);
  wire k4 = (k_q == 3'd4);
  wire [1:0] k_last = k_q[1:0] - 2'd1;

  // value and pair sequencing
  wire [1:0] item_row = item_q[3:2];
  wire [1:0] item_col = item_q[1:0];
  wire in_block = k_valid && ({1'b0, item_row} < k_q) && ({1'b0, item_col} < k_q);
  wire square_group = (group_q == G_COF) || (group_q == G_COPY);
  reg last_value;
  reg [1:0] last_pair;
  reg [3:0] next_value;

  always @(*) begin
    case (group_q)
      G_CMUL, G_NROW: last_value = (item_q[1:0] == k_last);
      G_MINOR: last_value = (item_q == (k3 ? 4'd2 : 4'd11));
      G_DET: last_value = 1'b1;
      G_SCALE: last_value = (item_q == 4'd15);
      default: last_value = (item_row == k_last) && (item_col == k_last);
    endcase
    case (group_q)
      G_NROW:  last_pair = k2 ? 2'd0 : 2'd1;
      G_DET:   last_pair = k_q[1:0] - 2'd2;
      G_COF:   last_pair = k3 ? 2'd0 : 2'd1;
      default: last_pair = 2'd0;
    endcase
    if (square_group && (item_col == k_last)) next_value = {item_row + 2'd1, 2'd0};
    else next_value = item_q + 4'd1;
  end


  // operand source of the current fetch
  wire [SLOT_W-1:0] src_slot;
  wire src_neg;
  wire [SLOT_W-1:0] dst_slot;

  ej_esp_pen_src u_src (
      .src_group_i(group_q),
      .src_pass_i (pass_q),
      .src_k_i    (k_q),
      .src_row_i  (row_q),
      .src_item_i (item_q),
      .src_pair_i (pair_q),
      .src_fetch_i(fetch_q),
      .src_slot_o (src_slot),
      .src_neg_o  (src_neg),
      .src_dst_o  (dst_slot)
  );

  // read port
  reg [W-1:0] port_raw;

  always @(*) begin
    port_raw = {W{1'b0}};
    for (slot = 0; slot < Y_BASE; slot = slot + 1) begin
      if (src_slot == slot[SLOT_W-1:0]) port_raw = file_x_q[slot*W+:W];
    end
    for (slot = Y_BASE; slot < B_BASE; slot = slot + 1) begin
      if (src_slot == slot[SLOT_W-1:0]) port_raw = file_y_q[(slot-Y_BASE)*EJ_A_W+:W];
    end
    for (slot = B_BASE; slot < SLOTS; slot = slot + 1) begin
      if (src_slot == slot[SLOT_W-1:0]) port_raw = file_b_q[(slot-B_BASE)*W+:W];
    end
  end

  wire [W:0] port_wide = {port_raw[W-1], port_raw};
  wire [W:0] port_value = src_neg ? -port_wide : port_wide;

  // t(x): x rounded by 4 bits and held within +-(2^17 - 1)
  wire [W+1:0] port_biased = {port_value[W], port_value} + {{(W - 2) {1'b0}}, 4'd8} -
      {{(W + 1) {1'b0}}, port_value[W]};
  wire [W-3:0] port_t_wide = port_biased[W+1:4];
  wire [W-3:0] t_high = {{(W - 2 - EJ_LANE_B_W) {1'b0}}, T_MAX};
  reg [EJ_LANE_B_W-1:0] port_t;

  always @(*) begin
    if ($signed(port_t_wide) > $signed(t_high)) port_t = T_MAX;
    else if ($signed(port_t_wide) < -$signed(t_high)) port_t = -T_MAX;
    else port_t = port_t_wide[EJ_LANE_B_W-1:0];
  end

  // lane request, lane 0 only
  reg req_valid_q;
  reg req_cmul_q;
  reg [EJ_ROT_TAG_W-1:0] req_tag_q;
  reg [EJ_LANE_A_W-1:0] req_a0_q;
  reg [EJ_LANE_A_W-1:0] req_a1_q;
  reg [EJ_LANE_B_W-1:0] req_b0_q;
  reg [EJ_LANE_B_W-1:0] req_b1_q;

  wire [EJ_LANE_A_W-1:0] port_a = {{(EJ_LANE_A_W - W - 1) {port_value[W]}}, port_value};
  wire fetching = (state_q == ST_FETCH);
  wire cmul_group = (group_q == G_CMUL);

  always @(posedge clk) begin
    if (fetching) begin
      case (fetch_q)
        2'd0: req_a0_q <= port_a;
        2'd1: req_a1_q <= port_a;
        2'd2: req_b0_q <= cmul_group ? pencil_cos(k_q, m_q) : port_t;
        default: req_b1_q <= cmul_group ? pencil_sin(k_q, m_q) : port_t;
      endcase
    end
  end

  // lane results
  wire result = busy_q && rot_valid_i;
  wire [1:0] result_kind = rot_tag_i[EJ_ROT_TAG_W-1:EJ_ROT_TAG_W-2];
  wire [SLOT_W-1:0] result_slot = rot_tag_i[SLOT_W-1:0];
  wire result_dot = result && !result_kind[1];
  wire [SUM_W-1:0] result_acc = {
    {(SUM_W - EJ_ACC_W) {rot_acc0_i[EJ_ACC_W-1]}}, rot_acc0_i[EJ_ACC_W-1:0]
  };

  // pair sums are added exactly, then rounded by 16 and held to the working word
  reg [SUM_W-1:0] sum_q;
  reg finish_q;
  reg [SLOT_W-1:0] finish_slot_q;
  reg [W-1:0] value_q;
  reg value_valid_q;
  reg [SLOT_W-1:0] value_slot_q;

  wire [SUM_W-17:0] sum_round = sum_q[SUM_W-1:16] +
      {{(SUM_W - 17) {1'b0}}, sum_q[15] && !(sum_q[SUM_W-1] && (sum_q[14:0] == 15'd0))};
  reg [W-1:0] sum_word;

  always @(*) begin
    if ($signed(sum_round) > $signed({{(SUM_W - 16 - W) {1'b0}}, 1'b0, {(W - 1) {1'b1}}}))
      sum_word = {1'b0, {(W - 1) {1'b1}}};
    else if ($signed(sum_round) < $signed({{(SUM_W - 16 - W) {1'b1}}, 1'b1, {(W - 1) {1'b0}}}))
      sum_word = {1'b1, {(W - 1) {1'b0}}};
    else sum_word = sum_round[W-1:0];
  end

  wire [W-1:0] value_mag = value_q[W-1] ? -value_q : value_q;
  wire [W-1:0] best_mag = best_q[W-1] ? -best_q : best_q;

  // scale of N
  reg  [  4:0] lead;

  always @(*) begin
    lead = 5'd0;
    for (position = 0; position < W; position = position + 1) begin
      if (largest_q[position]) lead = position[4:0];
    end
  end

  wire [Q_W-1:0] scale_q = (largest_q == {W{1'b0}}) ? {Q_W{1'b0}} : 6'd18 - {1'b0, lead};
  // q is at least -3, because no entry of N reaches 2^21
  wire [W-1:0] scale_left = port_raw << scale_q[4:0];
  wire [1:0] scale_right = 2'd0 - scale_q[1:0];
  wire [W:0] scale_biased = {port_raw[W-1], port_raw} + ({{W{1'b0}}, 1'b1} << (scale_right - 2'd1)) -
      {{W{1'b0}}, port_raw[W-1]};
  wire [W:0] scale_shifted = $signed(scale_biased) >>> scale_right;
  wire [W-1:0] scale_word = scale_q[Q_W-1] ? scale_shifted[W-1:0] : scale_left;

  // register write: captured store elements, rounded values, pencil products, moves
  reg [EJ_K_MAX*W-1:0] capture_word;
  reg capture_e12;
  reg capture_e22;
  reg write_en;
  reg [SLOT_W-1:0] write_slot;
  reg [W-1:0] write_word;

  always @(*) begin
    for (lane = 0; lane < EJ_K_MAX; lane = lane + 1) begin
      capture_word[lane*W+:W] = {W{1'b0}};
      for (elem = 0; elem < EJ_BANKS; elem = elem + 1) begin
        if (idx_q[lane*EJ_IDX_W+:3] == elem[2:0]) begin
          capture_word[lane*W+:W] = {
            ms_v_rd_data_i[elem*EJ_V_W+EJ_V_W-1], ms_v_rd_data_i[elem*EJ_V_W+:EJ_V_W]
          };
        end
      end
    end
  end

  always @(*) begin
    write_en   = 1'b0;
    write_slot = value_slot_q;
    write_word = value_q;
    if (value_valid_q && (group_q != G_DET)) begin
      write_en = 1'b1;
    end else if (result && result_kind[1]) begin
      write_en   = 1'b1;
      write_slot = result_slot;
      write_word = result_kind[0] ? rot_r1_i[W-1:0] : rot_r0_i[W-1:0];
    end else if (state_q == ST_MOVE) begin
      write_en   = 1'b1;
      write_slot = dst_slot;
      write_word = (group_q != G_SCALE) ? port_raw : in_block ? scale_word : {W{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (slot_w = 0; slot_w < Y_BASE; slot_w = slot_w + 1) begin
      if (write_en && (write_slot == slot_w[SLOT_W-1:0])) file_x_q[slot_w*W+:W] <= write_word;
    end
    for (slot_w = Y_BASE; slot_w < B_BASE; slot_w = slot_w + 1) begin
      if (write_en && (write_slot == slot_w[SLOT_W-1:0])) begin
        file_y_q[(slot_w-Y_BASE)*EJ_A_W+:EJ_A_W] <= widen(write_word);
      end
    end
    for (slot_w = B_BASE; slot_w < SLOTS; slot_w = slot_w + 1) begin
      if (write_en && (write_slot == slot_w[SLOT_W-1:0])) begin
        file_b_q[(slot_w-B_BASE)*W+:W] <= write_word;
      end
    end
    for (column = 0; column < EJ_K_MAX; column = column + 1) begin
      if (capture_e12 && (column < k_q)) file_b_q[column*W+:W] <= capture_word[column*W+:W];
      for (row = 0; row < EJ_K_MAX; row = row + 1) begin
        if (capture_e22 && (column < k_q) && (row_q == row[1:0])) begin
          file_y_q[(4*row+column)*EJ_A_W+:EJ_A_W] <= widen(capture_word[column*W+:W]);
        end
      end
    end
    if (pen_h_load_i) file_y_q <= pen_h_i;
  end

  // store reads: row i then row K + i, half 0
  reg rd_en_q;
  reg [EJ_IDX_W-1:0] rd_line_q;
  reg [EJ_BANKS-1:0] rd_keep_q;
  reg [EJ_MS_LAT:0] rd_pipe_q;
  reg [EJ_MS_LAT:0] rd_e22_pipe_q;
  reg [EJ_BANKS-1:0] read_keep;

  wire read_issue = (state_q == ST_READ) && !read_step_q[1];

  always @(*) begin
    for (keep_elem = 0; keep_elem < EJ_BANKS; keep_elem = keep_elem + 1) begin
      read_keep[keep_elem] = ({1'b0, keep_elem[2:0]} < {k_q, 1'b0});
    end
    capture_e12 = rd_pipe_q[EJ_MS_LAT] && !rd_e22_pipe_q[EJ_MS_LAT];
    capture_e22 = rd_pipe_q[EJ_MS_LAT] && rd_e22_pipe_q[EJ_MS_LAT];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q <= 1'b0;
      rd_line_q <= {EJ_IDX_W{1'b0}};
      rd_keep_q <= {EJ_BANKS{1'b0}};
      rd_pipe_q <= {(EJ_MS_LAT + 1) {1'b0}};
      rd_e22_pipe_q <= {(EJ_MS_LAT + 1) {1'b0}};
    end else begin
      rd_en_q <= read_issue;
      rd_line_q <= read_issue ? {2'b00, row_q} + (read_step_q[0] ? {1'b0, k_q} : 4'd0) : 4'd0;
      rd_keep_q <= read_issue ? read_keep : {EJ_BANKS{1'b0}};
      rd_pipe_q <= {rd_pipe_q[EJ_MS_LAT-1:0], read_issue};
      rd_e22_pipe_q <= {rd_e22_pipe_q[EJ_MS_LAT-1:0], read_issue && read_step_q[0]};
    end
  end

  // sequencer
  wire drained = (pending_q == {CNT_W{1'b0}}) && !req_valid_q && !finish_q && !value_valid_q;
  wire fetch_end = (fetch_q == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      group_q <= G_CMUL;
      pass_q <= P_PICK;
      k_q <= {EJ_K_W{1'b0}};
      m_q <= 3'd0;
      row_q <= 2'd0;
      item_q <= 4'd0;
      pair_q <= 2'd0;
      fetch_q <= 2'd0;
      read_step_q <= 2'd0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_cmul_q <= 1'b0;
      req_tag_q <= {EJ_ROT_TAG_W{1'b0}};
    end else begin
      done_q <= 1'b0;
      req_valid_q <= 1'b0;

      case (state_q)
        ST_IDLE: begin
          if (pen_start_i) begin
            k_q <= pen_k_i;
            pass_q <= P_PICK;
            m_q <= 3'd0;
            row_q <= 2'd0;
            read_step_q <= 2'd0;
            busy_q <= 1'b1;
            state_q <= ST_READ;
            if ((pen_k_i < 3'd2) || (pen_k_i > 3'd4)) begin
              group_q <= G_SCALE;
              item_q  <= 4'd0;
              state_q <= ST_MOVE;
            end
          end
        end

        ST_READ: begin
          if (read_issue) read_step_q <= read_step_q + 2'd1;
          if (capture_e22) begin
            read_step_q <= 2'd0;
            state_q <= ST_FETCH;
            group_q <= G_CMUL;
            item_q <= 4'd0;
            pair_q <= 2'd0;
            fetch_q <= 2'd0;
          end
        end

        ST_FETCH: begin
          fetch_q <= fetch_q + 2'd1;
          if (fetch_end) begin
            req_valid_q <= 1'b1;
            req_cmul_q  <= cmul_group;
            if (cmul_group) req_tag_q <= {(pass_q == P_N) ? TAG_R1 : TAG_R0, dst_slot};
            else req_tag_q <= {(pair_q == last_pair) ? TAG_LAST : TAG_PAIR, dst_slot};
            if (pair_q != last_pair) begin
              pair_q <= pair_q + 2'd1;
            end else begin
              pair_q <= 2'd0;
              item_q <= next_value;
              if (last_value) state_q <= ST_DRAIN;
            end
          end
        end

        ST_MOVE: begin
          item_q <= next_value;
          if (last_value) state_q <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (drained) begin
            item_q  <= 4'd0;
            pair_q  <= 2'd0;
            fetch_q <= 2'd0;
            case (group_q)
              G_CMUL, G_NROW: begin
                if ((group_q == G_CMUL) && (pass_q == P_N)) begin
                  group_q <= G_NROW;
                  state_q <= ST_FETCH;
                end else if (row_q != k_last) begin
                  row_q   <= row_q + 2'd1;
                  state_q <= ST_READ;
                end else if (pass_q == P_PICK) begin
                  group_q <= k2 ? G_DET : G_MINOR;
                  state_q <= ST_FETCH;
                end else if (pass_q == P_COF) begin
                  group_q <= k4 ? G_MINOR : k2 ? G_COPY : G_COF;
                  state_q <= k2 ? ST_MOVE : ST_FETCH;
                end else if (pen_stop_i) begin
                  state_q <= ST_IDLE;
                  busy_q  <= 1'b0;
                  done_q  <= 1'b1;
                end else begin
                  group_q <= G_SCALE;
                  state_q <= ST_MOVE;
                end
              end
              G_MINOR: begin
                group_q <= (pass_q == P_PICK) ? G_DET : G_COF;
                state_q <= ST_FETCH;
              end
              G_DET: begin
                row_q <= 2'd0;
                if (pen_stop_i) begin
                  state_q <= ST_IDLE;
                  busy_q  <= 1'b0;
                  done_q  <= 1'b1;
                end else begin
                  state_q <= ST_READ;
                  if (m_q != k_q) begin
                    m_q <= m_q + 3'd1;
                  end else begin
                    m_q <= best_m_q;
                    pass_q <= P_COF;
                  end
                end
              end
              G_COF, G_COPY: begin
                row_q   <= 2'd0;
                pass_q  <= P_N;
                state_q <= pen_stop_i ? ST_IDLE : ST_READ;
                busy_q  <= !pen_stop_i;
                done_q  <= pen_stop_i;
              end
              default: begin
                state_q <= ST_IDLE;
                busy_q  <= 1'b0;
                done_q  <= 1'b1;
              end
            endcase
          end
        end

        default: state_q <= ST_IDLE;
      endcase

    end
  end

  // outstanding lane requests, and the pipeline of their values
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {CNT_W{1'b0}};
      finish_q <= 1'b0;
      value_valid_q <= 1'b0;
      best_q <= {W{1'b0}};
      best_m_q <= 3'd0;
      largest_q <= {W{1'b0}};
    end else begin
      pending_q <= pending_q + {{(CNT_W - 1) {1'b0}}, req_valid_q} - {{(CNT_W - 1) {1'b0}}, result};
      finish_q <= result_dot && (result_kind == TAG_LAST);
      value_valid_q <= finish_q;

      // the largest |d| over the rotations, the smaller m on a tie
      if (value_valid_q && (group_q == G_DET) && ((m_q == 3'd0) || (value_mag > best_mag))) begin
        best_q   <= value_q;
        best_m_q <= m_q;
      end
      if (value_valid_q && (group_q == G_NROW) && (value_mag > largest_q)) begin
        largest_q <= value_mag;
      end

      if ((state_q == ST_IDLE) && pen_start_i) begin
        best_q <= {W{1'b0}};
        best_m_q <= 3'd0;
        largest_q <= {W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if ((state_q == ST_IDLE) && pen_start_i) begin
      idx_q <= pen_idx_i;
      sum_q <= {SUM_W{1'b0}};
    end else if (result_dot) begin
      sum_q <= sum_q + result_acc;
      finish_slot_q <= result_slot;
    end else if (finish_q) begin
      sum_q <= {SUM_W{1'b0}};
    end
    if (finish_q) begin
      value_q <= sum_word;
      value_slot_q <= finish_slot_q;
    end
  end

  // outputs; the scale step clears every entry outside K x K
  assign pen_h_o = file_y_q;

  assign pen_done_o = done_q;
  assign pen_q_o = scale_q;
  assign pen_d_o = {{(EJ_A_W - W) {best_q[W-1]}}, best_q};
  assign pen_m_o = best_m_q;

  assign pen_ms_v_rd_en_o = rd_en_q;
  assign pen_ms_v_rd_line_o = rd_line_q;
  assign pen_ms_v_rd_half_o = 1'b0;
  assign pen_ms_v_rd_keep_o = rd_keep_q;

  assign pen_rot_valid_o = req_valid_q;
  assign pen_rot_op_o = req_valid_q ? (req_cmul_q ? EJ_ROT_OP_CMUL : EJ_ROT_OP_DOT) : {EJ_ROT_OP_W{1'b0}};
  assign pen_rot_tag_o = req_valid_q ? req_tag_q : {EJ_ROT_TAG_W{1'b0}};
  assign pen_rot_shift_o = (req_valid_q && req_cmul_q) ? PENCIL_SHIFT : {EJ_ROT_SHIFT_W{1'b0}};
  assign pen_rot_a0_o = {
    {((EJ_LANES - 1) * EJ_LANE_A_W) {1'b0}}, req_valid_q ? req_a0_q : {EJ_LANE_A_W{1'b0}}
  };
  assign pen_rot_a1_o = {
    {((EJ_LANES - 1) * EJ_LANE_A_W) {1'b0}}, req_valid_q ? req_a1_q : {EJ_LANE_A_W{1'b0}}
  };
  assign pen_rot_b0_o = {
    {((EJ_LANES - 1) * EJ_LANE_B_W) {1'b0}}, req_valid_q ? req_b0_q : {EJ_LANE_B_W{1'b0}}
  };
  assign pen_rot_b1_o = {
    {((EJ_LANES - 1) * EJ_LANE_B_W) {1'b0}}, req_valid_q ? req_b1_q : {EJ_LANE_B_W{1'b0}}
  };
  assign pen_rot_b2_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};
  assign pen_rot_b3_o = {(EJ_LANES * EJ_LANE_B_W) {1'b0}};

  wire pen_unused = ^{
    rot_acc1_i, rot_acc0_i[EJ_LANES*EJ_ACC_W-1:EJ_ACC_W], rot_r0_i[EJ_LANES*EJ_A_W-1:W],
    rot_r1_i[EJ_LANES*EJ_A_W-1:W], port_biased[3:0], scale_shifted[W]
  };

endmodule
