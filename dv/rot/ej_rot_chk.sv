module ej_rot_chk (
    clk,
    rst_n,
    rot_valid_i,
    rot_tag_i,
    rot_sat_clear_i,
    rot_valid_o,
    rot_tag_o,
    rot_sat_count_o
);

  `include "ej_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rot_valid_i;
  input logic [EJ_ROT_TAG_W-1:0] rot_tag_i;
  input logic rot_sat_clear_i;
  input logic rot_valid_o;
  input logic [EJ_ROT_TAG_W-1:0] rot_tag_o;
  input logic [EJ_SAT_W-1:0] rot_sat_count_o;

  int unsigned errors = 0;

  logic [EJ_ROT_LAT-1:0] shadow_valid;
  logic [EJ_ROT_TAG_W-1:0] shadow_tag[EJ_ROT_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      shadow_valid <= {shadow_valid[EJ_ROT_LAT-2:0], rot_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    shadow_tag[0] <= rot_tag_i;
    for (int stage = 1; stage < EJ_ROT_LAT; stage++) begin
      shadow_tag[stage] <= shadow_tag[stage-1];
    end
  end

  result_for_each_request :
  assert property (@(posedge clk) disable iff (!rst_n) rot_valid_o == shadow_valid[EJ_ROT_LAT-1])
  else begin
    errors++;
    $error("lane result valid without request %0d cycles earlier, or request lost", EJ_ROT_LAT);
  end

  tag_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_valid_o |-> rot_tag_o == shadow_tag[EJ_ROT_LAT-1])
  else begin
    errors++;
    $error("lane tag %0h, expected %0h", rot_tag_o, shadow_tag[EJ_ROT_LAT-1]);
  end

  count_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) rot_sat_clear_i |=> rot_sat_count_o == 0)
  else begin
    errors++;
    $error("saturation count %0d after clear", rot_sat_count_o);
  end

  count_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rot_sat_clear_i |=> rot_sat_count_o >= $past(
      rot_sat_count_o
  ))
  else begin
    errors++;
    $error("saturation count fell without clear");
  end

  count_sticks :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rot_sat_clear_i && rot_sat_count_o == {EJ_SAT_W{1'b1}} |=> rot_sat_count_o == {EJ_SAT_W{1'b1}})
  else begin
    errors++;
    $error("saturation count wrapped");
  end

endmodule

bind ej_rot ej_rot_chk u_rot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rot_valid_i(rot_valid_i),
    .rot_tag_i(rot_tag_i),
    .rot_sat_clear_i(rot_sat_clear_i),
    .rot_valid_o(rot_valid_o),
    .rot_tag_o(rot_tag_o),
    .rot_sat_count_o(rot_sat_count_o)
);
