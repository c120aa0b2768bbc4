module ej_res_chk (
    input logic clk,
    input logic rst_n,

    input logic spec_ctx_valid_i,
    input logic res_ctx_ready_o,
    input logic [10:0] reg_res_size_i,
    input logic [9:0] reg_res_cons_i,
    input logic reg_ring_clear_i,
    input logic [9:0] res_prod_o,
    input logic res_rec_valid_o,
    input logic dma_rec_ready_i,
    input logic [39:0] res_rec_addr_o,
    input logic [511:0] res_rec_data_o,
    input logic dma_rec_done_valid_i,
    input logic dma_rec_done_err_i,
    input logic res_rec_done_o,
    input logic res_wr_err_o,
    input logic [9:0] res_wr_err_index_o,
    input logic [2:0] ctx_code
);

  default clocking cb @(posedge clk);
  endclocking

  // the flops start random and take their reset at the first edge
  logic powered_q = 1'b0;
  always @(posedge clk) powered_q <= 1'b1;

  logic [10:0] prod_after;
  assign prod_after = (11'(res_prod_o) + 11'd1 == reg_res_size_i) ? 11'd0 : 11'(res_prod_o) + 11'd1;

  a_quiet_in_reset :
  assert property (powered_q && !rst_n |-> !(res_ctx_ready_o || res_rec_valid_o || res_rec_done_o || res_wr_err_o))
  else $error("ej_res_chk: valid or ready high in reset");

  // one slot always stays empty
  a_take_needs_space :
  assert property (disable iff (!rst_n) res_ctx_ready_o |->
      reg_res_size_i != 0 && prod_after != 11'(reg_res_cons_i))
  else $error("ej_res_chk: context taken with the result ring full");

  a_take_one_at_a_time :
  assert property (disable iff (!rst_n) res_ctx_ready_o |-> !res_rec_valid_o)
  else $error("ej_res_chk: context taken while a record waits for dma");

  a_rec_hold :
  assert property (disable iff (!rst_n) res_rec_valid_o && !dma_rec_ready_i |=>
      res_rec_valid_o && $stable(
      {res_rec_addr_o, res_rec_data_o}
  ))
  else $error("ej_res_chk: record request changed before its handshake");

  a_prod_moves_on_okay :
  assert property (disable iff (!rst_n) !$stable(
      res_prod_o
  ) |-> $past(
      reg_ring_clear_i
  ) || $past(
      dma_rec_done_valid_i && !dma_rec_done_err_i
  ))
  else $error("ej_res_chk: producer index moved without an okay write");

  a_prod_steps :
  assert property (disable iff (!rst_n) dma_rec_done_valid_i && !dma_rec_done_err_i &&
      !reg_ring_clear_i |=> 11'(res_prod_o) == $past(
      prod_after
  ))
  else $error("ej_res_chk: producer index did not step after an okay write");

  a_done_once :
  assert property (disable iff (!rst_n) res_rec_done_o == $past(dma_rec_done_valid_i))
  else $error("ej_res_chk: record done does not follow the write response");

  a_err_with_index :
  assert property (disable iff (!rst_n) dma_rec_done_valid_i && dma_rec_done_err_i |=>
      res_wr_err_o && res_wr_err_index_o == $past(
      res_prod_o
  ))
  else $error("ej_res_chk: write error not reported with its slot");

  // any code but OK (0) leaves the tag word and the code, bits 34:32, and nothing else
  localparam logic [511:0] BareFields = {477'd0, 3'b111, 32'hffff_ffff};

  a_error_record_bare :
  assert property (disable iff (!rst_n) spec_ctx_valid_i && res_ctx_ready_o && ctx_code != 3'd0 |=>
      (res_rec_data_o & ~BareFields) == '0 && res_rec_data_o[34:32] == $past(
      ctx_code
  ))
  else $error("ej_res_chk: record of code %0d holds more than its tag and code", $past(ctx_code));

  a_err_only_on_error :
  assert property (disable iff (!rst_n) res_wr_err_o |-> $past(
      dma_rec_done_valid_i && dma_rec_done_err_i
  ))
  else $error("ej_res_chk: write error reported without one");

endmodule

bind ej_res ej_res_chk u_res_chk (
    .clk(clk),
    .rst_n(rst_n),
    .spec_ctx_valid_i(spec_ctx_valid_i),
    .res_ctx_ready_o(res_ctx_ready_o),
    .reg_res_size_i(reg_res_size_i),
    .reg_res_cons_i(reg_res_cons_i),
    .reg_ring_clear_i(reg_ring_clear_i),
    .res_prod_o(res_prod_o),
    .res_rec_valid_o(res_rec_valid_o),
    .dma_rec_ready_i(dma_rec_ready_i),
    .res_rec_addr_o(res_rec_addr_o),
    .res_rec_data_o(res_rec_data_o),
    .dma_rec_done_valid_i(dma_rec_done_valid_i),
    .dma_rec_done_err_i(dma_rec_done_err_i),
    .res_rec_done_o(res_rec_done_o),
    .res_wr_err_o(res_wr_err_o),
    .res_wr_err_index_o(res_wr_err_index_o),
    .ctx_code(ctx_code)
);
