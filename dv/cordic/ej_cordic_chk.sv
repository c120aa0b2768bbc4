module ej_cordic_chk (
    clk,
    rst_n,
    cor_valid_i,
    cor_tag_i,
    cor_valid_o,
    cor_tag_o
);

  `include "ej_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic cor_valid_i;
  input logic [EJ_COR_TAG_W-1:0] cor_tag_i;
  input logic cor_valid_o;
  input logic [EJ_COR_TAG_W-1:0] cor_tag_o;

  int unsigned errors = 0;

  // requests in flight, oldest at the top
  logic [EJ_COR_LAT-1:0] shadow_valid;
  logic [EJ_COR_TAG_W-1:0] shadow_tag[EJ_COR_LAT];
  longint unsigned issued;
  longint unsigned returned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      issued <= 0;
      returned <= 0;
    end else begin
      shadow_valid <= {shadow_valid[EJ_COR_LAT-2:0], cor_valid_i};
      issued <= issued + longint'(cor_valid_i);
      returned <= returned + longint'(cor_valid_o);
    end
  end

  always_ff @(posedge clk) begin
    shadow_tag[0] <= cor_tag_i;
    for (int stage = 1; stage < EJ_COR_LAT; stage++) begin
      shadow_tag[stage] <= shadow_tag[stage-1];
    end
  end

  result_for_each_request :
  assert property (@(posedge clk) disable iff (!rst_n) cor_valid_o == shadow_valid[EJ_COR_LAT-1])
  else begin
    errors++;
    $error("cordic result valid without request %0d cycles earlier, or request lost", EJ_COR_LAT);
  end

  tag_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cor_valid_o |-> cor_tag_o == shadow_tag[EJ_COR_LAT-1])
  else begin
    errors++;
    $error("cordic tag %0h, expected %0h", cor_tag_o, shadow_tag[EJ_COR_LAT-1]);
  end

  request_returns_once :
  assert property (@(posedge clk) disable iff (!rst_n) cor_valid_i |-> ##EJ_COR_LAT cor_valid_o)
  else begin
    errors++;
    $error("cordic request without result after %0d cycles", EJ_COR_LAT);
  end

  no_extra_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      returned <= issued && issued - returned <= EJ_COR_LAT)
  else begin
    errors++;
    $error("cordic returned %0d results for %0d requests", returned, issued);
  end

  back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      cor_valid_i && shadow_valid[0] && shadow_valid[1]);

endmodule

bind ej_cordic ej_cordic_chk u_cordic_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cor_valid_i(cor_valid_i),
    .cor_tag_i(cor_tag_i),
    .cor_valid_o(cor_valid_o),
    .cor_tag_o(cor_tag_o)
);
