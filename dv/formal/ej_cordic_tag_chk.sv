module ej_cordic_tag_chk (
    input logic clk,
    input logic rst_n,
    input logic cor_valid_i,
    input logic [7:0] cor_tag_i,
    input logic cor_valid_o,
    input logic [7:0] cor_tag_o
);

  `include "ej_defs.vh"

  localparam SHADOW_TAG_W = EJ_COR_LAT * EJ_COR_TAG_W;

  // requests in flight
  logic [  EJ_COR_LAT-1:0] shadow_valid_q;
  logic [SHADOW_TAG_W-1:0] shadow_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[EJ_COR_LAT-2:0], cor_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    shadow_tag_q <= {shadow_tag_q[SHADOW_TAG_W-EJ_COR_TAG_W-1:0], cor_tag_i};
  end

  cor_result_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) cor_valid_o == shadow_valid_q[EJ_COR_LAT-1]);

  cor_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cor_valid_o |-> cor_tag_o == shadow_tag_q[SHADOW_TAG_W-1-:EJ_COR_TAG_W]);

  cor_request_returns :
  assert property (@(posedge clk) disable iff (!rst_n) cor_valid_i |-> ##EJ_COR_LAT cor_valid_o);

  cor_full_pipeline :
  cover property (@(posedge clk) disable iff (!rst_n) &shadow_valid_q && cor_valid_o);

endmodule

bind ej_cordic ej_cordic_tag_chk u_cordic_tag_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cor_valid_i(cor_valid_i),
    .cor_tag_i  (cor_tag_i),
    .cor_valid_o(cor_valid_o),
    .cor_tag_o  (cor_tag_o)
);
