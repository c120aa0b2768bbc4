module ej_spec_min (
    clk,
    rst_n,
    min_clear_i,
    min_m_i,
    min_count_i,
    min_start_i,
    min_step_i,
    min_wrap_i,
    min_k_i,
    min_sq_valid_i,
    min_sq_acc0_i,
    min_sq_acc1_i,
    min_done_o,
    min_found_o,
    min_d0_o,
    min_num_o,
    min_den_o,
    min_u_o,
    min_bin_o
);

  `include "ej_defs.vh"

  localparam SPEC_D_W = 22;
  localparam SQ_W = EJ_ACC_W + 7;
  localparam DIFF_W = SQ_W + 1;
  localparam SLOT_W = EJ_K_MAX;
  localparam [SPEC_D_W-1:0] D_MAX = {SPEC_D_W{1'b1}};

  // end of scan
  localparam END_W = 3;
  localparam [END_W-1:0] END_SCAN = 3'd0;
  localparam [END_W-1:0] END_LAST = 3'd1;
  localparam [END_W-1:0] END_FIRST = 3'd2;
  localparam [END_W-1:0] END_FLUSH = 3'd3;
  localparam [END_W-1:0] END_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire min_clear_i;
  input wire [EJ_M_W-1:0] min_m_i;
  input wire [EJ_BIN_W-1:0] min_count_i;
  input wire [EJ_Q15_W-1:0] min_start_i;
  input wire [EJ_Q15_W-1:0] min_step_i;
  input wire min_wrap_i;
  input wire [EJ_K_W-1:0] min_k_i;
  input wire min_sq_valid_i;
  input wire [2*EJ_ACC_W-1:0] min_sq_acc0_i;
  input wire [2*EJ_ACC_W-1:0] min_sq_acc1_i;
  output wire min_done_o;
  output wire [EJ_K_W-1:0] min_found_o;
  output wire [EJ_K_MAX*SPEC_D_W-1:0] min_d0_o;
  output wire [EJ_K_MAX*EJ_LANE_A_W-1:0] min_num_o;
  output wire [EJ_K_MAX*EJ_LANE_A_W-1:0] min_den_o;
  output wire [EJ_K_MAX*EJ_Q15_W-1:0] min_u_o;
  output wire [EJ_K_MAX*EJ_BIN_W-1:0] min_bin_o;

  // loop indices
  integer slot;
  integer slot_2;
  integer slot_3;
  integer slot_4;

  // pair sums of the square lanes
  reg min_valid_s1;
  reg [EJ_ACC_W:0] min_high_s1;
  reg [EJ_ACC_W:0] min_low_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid_s1 <= 1'b0;
    end else begin
      min_valid_s1 <= min_sq_valid_i && !min_clear_i;
    end
  end

  always @(posedge clk) begin
    min_high_s1 <= {min_sq_acc0_i[EJ_ACC_W-1], min_sq_acc0_i[0+:EJ_ACC_W]} +
          {min_sq_acc0_i[2*EJ_ACC_W-1], min_sq_acc0_i[EJ_ACC_W+:EJ_ACC_W]};
    min_low_s1 <= {min_sq_acc1_i[EJ_ACC_W-1], min_sq_acc1_i[0+:EJ_ACC_W]} +
          {min_sq_acc1_i[2*EJ_ACC_W-1], min_sq_acc1_i[EJ_ACC_W+:EJ_ACC_W]};
  end

  // sum of squares
  reg min_valid_s2;
  reg [SQ_W-1:0] min_square_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid_s2 <= 1'b0;
    end else begin
      min_valid_s2 <= min_valid_s1 && !min_clear_i;
    end
  end

  always @(posedge clk) begin
    min_square_s2 <= {min_high_s1, 6'b000000} + {{(SQ_W - EJ_ACC_W - 1) {min_low_s1[EJ_ACC_W]}}, min_low_s1};
  end

  // distance from the array size
  reg min_valid_s3;
  reg [DIFF_W-1:0] min_diff_s3;
  wire [DIFF_W-1:0] min_size;

  assign min_size = {{(DIFF_W - EJ_M_W - 40) {1'b0}}, min_m_i, 40'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid_s3 <= 1'b0;
    end else begin
      min_valid_s3 <= min_valid_s2 && !min_clear_i;
    end
  end

  always @(posedge clk) begin
    min_diff_s3 <= min_size - {min_square_s2[SQ_W-1], min_square_s2} + {{(DIFF_W - 22) {1'b0}}, 22'h200000};
  end

  // clamp to the d range
  reg min_valid_s4;
  reg [SPEC_D_W-1:0] min_d_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid_s4 <= 1'b0;
    end else begin
      min_valid_s4 <= min_valid_s3 && !min_clear_i;
    end
  end

  always @(posedge clk) begin
    if (min_diff_s3[DIFF_W-1]) begin
      min_d_s4 <= {SPEC_D_W{1'b0}};
    end else if (min_diff_s3[DIFF_W-2:22+SPEC_D_W] != {(DIFF_W - 23 - SPEC_D_W) {1'b0}}) begin
      min_d_s4 <= D_MAX;
    end else begin
      min_d_s4 <= min_diff_s3[22+:SPEC_D_W];
    end
  end

  // window over the last bins
  reg [EJ_BIN_W-1:0] min_received_q;
  reg [EJ_Q15_W-1:0] min_u_next_q;
  reg [EJ_Q15_W-1:0] min_u_prev_q;
  reg [SPEC_D_W-1:0] min_d_prev_q;
  reg [SPEC_D_W-1:0] min_d_prev2_q;
  reg [SPEC_D_W-1:0] min_d_first_q;
  reg [SPEC_D_W-1:0] min_d_second_q;
  reg [END_W-1:0] min_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_received_q <= {EJ_BIN_W{1'b0}};
    end else if (min_clear_i) begin
      min_received_q <= {EJ_BIN_W{1'b0}};
    end else if (min_valid_s4) begin
      min_received_q <= min_received_q + {{(EJ_BIN_W - 1) {1'b0}}, 1'b1};
    end
  end

  // the first bins of a job load the window before any test reads it
  always @(posedge clk) begin
    if (min_valid_s4 && !min_clear_i) begin
      if (min_received_q == {EJ_BIN_W{1'b0}}) begin
        min_u_prev_q <= min_start_i;
        min_u_next_q <= min_start_i + min_step_i;
      end else begin
        min_u_prev_q <= min_u_next_q;
        min_u_next_q <= min_u_next_q + min_step_i;
      end
      min_d_prev_q  <= min_d_s4;
      min_d_prev2_q <= min_d_prev_q;
      if (min_received_q == {EJ_BIN_W{1'b0}}) begin
        min_d_first_q <= min_d_s4;
      end
      if (min_received_q == {{(EJ_BIN_W - 1) {1'b0}}, 1'b1}) begin
        min_d_second_q <= min_d_s4;
      end
    end
  end

  wire min_all_in;
  assign min_all_in = (min_received_q == min_count_i) && !min_valid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_end_q <= END_SCAN;
    end else if (min_clear_i) begin
      min_end_q <= END_SCAN;
    end else begin
      case (min_end_q)
        END_SCAN: begin
          if (min_all_in) begin
            min_end_q <= END_LAST;
          end
        end
        END_LAST: begin
          min_end_q <= min_wrap_i ? END_FIRST : END_FLUSH;
        end
        END_FIRST: begin
          min_end_q <= END_FLUSH;
        end
        END_FLUSH: begin
          min_end_q <= END_DONE;
        end
        default: begin
          min_end_q <= min_end_q;
        end
      endcase
    end
  end

  // candidate minima
  reg min_cand_d;
  reg min_fine_d;
  reg [SPEC_D_W-1:0] min_dc_d;
  reg [SPEC_D_W-1:0] min_dm_d;
  reg [SPEC_D_W-1:0] min_dp_d;
  reg [EJ_Q15_W-1:0] min_cu_d;
  reg [EJ_BIN_W-1:0] min_cbin_d;
  wire min_single;

  assign min_single = (min_count_i == {{(EJ_BIN_W - 1) {1'b0}}, 1'b1});

  always @(*) begin
    min_cand_d = 1'b0;
    min_fine_d = 1'b0;
    min_dc_d   = min_d_prev_q;
    min_dm_d   = min_d_prev2_q;
    min_dp_d   = min_d_s4;
    min_cu_d   = min_u_prev_q;
    min_cbin_d = min_received_q - {{(EJ_BIN_W - 1) {1'b0}}, 1'b1};
    if (min_valid_s4 && (min_received_q == {{(EJ_BIN_W - 1) {1'b0}}, 1'b1})) begin
      // first bin, right test only unless the grid closes
      min_cand_d = !min_wrap_i && (min_d_prev_q <= min_d_s4);
    end else if (min_valid_s4 && (min_received_q != {EJ_BIN_W{1'b0}})) begin
      min_cand_d = (min_d_prev_q < min_d_prev2_q) && (min_d_prev_q <= min_d_s4);
      min_fine_d = 1'b1;
    end else if (min_end_q == END_LAST) begin
      if (min_single) begin
        min_cand_d = 1'b1;
      end else begin
        min_cand_d = (min_d_prev_q < min_d_prev2_q) &&
            (!min_wrap_i || (min_d_prev_q <= min_d_first_q));
        min_fine_d = min_wrap_i;
        min_dp_d = min_d_first_q;
      end
    end else if (min_end_q == END_FIRST) begin
      min_cand_d = (min_d_first_q < min_d_prev_q) && (min_d_first_q <= min_d_second_q);
      min_fine_d = 1'b1;
      min_dc_d   = min_d_first_q;
      min_dm_d   = min_d_prev_q;
      min_dp_d   = min_d_second_q;
      min_cu_d   = min_start_i;
      min_cbin_d = {EJ_BIN_W{1'b0}};
    end
  end

  reg min_cand_q;
  reg min_fine_q;
  reg [SPEC_D_W-1:0] min_dc_q;
  reg [SPEC_D_W-1:0] min_dm_q;
  reg [SPEC_D_W-1:0] min_dp_q;
  reg [EJ_Q15_W-1:0] min_cu_q;
  reg [EJ_BIN_W-1:0] min_cbin_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_cand_q <= 1'b0;
      min_fine_q <= 1'b0;
    end else begin
      min_cand_q <= min_cand_d && !min_clear_i;
      min_fine_q <= min_fine_d;
    end
  end

  always @(posedge clk) begin
    min_dc_q   <= min_dc_d;
    min_dm_q   <= min_dm_d;
    min_dp_q   <= min_dp_d;
    min_cu_q   <= min_cu_d;
    min_cbin_q <= min_cbin_d;
  end

  // parabola terms
  wire [EJ_LANE_A_W-1:0] min_num;
  wire [EJ_LANE_A_W-1:0] min_den;

  assign min_num = min_fine_q ? ({2'b00, min_dm_q} - {2'b00, min_dp_q}) : {EJ_LANE_A_W{1'b0}};
  assign min_den = min_fine_q ?
      ({2'b00, min_dm_q} + {2'b00, min_dp_q} - {1'b0, min_dc_q, 1'b0}) :
      {{(EJ_LANE_A_W - 1) {1'b0}}, 1'b1};

  // kept minima, smallest d first, ties to the lower bin
  reg [SLOT_W-1:0] min_used_q;
  reg [EJ_K_MAX*SPEC_D_W-1:0] min_d0_q;
  reg [EJ_K_MAX*EJ_LANE_A_W-1:0] min_num_q;
  reg [EJ_K_MAX*EJ_LANE_A_W-1:0] min_den_q;
  reg [EJ_K_MAX*EJ_Q15_W-1:0] min_u_q;
  reg [EJ_K_MAX*EJ_BIN_W-1:0] min_bin_q;

  reg [SLOT_W-1:0] min_below;
  wire [SLOT_W-1:0] min_below_up;
  wire [SLOT_W-1:0] min_used_up;
  wire [EJ_K_MAX*SPEC_D_W-1:0] min_d0_up;
  wire [EJ_K_MAX*EJ_LANE_A_W-1:0] min_num_up;
  wire [EJ_K_MAX*EJ_LANE_A_W-1:0] min_den_up;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] min_u_up;
  wire [EJ_K_MAX*EJ_BIN_W-1:0] min_bin_up;

  always @(*) begin
    for (slot = 0; slot < EJ_K_MAX; slot = slot + 1) begin
      min_below[slot] = !min_used_q[slot] ||
          ({min_dc_q, min_cbin_q} <
           {min_d0_q[slot*SPEC_D_W+:SPEC_D_W], min_bin_q[slot*EJ_BIN_W+:EJ_BIN_W]});
    end
  end

  // each slot seen from the one below it
  assign min_below_up = {min_below[SLOT_W-2:0], 1'b0};
  assign min_used_up = {min_used_q[SLOT_W-2:0], 1'b0};
  assign min_d0_up = {min_d0_q[(EJ_K_MAX-1)*SPEC_D_W-1:0], {SPEC_D_W{1'b0}}};
  assign min_num_up = {min_num_q[(EJ_K_MAX-1)*EJ_LANE_A_W-1:0], {EJ_LANE_A_W{1'b0}}};
  assign min_den_up = {min_den_q[(EJ_K_MAX-1)*EJ_LANE_A_W-1:0], {EJ_LANE_A_W{1'b0}}};
  assign min_u_up = {min_u_q[(EJ_K_MAX-1)*EJ_Q15_W-1:0], {EJ_Q15_W{1'b0}}};
  assign min_bin_up = {min_bin_q[(EJ_K_MAX-1)*EJ_BIN_W-1:0], {EJ_BIN_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_used_q <= {SLOT_W{1'b0}};
    end else if (min_clear_i) begin
      min_used_q <= {SLOT_W{1'b0}};
    end else if (min_cand_q) begin
      for (slot_4 = 0; slot_4 < EJ_K_MAX; slot_4 = slot_4 + 1) begin
        if ((slot_4 < min_k_i) && min_below[slot_4]) begin
          min_used_q[slot_4] <= !min_below_up[slot_4] || min_used_up[slot_4];
        end
      end
    end
  end

  // the used slots form a prefix, and only those are read
  always @(posedge clk) begin
    if (min_cand_q && !min_clear_i) begin
      for (slot_2 = 0; slot_2 < EJ_K_MAX; slot_2 = slot_2 + 1) begin
        if ((slot_2 < min_k_i) && min_below[slot_2]) begin
          if (!min_below_up[slot_2]) begin
            min_d0_q[slot_2*SPEC_D_W+:SPEC_D_W] <= min_dc_q;
            min_num_q[slot_2*EJ_LANE_A_W+:EJ_LANE_A_W] <= min_num;
            min_den_q[slot_2*EJ_LANE_A_W+:EJ_LANE_A_W] <= min_den;
            min_u_q[slot_2*EJ_Q15_W+:EJ_Q15_W] <= min_cu_q;
            min_bin_q[slot_2*EJ_BIN_W+:EJ_BIN_W] <= min_cbin_q;
          end else begin
            min_d0_q[slot_2*SPEC_D_W+:SPEC_D_W] <= min_d0_up[slot_2*SPEC_D_W+:SPEC_D_W];
            min_num_q[slot_2*EJ_LANE_A_W+:EJ_LANE_A_W] <= min_num_up[slot_2*EJ_LANE_A_W+:EJ_LANE_A_W];
            min_den_q[slot_2*EJ_LANE_A_W+:EJ_LANE_A_W] <= min_den_up[slot_2*EJ_LANE_A_W+:EJ_LANE_A_W];
            min_u_q[slot_2*EJ_Q15_W+:EJ_Q15_W] <= min_u_up[slot_2*EJ_Q15_W+:EJ_Q15_W];
            min_bin_q[slot_2*EJ_BIN_W+:EJ_BIN_W] <= min_bin_up[slot_2*EJ_BIN_W+:EJ_BIN_W];
          end
        end
      end
    end
  end

  reg [EJ_K_W-1:0] min_found;

  always @(*) begin
    min_found = {EJ_K_W{1'b0}};
    for (slot_3 = 0; slot_3 < EJ_K_MAX; slot_3 = slot_3 + 1) begin
      if (min_used_q[slot_3]) begin
        min_found = min_found + {{(EJ_K_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign min_done_o = (min_end_q == END_DONE);
  assign min_found_o = min_found;
  assign min_d0_o = min_d0_q;
  assign min_num_o = min_num_q;
  assign min_den_o = min_den_q;
  assign min_u_o = min_u_q;
  assign min_bin_o = min_bin_q;

endmodule
