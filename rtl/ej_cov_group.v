module ej_cov_group (
    clk,
    rst_n,
    cov_start_i,
    cov_live_i,
    cov_m_i,
    cov_nx_i,
    cov_req_last_i,
    cov_req_end_i,
    cov_res_i,
    cov_res_last_i,
    rot_acc0_i,
    rot_acc1_i,
    cov_pop_ok_i,
    group_diag_valid_o,
    group_diag_last_o,
    group_diag_o,
    group_val_valid_o,
    group_val_odd_o,
    group_val_step_o,
    group_val_o,
    group_busy_o,
    group_drained_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  localparam GROUP_W = 5;
  // 18 words hold the groups of M = 16, and the array spans the whole address so that
  // no read can fall outside it
  localparam BUF_DEPTH = 32;
  localparam BUF_AW = 5;
  localparam SUMS_W = 2 * EJ_LANES * EJ_COV_ACC_W;
  // padded to whole 64-bit macro slices
  localparam BUF_W = (SUMS_W + 63) / 64 * 64;
  localparam PEND_W = EJ_ROT_LAT - 1;

  input wire clk;
  input wire rst_n;
  input wire cov_start_i;
  input wire cov_live_i;
  input wire [EJ_M_W-1:0] cov_m_i;
  input wire [EJ_SNAP_IDX_W-1:0] cov_nx_i;
  input wire cov_req_last_i;
  input wire cov_req_end_i;
  input wire cov_res_i;
  input wire cov_res_last_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc0_i;
  input wire [EJ_LANES*EJ_ACC_W-1:0] rot_acc1_i;
  input wire cov_pop_ok_i;
  output wire group_diag_valid_o;
  output wire group_diag_last_o;
  output wire [EJ_LANES*EJ_ACC_W-1:0] group_diag_o;
  output wire group_val_valid_o;
  output wire group_val_odd_o;
  output wire group_val_step_o;
  output wire [EJ_COV_ACC_W-1:0] group_val_o;
  output wire group_busy_o;
  output wire group_drained_o;

  integer i;

  // group buffer, one word of sums for each group
  wire group_capture = cov_res_i & cov_res_last_i;
  reg [PEND_W-1:0] group_pend_last_q;
  reg [PEND_W-1:0] group_pend_end_q;
  reg [GROUP_W-1:0] group_pre_word_q;
  reg [EJ_SNAP_IDX_W-1:0] group_pre_snap_q;
  reg group_cap_first_q;
  reg group_cap_final_q;
  reg [GROUP_W-1:0] group_cap_word_q;
  reg [GROUP_W-1:0] group_final_q;
  reg [GROUP_W-1:0] group_pop_word_q;
  reg [GROUP_W-1:0] group_wr_word_q;
  reg group_wr_read_q;
  reg [SUMS_W-1:0] group_buf_sum;
  wire [2*EJ_LANES*EJ_ACC_W-1:0] group_lane_sums = {rot_acc1_i, rot_acc0_i};
  wire [BUF_W-1:0] group_buf_rd_data;
  wire [SUMS_W-1:0] group_buf_vals = group_buf_rd_data[SUMS_W-1:0];

  // the word is read one cycle before the last result of its group arrives, so that the sums
  // are added and written in the result cycle straight from the lane outputs
  wire group_pre = group_pend_last_q[PEND_W-1];
  wire group_pre_end = group_pend_end_q[PEND_W-1];
  wire group_cap_rd = group_pre & (group_pre_snap_q != {EJ_SNAP_IDX_W{1'b0}});

  // the first snapshot adds nothing to the read data, but the synthesized adder passes an unknown
  // macro word on in the gate models, so a read port that the writer leaves free in that cycle
  // reads the zero word
  localparam [BUF_AW-1:0] ZERO_WORD = {BUF_AW{1'b1}};

  wire group_pop;
  wire group_hold;
  wire group_buf_rd_en = group_pre | group_pop | group_hold;
  wire [BUF_AW-1:0] group_buf_rd_addr = group_cap_rd ? group_pre_word_q :
      group_pop ? group_pop_word_q : group_hold ? group_wr_word_q : ZERO_WORD;

  // zero word, written during reset and in the first cycle after it
  wire group_buf_clear = ~cov_live_i;
  wire [BUF_AW-1:0] group_buf_wr_addr = group_buf_clear ? ZERO_WORD : group_cap_word_q;
  wire [SUMS_W-1:0] group_buf_wr_data = group_buf_sum & {SUMS_W{cov_live_i}};

  always @* begin
    for (i = 0; i < 2 * EJ_LANES; i = i + 1) begin
      group_buf_sum[i*EJ_COV_ACC_W+:EJ_COV_ACC_W] = {
        {(EJ_COV_ACC_W - EJ_ACC_W) {group_lane_sums[i*EJ_ACC_W+EJ_ACC_W-1]}},
        group_lane_sums[i*EJ_ACC_W+:EJ_ACC_W]
      } + (group_cap_first_q ? {EJ_COV_ACC_W{1'b0}} :
          group_buf_vals[i*EJ_COV_ACC_W+:EJ_COV_ACC_W]);
    end
  end

  ej_ram_1r1w #(
      .DEPTH (BUF_DEPTH),
      .WIDTH (BUF_W),
      .ADDR_W(BUF_AW)
  ) u_group_buf (
      .clk(clk),
      .rd_en_i(group_buf_rd_en),
      .rd_addr_i(group_buf_rd_addr),
      .rd_data_o(group_buf_rd_data),
      .wr_en_i(group_capture | group_buf_clear),
      .wr_addr_i(group_buf_wr_addr),
      .wr_mask_i({{(BUF_W - SUMS_W) {1'b0}}, {SUMS_W{1'b1}}}),
      .wr_data_i({{(BUF_W - SUMS_W) {1'b0}}, group_buf_wr_data})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_pend_last_q <= {PEND_W{1'b0}};
      group_pend_end_q  <= {PEND_W{1'b0}};
      group_pre_word_q  <= {GROUP_W{1'b0}};
      group_pre_snap_q  <= {EJ_SNAP_IDX_W{1'b0}};
      group_final_q     <= {GROUP_W{1'b0}};
      group_pop_word_q  <= {GROUP_W{1'b0}};
    end else if (cov_start_i) begin
      group_pend_last_q <= {PEND_W{1'b0}};
      group_pend_end_q  <= {PEND_W{1'b0}};
      group_pre_word_q  <= {GROUP_W{1'b0}};
      group_pre_snap_q  <= {EJ_SNAP_IDX_W{1'b0}};
      group_final_q     <= {GROUP_W{1'b0}};
      group_pop_word_q  <= {GROUP_W{1'b0}};
    end else begin
      group_pend_last_q <= {group_pend_last_q[PEND_W-2:0], cov_req_last_i};
      group_pend_end_q  <= {group_pend_end_q[PEND_W-2:0], cov_req_end_i};
      if (group_pre && group_pre_end) begin
        group_pre_word_q <= {GROUP_W{1'b0}};
        group_pre_snap_q <= group_pre_snap_q + 1'b1;
      end else if (group_pre) begin
        group_pre_word_q <= group_pre_word_q + 1'b1;
      end
      if (group_capture && group_cap_final_q) begin
        group_final_q <= group_final_q + 1'b1;
      end
      if (group_pop) begin
        group_pop_word_q <= group_pop_word_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_cap_word_q  <= {GROUP_W{1'b0}};
      group_cap_first_q <= 1'b0;
      group_cap_final_q <= 1'b0;
    end else begin
      group_cap_word_q  <= group_pre_word_q;
      group_cap_first_q <= group_pre_snap_q == {EJ_SNAP_IDX_W{1'b0}};
      group_cap_final_q <= group_pre_snap_q == cov_nx_i;
    end
  end

  // diagonal entries of every snapshot, for the trace
  reg [EJ_LANES*EJ_ACC_W-1:0] group_diag_vals;
  wire [EJ_M_W-1:0] group_m_round = cov_m_i + 5'd3;
  wire [GROUP_W-1:0] group_diag_groups = {2'b00, group_m_round[EJ_M_W-1:2]};

  always @* begin
    group_diag_vals = {EJ_LANES * EJ_ACC_W{1'b0}};
    for (i = 0; i < EJ_LANES; i = i + 1) begin
      if ({group_cap_word_q, i[1:0]} < {2'b00, cov_m_i}) begin
        group_diag_vals[i*EJ_ACC_W+:EJ_ACC_W] = i[0] ? rot_acc1_i[i*EJ_ACC_W+:EJ_ACC_W] :
            rot_acc0_i[i*EJ_ACC_W+:EJ_ACC_W];
      end
    end
  end

  // writer, two values per lane
  reg group_wr_active_q;
  reg [2:0] group_wr_idx_q;
  reg [GROUP_W-1:0] group_written_q;
  reg [EJ_COV_ACC_W-1:0] group_wr_pick;

  // the macro gives unknown data after a cycle without a read enable, so the word is read again
  // in every cycle that takes one of its values; a capture read takes the port for a cycle and
  // the writer then waits for its word
  wire group_wr_take = group_wr_active_q & group_wr_read_q;
  wire group_wr_last = group_wr_take & (group_wr_idx_q == 3'd7);
  wire group_wr_free = ~group_wr_active_q | group_wr_last;

  assign group_hold = group_wr_active_q & ~group_wr_last & ~group_cap_rd;

  assign group_pop = cov_pop_ok_i & group_wr_free & ~group_cap_rd &
      (group_pop_word_q < group_final_q);

  always @* begin
    group_wr_pick = {EJ_COV_ACC_W{1'b0}};
    for (i = 0; i < 2 * EJ_LANES; i = i + 1) begin
      if ({group_wr_idx_q[0], group_wr_idx_q[2:1]} == i[2:0]) begin
        group_wr_pick = group_buf_vals[i*EJ_COV_ACC_W+:EJ_COV_ACC_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_wr_word_q <= {GROUP_W{1'b0}};
    end else if (group_pop) begin
      group_wr_word_q <= group_pop_word_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_wr_active_q <= 1'b0;
      group_wr_read_q <= 1'b0;
      group_wr_idx_q <= 3'd0;
      group_written_q <= {GROUP_W{1'b0}};
    end else if (cov_start_i) begin
      group_wr_active_q <= 1'b0;
      group_wr_read_q <= 1'b0;
      group_wr_idx_q <= 3'd0;
      group_written_q <= {GROUP_W{1'b0}};
    end else begin
      group_wr_read_q <= group_pop | group_hold;
      if (group_wr_last) begin
        group_written_q <= group_written_q + 1'b1;
      end
      if (group_pop) begin
        group_wr_active_q <= 1'b1;
        group_wr_idx_q <= 3'd0;
      end else if (group_wr_take) begin
        group_wr_active_q <= group_wr_idx_q != 3'd7;
        group_wr_idx_q <= group_wr_idx_q + 1'b1;
      end
    end
  end

  // pad bits of the macro word and the rounding bits of M
  wire group_unused = ^{group_m_round[1:0], group_buf_rd_data[BUF_W-1:SUMS_W]};

  assign group_diag_valid_o = group_capture & (group_cap_word_q < group_diag_groups);
  assign group_diag_last_o = group_cap_final_q & (group_cap_word_q == group_diag_groups - 1'b1);
  assign group_diag_o = group_diag_vals;
  assign group_val_valid_o = group_wr_take;
  assign group_val_odd_o = group_wr_idx_q[0];
  assign group_val_step_o = group_wr_take & group_wr_idx_q[0];
  assign group_val_o = group_wr_pick;
  assign group_busy_o = group_wr_active_q;
  assign group_drained_o = (group_pop_word_q == group_final_q) & (group_written_q == group_final_q);

endmodule
