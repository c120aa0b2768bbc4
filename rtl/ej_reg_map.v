module ej_reg_map (
    clk,
    rst_n,
    reg_write_map_i,
    reg_map_index_i,
    reg_map_value_i,
    map_chmap_o,
    map_pmax_o,
    map_hold_o
);

  `include "ej_defs.vh"

  localparam [EJ_CH_W-1:0] LAST_CHANNEL = {EJ_CH_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire reg_write_map_i;
  input wire [EJ_CH_W-1:0] reg_map_index_i;
  input wire [EJ_CH_W-1:0] reg_map_value_i;
  output wire [EJ_CH_MAX*EJ_CH_W-1:0] map_chmap_o;
  output wire [EJ_CH_MAX*EJ_CH_W-1:0] map_pmax_o;
  output wire map_hold_o;

  // channel map, reset to identity
  reg [EJ_CH_MAX*EJ_CH_W-1:0] map_q;
  reg [EJ_CH_MAX*EJ_CH_W-1:0] pmax_q;
  reg walk_q;
  reg walk_hold_q;
  reg [EJ_CH_W-1:0] walk_index_q;
  reg [EJ_CH_W-1:0] walk_max_q;

  wire [EJ_CH_W+2:0] map_write_base = {1'b0, reg_map_index_i, 2'b00} + {3'b000, reg_map_index_i};
  wire [EJ_CH_W+2:0] walk_base = {1'b0, walk_index_q, 2'b00} + {3'b000, walk_index_q};
  wire [EJ_CH_W-1:0] walk_entry = map_q[walk_base+:EJ_CH_W];
  wire [EJ_CH_W-1:0] walk_max = ((walk_index_q == 0) || (walk_entry > walk_max_q)) ? walk_entry :
      walk_max_q;

  // the walk starts at entry 0, which takes no earlier maximum
  always @(posedge clk) begin
    if (walk_q) begin
      walk_max_q <= walk_max;
    end
  end

  integer m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < EJ_CH_MAX; m = m + 1) begin
        map_q[m*EJ_CH_W+:EJ_CH_W]  <= m[EJ_CH_W-1:0];
        pmax_q[m*EJ_CH_W+:EJ_CH_W] <= m[EJ_CH_W-1:0];
      end
      walk_q <= 1'b0;
      walk_hold_q <= 1'b0;
      walk_index_q <= {EJ_CH_W{1'b0}};
    end else begin
      if (reg_write_map_i) begin
        map_q[map_write_base+:EJ_CH_W] <= reg_map_value_i;
      end

      // prefix maximum, one entry per cycle, restarted by every map write
      if (reg_write_map_i) begin
        walk_q <= 1'b1;
        walk_hold_q <= 1'b1;
        walk_index_q <= {EJ_CH_W{1'b0}};
      end else if (walk_q) begin
        pmax_q[walk_base+:EJ_CH_W] <= walk_max;
        walk_index_q <= walk_index_q + 1'b1;
        walk_q <= walk_index_q != LAST_CHANNEL;
      end

      // the engine is released for the last step of the walk. A fetch started
      // then reads the maximum only in its descriptor check, several cycles
      // after the last entry is written.
      if (walk_q && (walk_index_q == LAST_CHANNEL - 1'b1)) begin
        walk_hold_q <= 1'b0;
      end
    end
  end

  assign map_chmap_o = map_q;
  assign map_pmax_o  = pmax_q;
  assign map_hold_o  = walk_hold_q;

endmodule
