module ej_cordic_prop (
    input logic clk,
    input logic rst_n,
    input logic cor_valid_i,
    input logic [1:0] cor_op_i,
    input logic [7:0] cor_tag_i,
    input logic cor_gain_i,
    input logic [23:0] cor_x_i,
    input logic [23:0] cor_y_i,
    input logic [23:0] cor_z_i
);

  `include "ej_defs.vh"

  localparam SHADOW_TAG_W = EJ_COR_LAT * EJ_COR_TAG_W;

  logic cor_valid_o;
  logic [EJ_COR_TAG_W-1:0] cor_tag_o;
  logic [EJ_COR_W-1:0] cor_x_o;
  logic [EJ_COR_W-1:0] cor_y_o;
  logic [EJ_ANG_W-1:0] cor_z_o;
  logic [EJ_COR_SHIFT_W-1:0] cor_shift_o;

  ej_cordic u_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .cor_valid_i(cor_valid_i),
      .cor_op_i   (cor_op_i),
      .cor_tag_i  (cor_tag_i),
      .cor_gain_i (cor_gain_i),
      .cor_x_i    (cor_x_i),
      .cor_y_i    (cor_y_i),
      .cor_z_i    (cor_z_i),
      .cor_valid_o(cor_valid_o),
      .cor_tag_o  (cor_tag_o),
      .cor_x_o    (cor_x_o),
      .cor_y_o    (cor_y_o),
      .cor_z_o    (cor_z_o),
      .cor_shift_o(cor_shift_o)
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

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

  // one result per request, same tag
  always_comb begin
    if (rst_n) begin
      assert (cor_valid_o == shadow_valid_q[EJ_COR_LAT-1]);
      if (cor_valid_o) assert (cor_tag_o == shadow_tag_q[SHADOW_TAG_W-1-:EJ_COR_TAG_W]);
    end
  end

  // non-vacuity
  logic reset_seen_q;

  always_ff @(posedge clk) begin
    if (first_q) reset_seen_q <= 1'b0;
    else if (!rst_n && cor_valid_i) reset_seen_q <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (&shadow_valid_q && cor_valid_o);
      cover (reset_seen_q && cor_valid_o && cor_tag_o == 8'h5a);
    end
  end

endmodule
