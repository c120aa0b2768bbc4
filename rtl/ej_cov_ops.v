module ej_cov_ops (
    clk,
    cov_m_i,
    cov_seq_sub_i,
    cov_first_q1_i,
    cov_sub_q1_i,
    cov_valid_q2_i,
    cov_desc_q2_i,
    prep_snap_i,
    ops_a0_o,
    ops_a1_o,
    ops_b0_o,
    ops_b1_o,
    ops_b2_o,
    ops_b3_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  localparam N = EJ_M_MAX;
  localparam PAIRS = EJ_M_MAX / 2;
  localparam PAIR_W = EJ_IDX_W - 1;
  localparam SUB_W = 5;
  localparam SLOT_W = 1 + EJ_IDX_W + PAIR_W;
  localparam DESC_W = EJ_LANES * SLOT_W;
  localparam YC_W = 2 * EJ_Y_W;
  localparam CEN_W = EJ_SNAP_W + 18;

  input wire clk;
  input wire [EJ_M_W-1:0] cov_m_i;
  input wire [SUB_W-1:0] cov_seq_sub_i;
  input wire cov_first_q1_i;
  input wire [SUB_W-1:0] cov_sub_q1_i;
  input wire cov_valid_q2_i;
  input wire [DESC_W-1:0] cov_desc_q2_i;
  input wire [EJ_CH_MAX*EJ_CPLX_W-1:0] prep_snap_i;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] ops_a0_o;
  output wire [EJ_LANES*EJ_LANE_A_W-1:0] ops_a1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] ops_b0_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] ops_b1_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] ops_b2_o;
  output wire [EJ_LANES*EJ_LANE_B_W-1:0] ops_b3_o;

  integer i;
  integer j;

  wire [EJ_M_W-2:0] ops_half = cov_m_i[EJ_M_W-1:1];
  wire ops_odd = cov_m_i[0];

  // center and window stages
  reg [EJ_CPLX_W-1:0] ops_cen_x_q1;
  reg [YC_W-1:0] ops_cen_q2;
  reg [N*EJ_CPLX_W-1:0] ops_win_q2;

  // lane operands
  reg [EJ_LANES*EJ_LANE_A_W-1:0] ops_a0_q;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] ops_a1_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] ops_b0_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] ops_b1_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] ops_b2_q;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] ops_b3_q;

  reg [EJ_CPLX_W-1:0] ops_cen_pick;
  reg [EJ_CPLX_W-1:0] ops_win_feed;
  reg [N*YC_W-1:0] ops_y_next;
  reg [EJ_CPLX_W-1:0] ops_hi;
  reg [EJ_CPLX_W-1:0] ops_lo;
  reg [YC_W-1:0] ops_pick_a;
  reg [2*YC_W-1:0] ops_pick_b;
  reg [SLOT_W-1:0] ops_lane_slot;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] ops_a0_d;
  reg [EJ_LANES*EJ_LANE_A_W-1:0] ops_a1_d;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] ops_b0_d;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] ops_b1_d;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] ops_b2_d;
  reg [EJ_LANES*EJ_LANE_B_W-1:0] ops_b3_d;

  wire [SUB_W-1:0] ops_cen_idx = cov_seq_sub_i + {1'b0, ops_half};
  wire [SUB_W:0] ops_feed_idx = {1'b0, cov_sub_q1_i} + N[SUB_W:0] - 1'b1;
  wire [CEN_W-1:0] ops_cen_re;
  wire [CEN_W-1:0] ops_cen_im;

  function [CEN_W-1:0] sext_part;
    input [EJ_SNAP_W-1:0] part;
    begin
      sext_part = {{(CEN_W - EJ_SNAP_W) {part[EJ_SNAP_W-1]}}, part};
    end
  endfunction

  function [CEN_W-1:0] csa_sum;
    input [CEN_W-1:0] a;
    input [CEN_W-1:0] b;
    input [CEN_W-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [CEN_W-1:0] csa_carry;
    input [CEN_W-1:0] a;
    input [CEN_W-1:0] b;
    input [CEN_W-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // sqrt 2 as 92682 / 2^16 in shifted copies with the rounding constant of
  // rnd(x, 16), reduced in a carry-save tree so that one carry chain remains
  function [CEN_W-1:0] center_scale;
    input [EJ_SNAP_W-1:0] part;
    reg [CEN_W-1:0] wide;
    reg [CEN_W-1:0] round;
    reg [CEN_W-1:0] sum1;
    reg [CEN_W-1:0] carry1;
    reg [CEN_W-1:0] sum2;
    reg [CEN_W-1:0] carry2;
    reg [CEN_W-1:0] sum3;
    reg [CEN_W-1:0] carry3;
    reg [CEN_W-1:0] sum4;
    reg [CEN_W-1:0] carry4;
    reg [CEN_W-1:0] sum5;
    reg [CEN_W-1:0] carry5;
    reg [CEN_W-1:0] sum6;
    reg [CEN_W-1:0] carry6;
    begin
      wide = sext_part(part);
      round = {{(CEN_W - 16) {1'b0}}, 16'h8000 - {15'd0, part[EJ_SNAP_W-1]}};

      sum1 = csa_sum(wide << 16, wide << 14, wide << 13);
      carry1 = csa_carry(wide << 16, wide << 14, wide << 13);
      sum2 = csa_sum(wide << 11, wide << 9, wide << 3);
      carry2 = csa_carry(wide << 11, wide << 9, wide << 3);

      sum3 = csa_sum(sum1, carry1, sum2);
      carry3 = csa_carry(sum1, carry1, sum2);
      sum4 = csa_sum(carry2, wide << 1, round);
      carry4 = csa_carry(carry2, wide << 1, round);

      sum5 = csa_sum(sum3, carry3, sum4);
      carry5 = csa_carry(sum3, carry3, sum4);

      sum6 = csa_sum(sum5, carry5, carry4);
      carry6 = csa_carry(sum5, carry5, carry4);

      center_scale = sum6 + carry6;
    end
  endfunction

  function [EJ_Y_W-1:0] sum_part;
    input [EJ_SNAP_W-1:0] left;
    input [EJ_SNAP_W-1:0] right;
    begin
      sum_part = {left[EJ_SNAP_W-1], left} + {right[EJ_SNAP_W-1], right};
    end
  endfunction

  function [EJ_Y_W-1:0] diff_part;
    input [EJ_SNAP_W-1:0] left;
    input [EJ_SNAP_W-1:0] right;
    begin
      diff_part = {left[EJ_SNAP_W-1], left} - {right[EJ_SNAP_W-1], right};
    end
  endfunction

  function [EJ_LANE_A_W-1:0] sext_a;
    input [EJ_Y_W-1:0] part;
    begin
      sext_a = {{(EJ_LANE_A_W - EJ_Y_W) {part[EJ_Y_W-1]}}, part};
    end
  endfunction

  function [EJ_LANE_B_W-1:0] sext_b;
    input [EJ_Y_W-1:0] part;
    begin
      sext_b = {{(EJ_LANE_B_W - EJ_Y_W) {part[EJ_Y_W-1]}}, part};
    end
  endfunction

  assign ops_cen_re = center_scale(ops_cen_x_q1[EJ_SNAP_W-1:0]);
  assign ops_cen_im = center_scale(ops_cen_x_q1[EJ_CPLX_W-1:EJ_SNAP_W]);

  // center channel and window feed
  always @* begin
    ops_cen_pick = {EJ_CPLX_W{1'b0}};
    ops_win_feed = {EJ_CPLX_W{1'b0}};
    for (i = 0; i < EJ_CH_MAX; i = i + 1) begin
      if (ops_cen_idx == i[SUB_W-1:0]) begin
        ops_cen_pick = prep_snap_i[i*EJ_CPLX_W+:EJ_CPLX_W];
      end
      if (ops_feed_idx == i[SUB_W:0]) begin
        ops_win_feed = prep_snap_i[i*EJ_CPLX_W+:EJ_CPLX_W];
      end
    end
  end

  // unitary transform of the window, taps fixed by M
  always @* begin
    ops_y_next = {N * YC_W{1'b0}};
    for (i = 0; i < PAIRS; i = i + 1) begin
      ops_lo = ops_win_q2[i*EJ_CPLX_W+:EJ_CPLX_W];
      ops_hi = {EJ_CPLX_W{1'b0}};
      for (j = 0; j < N; j = j + 1) begin
        if (cov_m_i == i[EJ_M_W-1:0] + j[EJ_M_W-1:0] + 1'b1) begin
          ops_hi = ops_win_q2[j*EJ_CPLX_W+:EJ_CPLX_W];
        end
      end
      ops_y_next[2*i*YC_W+:YC_W] = {
        sum_part(ops_lo[EJ_CPLX_W-1:EJ_SNAP_W], ops_hi[EJ_CPLX_W-1:EJ_SNAP_W]),
        sum_part(ops_lo[EJ_SNAP_W-1:0], ops_hi[EJ_SNAP_W-1:0])
      };
      ops_y_next[(2*i+1)*YC_W+:YC_W] = {
        diff_part(ops_hi[EJ_SNAP_W-1:0], ops_lo[EJ_SNAP_W-1:0]),
        diff_part(ops_lo[EJ_CPLX_W-1:EJ_SNAP_W], ops_hi[EJ_CPLX_W-1:EJ_SNAP_W])
      };
      if (ops_odd && ops_half == i[EJ_M_W-2:0]) begin
        ops_y_next[2*i*YC_W+:YC_W] = ops_cen_q2;
      end
    end
  end

  // lane operands
  always @* begin
    ops_a0_d = {EJ_LANES * EJ_LANE_A_W{1'b0}};
    ops_a1_d = {EJ_LANES * EJ_LANE_A_W{1'b0}};
    ops_b0_d = {EJ_LANES * EJ_LANE_B_W{1'b0}};
    ops_b1_d = {EJ_LANES * EJ_LANE_B_W{1'b0}};
    ops_b2_d = {EJ_LANES * EJ_LANE_B_W{1'b0}};
    ops_b3_d = {EJ_LANES * EJ_LANE_B_W{1'b0}};
    for (i = 0; i < EJ_LANES; i = i + 1) begin
      ops_lane_slot = cov_desc_q2_i[i*SLOT_W+:SLOT_W];
      ops_pick_a = {YC_W{1'b0}};
      ops_pick_b = {2 * YC_W{1'b0}};
      for (j = 0; j < N; j = j + 1) begin
        if (ops_lane_slot[PAIR_W+:EJ_IDX_W] == j[EJ_IDX_W-1:0]) begin
          ops_pick_a = ops_y_next[j*YC_W+:YC_W];
        end
      end
      for (j = 0; j < PAIRS; j = j + 1) begin
        if (ops_lane_slot[PAIR_W-1:0] == j[PAIR_W-1:0]) begin
          ops_pick_b = ops_y_next[2*j*YC_W+:2*YC_W];
        end
      end
      if (cov_valid_q2_i && ops_lane_slot[SLOT_W-1]) begin
        ops_a0_d[i*EJ_LANE_A_W+:EJ_LANE_A_W] = sext_a(ops_pick_a[EJ_Y_W-1:0]);
        ops_a1_d[i*EJ_LANE_A_W+:EJ_LANE_A_W] = sext_a(ops_pick_a[YC_W-1:EJ_Y_W]);
        ops_b0_d[i*EJ_LANE_B_W+:EJ_LANE_B_W] = sext_b(ops_pick_b[EJ_Y_W-1:0]);
        ops_b1_d[i*EJ_LANE_B_W+:EJ_LANE_B_W] = sext_b(ops_pick_b[YC_W-1:EJ_Y_W]);
        ops_b2_d[i*EJ_LANE_B_W+:EJ_LANE_B_W] = sext_b(ops_pick_b[YC_W+:EJ_Y_W]);
        ops_b3_d[i*EJ_LANE_B_W+:EJ_LANE_B_W] = sext_b(ops_pick_b[YC_W+EJ_Y_W+:EJ_Y_W]);
      end
    end
  end

  always @(posedge clk) begin
    ops_cen_x_q1 <= ops_cen_pick;
    ops_cen_q2   <= {ops_cen_im[16+:EJ_Y_W], ops_cen_re[16+:EJ_Y_W]};
    // the window slides one channel a subarray and reloads at each group
    if (cov_first_q1_i) begin
      ops_win_q2 <= prep_snap_i[N*EJ_CPLX_W-1:0];
    end else begin
      ops_win_q2 <= {ops_win_feed, ops_win_q2[N*EJ_CPLX_W-1:EJ_CPLX_W]};
    end
  end

  // operands are zero outside a request, so they are clean one cycle into reset
  always @(posedge clk) begin
    ops_a0_q <= ops_a0_d;
    ops_a1_q <= ops_a1_d;
    ops_b0_q <= ops_b0_d;
    ops_b1_q <= ops_b1_d;
    ops_b2_q <= ops_b2_d;
    ops_b3_q <= ops_b3_d;
  end

  assign ops_a0_o = ops_a0_q;
  assign ops_a1_o = ops_a1_q;
  assign ops_b0_o = ops_b0_q;
  assign ops_b1_o = ops_b1_q;
  assign ops_b2_o = ops_b2_q;
  assign ops_b3_o = ops_b3_q;

  // sign bits and rounding bits of the center part
  wire ops_unused = ^{ops_cen_re[CEN_W-1], ops_cen_re[15:0], ops_cen_im[CEN_W-1], ops_cen_im[15:0]};

endmodule
