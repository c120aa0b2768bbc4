module ej_ram_1r1w #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 24,
    parameter ADDR_W = 5
) (
    input  wire              clk,
    input  wire              rd_en_i,
    input  wire [ADDR_W-1:0] rd_addr_i,
    output reg  [ WIDTH-1:0] rd_data_o,
    input  wire              wr_en_i,
    input  wire [ADDR_W-1:0] wr_addr_i,
    input  wire [ WIDTH-1:0] wr_data_i
);

  // flip-flop array; a read of the address being written returns the old word
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en_i) begin
      mem[wr_addr_i] <= wr_data_i;
    end
  end

  always @(posedge clk) begin
    if (rd_en_i) begin
      rd_data_o <= mem[rd_addr_i];
    end
  end

endmodule
