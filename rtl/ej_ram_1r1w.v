module ej_ram_1r1w #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 24,
    parameter ADDR_W = 5
) (
    input  wire              clk,
    input  wire              rd_en_i,
    input  wire [ADDR_W-1:0] rd_addr_i,
    output wire [ WIDTH-1:0] rd_data_o,
    input  wire              wr_en_i,
    input  wire [ADDR_W-1:0] wr_addr_i,
    input  wire [ WIDTH-1:0] wr_mask_i,
    input  wire [ WIDTH-1:0] wr_data_i
);

  // macro shapes of the register-file library
  localparam RF_SMALL_DEPTH = 32;
  localparam RF_SMALL_WIDTH = 46;
  localparam RF_SMALL_ADDR_W = 5;
  localparam RF_WIDE_DEPTH = 64;
  localparam RF_WIDE_WIDTH = 64;
  localparam RF_WIDE_ADDR_W = 6;
  localparam RF_DEEP_DEPTH = 128;
  localparam RF_DEEP_WIDTH = 64;
  localparam RF_DEEP_ADDR_W = 7;

`ifdef EJ_RAM_MACRO
  localparam USE_SMALL = (DEPTH > RF_SMALL_DEPTH / 2) && (DEPTH <= RF_SMALL_DEPTH) &&
      (WIDTH > RF_SMALL_WIDTH / 2) && (WIDTH <= RF_SMALL_WIDTH);
  localparam USE_WIDE = !USE_SMALL && (DEPTH <= RF_WIDE_DEPTH) && (WIDTH % RF_WIDE_WIDTH == 0);
  localparam USE_DEEP = !USE_SMALL && !USE_WIDE && (DEPTH <= RF_DEEP_DEPTH) &&
      (WIDTH % RF_DEEP_WIDTH == 0);
`else
  localparam USE_SMALL = 0;
  localparam USE_WIDE = 0;
  localparam USE_DEEP = 0;
`endif

  localparam TILES = WIDTH / RF_WIDE_WIDTH;
  localparam DEEP_TILES = WIDTH / RF_DEEP_WIDTH;

  genvar t;
  generate
    if (USE_SMALL) begin : g_small
      localparam PAD_W = RF_SMALL_WIDTH - WIDTH;
      wire [ RF_SMALL_WIDTH-1:0] rf_rd_data;
      wire [RF_SMALL_ADDR_W-1:0] rf_rd_addr;
      wire [RF_SMALL_ADDR_W-1:0] rf_wr_addr;

      assign rf_rd_addr = {{(RF_SMALL_ADDR_W - ADDR_W) {1'b0}}, rd_addr_i};
      assign rf_wr_addr = {{(RF_SMALL_ADDR_W - ADDR_W) {1'b0}}, wr_addr_i};

      fakeregfile_32x46 u_rf (
          .rclk     (clk),
          .ren_in   (rd_en_i),
          .raddr_in (rf_rd_addr),
          .rdata_out(rf_rd_data),
          .wclk     (clk),
          .wen_in   (wr_en_i),
          .waddr_in (rf_wr_addr),
          .wmask_in ({{PAD_W{1'b0}}, wr_mask_i}),
          .wdata_in ({{PAD_W{1'b0}}, wr_data_i})
      );

      assign rd_data_o = rf_rd_data[WIDTH-1:0];
    end else if (USE_WIDE) begin : g_wide
      wire [RF_WIDE_ADDR_W-1:0] rf_rd_addr;
      wire [RF_WIDE_ADDR_W-1:0] rf_wr_addr;

      assign rf_rd_addr = {{(RF_WIDE_ADDR_W - ADDR_W) {1'b0}}, rd_addr_i};
      assign rf_wr_addr = {{(RF_WIDE_ADDR_W - ADDR_W) {1'b0}}, wr_addr_i};

      // word split into 64-bit slices side by side
      for (t = 0; t < TILES; t = t + 1) begin : g_tile
        fakeregfile_64x64 u_rf (
            .rclk     (clk),
            .ren_in   (rd_en_i),
            .raddr_in (rf_rd_addr),
            .rdata_out(rd_data_o[t*RF_WIDE_WIDTH+:RF_WIDE_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en_i),
            .waddr_in (rf_wr_addr),
            .wmask_in (wr_mask_i[t*RF_WIDE_WIDTH+:RF_WIDE_WIDTH]),
            .wdata_in (wr_data_i[t*RF_WIDE_WIDTH+:RF_WIDE_WIDTH])
        );
      end
    end else if (USE_DEEP) begin : g_deep
      wire [RF_DEEP_ADDR_W-1:0] rf_rd_addr;
      wire [RF_DEEP_ADDR_W-1:0] rf_wr_addr;

      assign rf_rd_addr = {{(RF_DEEP_ADDR_W - ADDR_W) {1'b0}}, rd_addr_i};
      assign rf_wr_addr = {{(RF_DEEP_ADDR_W - ADDR_W) {1'b0}}, wr_addr_i};

      for (t = 0; t < DEEP_TILES; t = t + 1) begin : g_tile
        fakeregfile_128x64 u_rf (
            .rclk     (clk),
            .ren_in   (rd_en_i),
            .raddr_in (rf_rd_addr),
            .rdata_out(rd_data_o[t*RF_DEEP_WIDTH+:RF_DEEP_WIDTH]),
            .wclk     (clk),
            .wen_in   (wr_en_i),
            .waddr_in (rf_wr_addr),
            .wmask_in (wr_mask_i[t*RF_DEEP_WIDTH+:RF_DEEP_WIDTH]),
            .wdata_in (wr_data_i[t*RF_DEEP_WIDTH+:RF_DEEP_WIDTH])
        );
      end
    end else begin : g_flop
      // flip-flop array for shapes no macro fits
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;
      integer i;

      always @(posedge clk) begin
        if (wr_en_i) begin
          for (i = 0; i < WIDTH; i = i + 1) begin
            if (wr_mask_i[i]) begin
              mem[wr_addr_i][i] <= wr_data_i[i];
            end
          end
        end
      end

      always @(posedge clk) begin
        if (rd_en_i) begin
          rd_data_q <= mem[rd_addr_i];
        end
      end

      assign rd_data_o = rd_data_q;
    end
  endgenerate

endmodule
