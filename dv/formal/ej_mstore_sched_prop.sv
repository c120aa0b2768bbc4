module ej_mstore_sched_prop #(
    parameter M_LOW  = 4,
    parameter M_HIGH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic cov_ctx_valid_i,
    input logic [1023:0] cov_ctx_i,
    input logic mdl_ctx_ready_i,
    input logic jobq_abort_i,
    input logic [4:0] reg_thresh_i,
    input logic [4*24-1:0] rot_r0_i,
    input logic [4*24-1:0] rot_r1_i,
    input logic [4*40-1:0] rot_acc0_i,
    input logic [4*40-1:0] rot_acc1_i,
    input logic cor_valid_i,
    input logic [7:0] cor_tag_i,
    input logic [23:0] cor_x_i,
    input logic [23:0] cor_y_i,
    input logic [23:0] cor_z_i,
    input logic [5:0] cor_shift_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  localparam ELEM_W = 3;

  logic [EJ_CTX_W-1:0] ctx;
  logic jac_own;
  logic jac_rot_valid;
  logic [EJ_ROT_TAG_W-1:0] jac_rot_tag;
  logic jac_ms_a_rd_en;
  logic [EJ_IDX_W-1:0] jac_ms_a_rd_line;
  logic jac_ms_a_rd_half;
  logic jac_ms_a_wr_en;
  logic [EJ_IDX_W-1:0] jac_ms_a_wr_line;
  logic jac_ms_a_wr_half;
  logic [EJ_BANKS-1:0] jac_ms_a_wr_mask;
  logic [EJ_BANKS*EJ_A_W-1:0] jac_ms_a_wr_data;
  logic jac_ms_v_rd_en;
  logic [EJ_IDX_W-1:0] jac_ms_v_rd_line;
  logic jac_ms_v_rd_half;
  logic jac_ms_v_wr_en;
  logic [EJ_IDX_W-1:0] jac_ms_v_wr_line;
  logic jac_ms_v_wr_half;
  logic [EJ_BANKS-1:0] jac_ms_v_wr_mask;
  logic [EJ_BANKS*EJ_V_W-1:0] jac_ms_v_wr_data;
  logic [EJ_BANKS*EJ_A_W-1:0] ms_a_rd_data;
  logic [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data;

  logic [EJ_ROT_LAT-1:0] lane_valid_q;
  logic [EJ_ROT_TAG_W-1:0] lane_tag_q[EJ_ROT_LAT];

  assign ctx = cov_ctx_i[EJ_CTX_W-1:0];

  // The Jacobi unit is the only user of the store. The script cuts its angle
  // done flag and its convergence test, so angles arrive at any time and any
  // sweep may be the last.
  ej_jac u_jac (
      .clk               (clk),
      .rst_n             (rst_n),
      .cov_ctx_valid_i   (cov_ctx_valid_i),
      .jac_ctx_ready_o   (),
      .cov_ctx_i         (ctx),
      .jac_ctx_valid_o   (),
      .mdl_ctx_ready_i   (mdl_ctx_ready_i),
      .jac_ctx_o         (),
      .jac_own_o         (jac_own),
      .jobq_abort_i      (jobq_abort_i),
      .reg_thresh_i      (reg_thresh_i),
      .jac_eig_o         (),
      .jac_eig_idx_o     (),
      .jac_rot_valid_o   (jac_rot_valid),
      .jac_rot_op_o      (),
      .jac_rot_tag_o     (jac_rot_tag),
      .jac_rot_shift_o   (),
      .jac_rot_vsat_o    (),
      .jac_rot_a0_o      (),
      .jac_rot_a1_o      (),
      .jac_rot_b0_o      (),
      .jac_rot_b1_o      (),
      .jac_rot_b2_o      (),
      .jac_rot_b3_o      (),
      .rot_valid_i       (lane_valid_q[EJ_ROT_LAT-1]),
      .rot_tag_i         (lane_tag_q[EJ_ROT_LAT-1]),
      .rot_r0_i          (rot_r0_i),
      .rot_r1_i          (rot_r1_i),
      .rot_acc0_i        (rot_acc0_i),
      .rot_acc1_i        (rot_acc1_i),
      .jac_cor_valid_o   (),
      .jac_cor_op_o      (),
      .jac_cor_tag_o     (),
      .jac_cor_gain_o    (),
      .jac_cor_x_o       (),
      .jac_cor_y_o       (),
      .jac_cor_z_o       (),
      .cor_valid_i       (cor_valid_i),
      .cor_tag_i         (cor_tag_i),
      .cor_x_i           (cor_x_i),
      .cor_y_i           (cor_y_i),
      .cor_z_i           (cor_z_i),
      .cor_shift_i       (cor_shift_i),
      .jac_ms_a_rd_en_o  (jac_ms_a_rd_en),
      .jac_ms_a_rd_line_o(jac_ms_a_rd_line),
      .jac_ms_a_rd_half_o(jac_ms_a_rd_half),
      .ms_a_rd_data_i    (ms_a_rd_data),
      .jac_ms_a_wr_en_o  (jac_ms_a_wr_en),
      .jac_ms_a_wr_line_o(jac_ms_a_wr_line),
      .jac_ms_a_wr_half_o(jac_ms_a_wr_half),
      .jac_ms_a_wr_mask_o(jac_ms_a_wr_mask),
      .jac_ms_a_wr_data_o(jac_ms_a_wr_data),
      .jac_ms_v_rd_en_o  (jac_ms_v_rd_en),
      .jac_ms_v_rd_line_o(jac_ms_v_rd_line),
      .jac_ms_v_rd_half_o(jac_ms_v_rd_half),
      .ms_v_rd_data_i    (ms_v_rd_data),
      .jac_ms_v_wr_en_o  (jac_ms_v_wr_en),
      .jac_ms_v_wr_line_o(jac_ms_v_wr_line),
      .jac_ms_v_wr_half_o(jac_ms_v_wr_half),
      .jac_ms_v_wr_mask_o(jac_ms_v_wr_mask),
      .jac_ms_v_wr_data_o(jac_ms_v_wr_data)
  );

  // lanes: tags return after the lane latency, results are free

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= {lane_valid_q[EJ_ROT_LAT-2:0], jac_own & jac_rot_valid};
    end
  end

  always_ff @(posedge clk) begin
    lane_tag_q[0] <= jac_rot_tag;
    for (int s = 1; s < EJ_ROT_LAT; s++) lane_tag_q[s] <= lane_tag_q[s-1];
  end

  // owner gating as at the top level
  ej_mstore u_mstore (
      .clk           (clk),
      .rst_n         (rst_n),
      .ms_a_rd_en_i  (jac_own & jac_ms_a_rd_en),
      .ms_a_rd_col_i (1'b0),
      .ms_a_rd_line_i({EJ_IDX_W{jac_own}} & jac_ms_a_rd_line),
      .ms_a_rd_half_i(jac_own & jac_ms_a_rd_half),
      .ms_a_rd_data_o(ms_a_rd_data),
      .ms_a_wr_en_i  (jac_own & jac_ms_a_wr_en),
      .ms_a_wr_col_i (1'b0),
      .ms_a_wr_line_i({EJ_IDX_W{jac_own}} & jac_ms_a_wr_line),
      .ms_a_wr_half_i(jac_own & jac_ms_a_wr_half),
      .ms_a_wr_mask_i({EJ_BANKS{jac_own}} & jac_ms_a_wr_mask),
      .ms_a_wr_data_i(jac_ms_a_wr_data),
      .ms_v_rd_en_i  (jac_own & jac_ms_v_rd_en),
      .ms_v_rd_col_i (1'b0),
      .ms_v_rd_line_i({EJ_IDX_W{jac_own}} & jac_ms_v_rd_line),
      .ms_v_rd_half_i(jac_own & jac_ms_v_rd_half),
      .ms_v_rd_data_o(ms_v_rd_data),
      .ms_v_wr_en_i  (jac_own & jac_ms_v_wr_en),
      .ms_v_wr_col_i (1'b0),
      .ms_v_wr_line_i({EJ_IDX_W{jac_own}} & jac_ms_v_wr_line),
      .ms_v_wr_half_i(jac_own & jac_ms_v_wr_half),
      .ms_v_wr_mask_i({EJ_BANKS{jac_own}} & jac_ms_v_wr_mask),
      .ms_v_wr_data_i(jac_ms_v_wr_data)
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    assume (ctx[EJ_X_M_LSB+:EJ_M_W] >= M_LOW && ctx[EJ_X_M_LSB+:EJ_M_W] <= M_HIGH);
  end

  // bank ports of the store
  logic [EJ_BANKS-1:0] rd_en;
  logic [EJ_BANKS-1:0] wr_en;
  logic [EJ_BANKS-1:0] a_wr_hit;
  logic [EJ_BANKS-1:0] v_wr_hit;
  logic [EJ_BANK_ADDR_W-1:0] rd_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] wr_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] a_rd_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] v_rd_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] a_wr_addr[EJ_BANKS];
  logic [EJ_BANK_ADDR_W-1:0] v_wr_addr[EJ_BANKS];

  for (genvar b = 0; b < EJ_BANKS; b++) begin : g_port
    assign rd_en[b] = u_mstore.g_bank[b].rd_en;
    assign wr_en[b] = u_mstore.g_bank[b].wr_en;
    assign a_wr_hit[b] = u_mstore.g_bank[b].a_wr_hit;
    assign v_wr_hit[b] = u_mstore.g_bank[b].v_wr_hit;
    assign rd_addr[b] = u_mstore.g_bank[b].rd_addr;
    assign wr_addr[b] = u_mstore.g_bank[b].wr_addr;
    assign a_rd_addr[b] = u_mstore.g_bank[b].a_rd_addr;
    assign v_rd_addr[b] = u_mstore.g_bank[b].v_rd_addr;
    assign a_wr_addr[b] = u_mstore.g_bank[b].a_wr_addr;
    assign v_wr_addr[b] = u_mstore.g_bank[b].v_wr_addr;
  end

  // no read and write of one macro word in a cycle, and A and V never need
  // two words of one bank port
  always_comb begin
    for (int b = 0; b < EJ_BANKS; b++) begin
      if (rst_n) begin
        assert (!(rd_en[b] && wr_en[b] && rd_addr[b] == wr_addr[b]));
        assert (!(u_mstore.ms_a_rd_en_i && u_mstore.ms_v_rd_en_i) || a_rd_addr[b] == v_rd_addr[b]);
        assert (!(a_wr_hit[b] && v_wr_hit[b]) || a_wr_addr[b] == v_wr_addr[b]);
      end
    end
  end

  // non-vacuity: A rows written and V rows read at the largest size
  logic [EJ_M_W-1:0] size_q;

  always_ff @(posedge clk) begin
    if (u_jac.jac_state_q == 4'd0) size_q <= ctx[EJ_X_M_LSB+:EJ_M_W];
  end

  always_comb begin
    if (rst_n) begin
      cover (jac_own && jac_ms_a_wr_en && size_q == M_HIGH);
      cover (jac_own && jac_ms_v_rd_en && size_q == M_HIGH);
    end
  end

endmodule
