module ej_ram_chk #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 24,
    parameter ADDR_W = 5
) (
    input logic              clk,
    input logic              rd_en_i,
    input logic [ADDR_W-1:0] rd_addr_i,
    input logic              wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic [ WIDTH-1:0] wr_mask_i
);

  // the macro returns unknown data for a read of the word being written
  read_meets_write :
  assert property (@(posedge clk) !(rd_en_i && wr_en_i && |wr_mask_i && rd_addr_i == wr_addr_i))
  else $error("ej_ram_1r1w %m: read and write of word %0d in one cycle", rd_addr_i);

  read_in_range :
  assert property (@(posedge clk) !rd_en_i || rd_addr_i < DEPTH)
  else $error("ej_ram_1r1w %m: read of word %0d past depth %0d", rd_addr_i, DEPTH);

  write_in_range :
  assert property (@(posedge clk) !wr_en_i || wr_addr_i < DEPTH)
  else $error("ej_ram_1r1w %m: write of word %0d past depth %0d", wr_addr_i, DEPTH);

endmodule

bind ej_ram_1r1w ej_ram_chk #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_ram_chk (
    .clk      (clk),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_addr_i),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_addr_i),
    .wr_mask_i(wr_mask_i)
);
