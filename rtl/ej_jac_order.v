module ej_jac_order (
    clk,
    rst_n,
    ord_m_i,
    ord_step_i,
    ord_p_o,
    ord_q_o,
    ord_valid_o,
    ord_phantom_o,
    ord_col_pair_o,
    ord_col_side_o
);

  `include "ej_defs.vh"

  parameter M_MAX = EJ_M_MAX;

  localparam PAIRS = M_MAX / 2;
  localparam PAIR_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [EJ_M_W-1:0] ord_m_i;
  input wire [EJ_IDX_W-1:0] ord_step_i;
  output reg [PAIRS*EJ_IDX_W-1:0] ord_p_o;
  output reg [PAIRS*EJ_IDX_W-1:0] ord_q_o;
  output reg [PAIRS-1:0] ord_valid_o;
  output reg ord_phantom_o;
  output reg [M_MAX*PAIR_W-1:0] ord_col_pair_o;
  output reg [M_MAX-1:0] ord_col_side_o;

  // padded size n + 1 and the fixed index n
  wire [EJ_M_W-1:0] ord_size;
  wire [EJ_M_W-1:0] ord_last;
  wire [EJ_M_W-2:0] ord_half;

  assign ord_size = ord_m_i + {{(EJ_M_W - 1) {1'b0}}, ord_m_i[0]};
  assign ord_last = ord_size - 1'b1;
  assign ord_half = ord_size[EJ_M_W-1:1];

  // pair k is {(s + k) mod n, (s - k) mod n}, pair 0 is {s, n}
  reg [PAIRS*EJ_IDX_W-1:0] ord_p_d;
  reg [PAIRS*EJ_IDX_W-1:0] ord_q_d;
  reg [PAIRS-1:0] ord_valid_d;
  reg [EJ_M_W-1:0] ord_up;
  reg [EJ_M_W-1:0] ord_down;
  reg [EJ_M_W-1:0] ord_up_mod;
  reg [EJ_M_W-1:0] ord_down_mod;
  integer k;

  always @(*) begin
    ord_p_d = {(PAIRS * EJ_IDX_W) {1'b1}};
    ord_q_d = {(PAIRS * EJ_IDX_W) {1'b1}};
    ord_valid_d = {PAIRS{1'b0}};
    ord_up = {EJ_M_W{1'b0}};
    ord_down = {EJ_M_W{1'b0}};
    ord_up_mod = {EJ_M_W{1'b0}};
    ord_down_mod = {EJ_M_W{1'b0}};
    for (k = 0; k < PAIRS; k = k + 1) begin
      ord_up = {1'b0, ord_step_i} + k[EJ_M_W-1:0];
      ord_down = {1'b0, ord_step_i} + ord_last - k[EJ_M_W-1:0];
      ord_up_mod = (ord_up >= ord_last) ? ord_up - ord_last : ord_up;
      ord_down_mod = (ord_down >= ord_last) ? ord_down - ord_last : ord_down;
      if (k[EJ_M_W-2:0] < ord_half) begin
        ord_valid_d[k] = 1'b1;
        if (k == 0) begin
          ord_p_d[k*EJ_IDX_W+:EJ_IDX_W] = ord_step_i;
          ord_q_d[k*EJ_IDX_W+:EJ_IDX_W] = ord_last[EJ_IDX_W-1:0];
        end else if (ord_up_mod < ord_down_mod) begin
          ord_p_d[k*EJ_IDX_W+:EJ_IDX_W] = ord_up_mod[EJ_IDX_W-1:0];
          ord_q_d[k*EJ_IDX_W+:EJ_IDX_W] = ord_down_mod[EJ_IDX_W-1:0];
        end else begin
          ord_p_d[k*EJ_IDX_W+:EJ_IDX_W] = ord_down_mod[EJ_IDX_W-1:0];
          ord_q_d[k*EJ_IDX_W+:EJ_IDX_W] = ord_up_mod[EJ_IDX_W-1:0];
        end
      end
    end
  end

  // inverse table: pair and side of every column
  reg [M_MAX*PAIR_W-1:0] ord_col_pair_d;
  reg [M_MAX-1:0] ord_col_side_d;
  integer c;
  integer j;

  always @(*) begin
    ord_col_pair_d = {(M_MAX * PAIR_W) {1'b0}};
    ord_col_side_d = {M_MAX{1'b0}};
    for (c = 0; c < M_MAX; c = c + 1) begin
      for (j = 0; j < PAIRS; j = j + 1) begin
        if (ord_valid_o[j] && ord_p_o[j*EJ_IDX_W+:EJ_IDX_W] == c[EJ_IDX_W-1:0]) begin
          ord_col_pair_d[c*PAIR_W+:PAIR_W] = ord_col_pair_d[c*PAIR_W+:PAIR_W] | j[PAIR_W-1:0];
        end
        if (ord_valid_o[j] && ord_q_o[j*EJ_IDX_W+:EJ_IDX_W] == c[EJ_IDX_W-1:0]) begin
          ord_col_pair_d[c*PAIR_W+:PAIR_W] = ord_col_pair_d[c*PAIR_W+:PAIR_W] | j[PAIR_W-1:0];
          ord_col_side_d[c] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_p_o <= {(PAIRS * EJ_IDX_W) {1'b1}};
      ord_q_o <= {(PAIRS * EJ_IDX_W) {1'b1}};
      ord_valid_o <= {PAIRS{1'b0}};
      ord_phantom_o <= 1'b0;
      ord_col_pair_o <= {(M_MAX * PAIR_W) {1'b0}};
      ord_col_side_o <= {M_MAX{1'b0}};
    end else begin
      ord_p_o <= ord_p_d;
      ord_q_o <= ord_q_d;
      ord_valid_o <= ord_valid_d;
      ord_phantom_o <= ord_m_i[0];
      ord_col_pair_o <= ord_col_pair_d;
      ord_col_side_o <= ord_col_side_d;
    end
  end

endmodule
