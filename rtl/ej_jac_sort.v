module ej_jac_sort (
    clk,
    rst_n,
    srt_clear_i,
    srt_valid_i,
    srt_value_i,
    srt_index_i,
    srt_value_o,
    srt_index_o
);

  `include "ej_defs.vh"

  parameter M_MAX = EJ_M_MAX;

  input wire clk;
  input wire rst_n;
  input wire srt_clear_i;
  input wire srt_valid_i;
  input wire [EJ_A_W-1:0] srt_value_i;
  input wire [EJ_IDX_W-1:0] srt_index_i;
  output reg [M_MAX*EJ_A_W-1:0] srt_value_o;
  output reg [M_MAX*EJ_IDX_W-1:0] srt_index_o;

  reg [M_MAX-1:0] srt_used_q;

  // a new value goes in front of every strictly smaller entry, so equal
  // values keep the order in which they arrive
  reg [M_MAX-1:0] srt_before;
  wire [M_MAX-1:0] srt_shift;
  integer e;

  assign srt_shift = {srt_before[M_MAX-2:0], 1'b0};

  // entry e keeps its value, takes the new one, or takes entry e - 1
  reg  [  M_MAX*EJ_A_W-1:0] srt_value_d;
  reg  [M_MAX*EJ_IDX_W-1:0] srt_index_d;
  wire [  M_MAX*EJ_A_W-1:0] srt_value_down;
  wire [M_MAX*EJ_IDX_W-1:0] srt_index_down;

  assign srt_value_down = {srt_value_o[(M_MAX-1)*EJ_A_W-1:0], {EJ_A_W{1'b0}}};
  assign srt_index_down = {srt_index_o[(M_MAX-1)*EJ_IDX_W-1:0], {EJ_IDX_W{1'b0}}};

  always @(*) begin
    for (e = 0; e < M_MAX; e = e + 1) begin
      srt_before[e] = !srt_used_q[e] ||
          ($signed(srt_value_i) > $signed(srt_value_o[e*EJ_A_W+:EJ_A_W]));
    end
    srt_value_d = srt_value_o;
    srt_index_d = srt_index_o;
    for (e = 0; e < M_MAX; e = e + 1) begin
      if (srt_before[e] && !srt_shift[e]) begin
        srt_value_d[e*EJ_A_W+:EJ_A_W] = srt_value_i;
        srt_index_d[e*EJ_IDX_W+:EJ_IDX_W] = srt_index_i;
      end else if (srt_before[e]) begin
        srt_value_d[e*EJ_A_W+:EJ_A_W] = srt_value_down[e*EJ_A_W+:EJ_A_W];
        srt_index_d[e*EJ_IDX_W+:EJ_IDX_W] = srt_index_down[e*EJ_IDX_W+:EJ_IDX_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srt_used_q  <= {M_MAX{1'b0}};
      srt_value_o <= {(M_MAX * EJ_A_W) {1'b0}};
      srt_index_o <= {(M_MAX * EJ_IDX_W) {1'b0}};
    end else if (srt_clear_i) begin
      srt_used_q  <= {M_MAX{1'b0}};
      srt_value_o <= {(M_MAX * EJ_A_W) {1'b0}};
      srt_index_o <= {(M_MAX * EJ_IDX_W) {1'b0}};
    end else if (srt_valid_i) begin
      srt_used_q  <= {srt_used_q[M_MAX-2:0], 1'b1};
      srt_value_o <= srt_value_d;
      srt_index_o <= srt_index_d;
    end
  end

endmodule
