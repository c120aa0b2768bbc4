module ej_spec_rank (
    clk,
    rst_n,
    rank_clear_i,
    rank_valid_i,
    rank_quot_i,
    rank_expo_i,
    rank_angle_i,
    rank_bin_i,
    rank_used_o,
    rank_angle_o,
    rank_mant_o,
    rank_expo_o
);

  `include "ej_defs.vh"

  localparam SLOT_W = EJ_K_MAX;
  localparam KEY_W = EJ_PEAK_EXP_W + EJ_PEAK_W + EJ_BIN_W;

  input wire clk;
  input wire rst_n;
  input wire rank_clear_i;
  input wire rank_valid_i;
  // only the top 23 bits of a positive quotient carry the mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_COR_W-1:0] rank_quot_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EJ_COR_SHIFT_W-1:0] rank_expo_i;
  input wire [EJ_Q15_W-1:0] rank_angle_i;
  input wire [EJ_BIN_W-1:0] rank_bin_i;
  output wire [SLOT_W-1:0] rank_used_o;
  output wire [EJ_K_MAX*EJ_Q15_W-1:0] rank_angle_o;
  output wire [EJ_K_MAX*EJ_PEAK_W-1:0] rank_mant_o;
  output wire [EJ_K_MAX*EJ_PEAK_EXP_W-1:0] rank_expo_o;

  // loop indices
  integer slot;
  integer slot_2;
  integer slot_3;
  integer slot_4;

  // peak code of the vertex
  wire [EJ_PEAK_W-1:0] rank_mant;
  wire [EJ_PEAK_EXP_W-1:0] rank_expo;
  wire [EJ_PEAK_EXP_W-1:0] rank_shift;
  wire rank_top;
  wire rank_mid;

  assign rank_top = rank_quot_i[EJ_COR_W-2];
  assign rank_mid = rank_quot_i[EJ_COR_W-3];
  assign rank_shift = {
    {(EJ_PEAK_EXP_W - EJ_COR_SHIFT_W) {rank_expo_i[EJ_COR_SHIFT_W-1]}}, rank_expo_i
  };

  // the reciprocal can land just below one half, so a third case keeps bit 15 set
  assign rank_mant = rank_top ? rank_quot_i[EJ_COR_W-2-:EJ_PEAK_W] :
      rank_mid ? rank_quot_i[EJ_COR_W-3-:EJ_PEAK_W] : rank_quot_i[EJ_COR_W-4-:EJ_PEAK_W];
  assign rank_expo = rank_shift + (rank_top ? 8'd18 : rank_mid ? 8'd17 : 8'd16);

  // strongest first, ties to the lower bin
  reg [SLOT_W-1:0] rank_used_q;
  reg [EJ_K_MAX*KEY_W-1:0] rank_key_q;
  reg [EJ_K_MAX*EJ_Q15_W-1:0] rank_angle_q;
  reg [SLOT_W-1:0] rank_above;
  wire [SLOT_W-1:0] rank_above_up;
  wire [SLOT_W-1:0] rank_used_up;
  wire [EJ_K_MAX*KEY_W-1:0] rank_key_up;
  wire [EJ_K_MAX*EJ_Q15_W-1:0] rank_angle_up;
  wire [KEY_W-1:0] rank_key;

  assign rank_key = {
    ~rank_expo[EJ_PEAK_EXP_W-1], rank_expo[EJ_PEAK_EXP_W-2:0], rank_mant, ~rank_bin_i
  };

  always @(*) begin
    for (slot = 0; slot < EJ_K_MAX; slot = slot + 1) begin
      rank_above[slot] = !rank_used_q[slot] || (rank_key > rank_key_q[slot*KEY_W+:KEY_W]);
    end
  end

  // each slot seen from the one below it
  assign rank_above_up = {rank_above[SLOT_W-2:0], 1'b0};
  assign rank_used_up  = {rank_used_q[SLOT_W-2:0], 1'b0};
  assign rank_key_up   = {rank_key_q[(EJ_K_MAX-1)*KEY_W-1:0], {KEY_W{1'b0}}};
  assign rank_angle_up = {rank_angle_q[(EJ_K_MAX-1)*EJ_Q15_W-1:0], {EJ_Q15_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_used_q <= {SLOT_W{1'b0}};
    end else if (rank_clear_i) begin
      rank_used_q <= {SLOT_W{1'b0}};
    end else if (rank_valid_i) begin
      for (slot_2 = 0; slot_2 < EJ_K_MAX; slot_2 = slot_2 + 1) begin
        if (rank_above[slot_2]) begin
          rank_used_q[slot_2] <= !rank_above_up[slot_2] || rank_used_up[slot_2];
        end
      end
    end
  end

  // keys and angles of unused slots are never reported
  always @(posedge clk) begin
    if (rank_valid_i && !rank_clear_i) begin
      for (slot_4 = 0; slot_4 < EJ_K_MAX; slot_4 = slot_4 + 1) begin
        if (rank_above[slot_4]) begin
          if (!rank_above_up[slot_4]) begin
            rank_key_q[slot_4*KEY_W+:KEY_W] <= rank_key;
            rank_angle_q[slot_4*EJ_Q15_W+:EJ_Q15_W] <= rank_angle_i;
          end else begin
            rank_key_q[slot_4*KEY_W+:KEY_W] <= rank_key_up[slot_4*KEY_W+:KEY_W];
            rank_angle_q[slot_4*EJ_Q15_W+:EJ_Q15_W] <= rank_angle_up[slot_4*EJ_Q15_W+:EJ_Q15_W];
          end
        end
      end
    end
  end

  // codes of the reported peaks
  reg [EJ_K_MAX*EJ_PEAK_W-1:0] rank_mant_out;
  reg [EJ_K_MAX*EJ_PEAK_EXP_W-1:0] rank_expo_out;

  always @(*) begin
    for (slot_3 = 0; slot_3 < EJ_K_MAX; slot_3 = slot_3 + 1) begin
      rank_mant_out[slot_3*EJ_PEAK_W+:EJ_PEAK_W] = rank_key_q[slot_3*KEY_W+EJ_BIN_W+:EJ_PEAK_W];
      rank_expo_out[slot_3*EJ_PEAK_EXP_W+:EJ_PEAK_EXP_W] = {
        ~rank_key_q[slot_3*KEY_W+KEY_W-1],
        rank_key_q[slot_3*KEY_W+EJ_BIN_W+EJ_PEAK_W+:EJ_PEAK_EXP_W-1]
      };
    end
  end

  assign rank_used_o  = rank_used_q;
  assign rank_angle_o = rank_angle_q;
  assign rank_mant_o  = rank_mant_out;
  assign rank_expo_o  = rank_expo_out;

endmodule
