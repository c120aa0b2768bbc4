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
    input logic [2:0] ctx_code,
    input logic ctx_two_d,
    input logic ctx_arm,
    input logic ctx_zero_signal,
    input logic ctx_hold_flag,
    input logic [3:0] ctx_sweeps,
    input logic [7:0] ctx_exp,
    input logic [23:0] ctx_noise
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

  // arm 0 of a 2-D job that ends OK without ZERO_SIGNAL is held for arm 1
  wire ctx_hold = ctx_two_d && !ctx_arm && ctx_code == 3'd0 && !ctx_zero_signal;
  wire hold_take = spec_ctx_valid_i && res_ctx_ready_o && ctx_hold;
  wire rec_ctx_take = spec_ctx_valid_i && res_ctx_ready_o && !ctx_hold;
  wire pairs_take = rec_ctx_take && ctx_two_d && ctx_arm && ctx_code == 3'd0;

  logic held_q;
  logic live_q;
  logic [3:0] held_sweeps_q;
  logic [7:0] held_exp_q;
  logic [23:0] held_noise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (hold_take) held_q <= 1'b1;
      else if (rec_ctx_take) held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_take) begin
      held_sweeps_q <= ctx_sweeps;
      held_exp_q <= ctx_exp;
      held_noise_q <= ctx_noise;
    end
  end

  // one slot always stays empty
  a_take_needs_space :
  assert property (disable iff (!rst_n) res_ctx_ready_o && !ctx_hold |->
      reg_res_size_i != 0 && prod_after != 11'(reg_res_cons_i))
  else $error("ej_res_chk: context taken with the result ring full");

  a_take_one_at_a_time :
  assert property (disable iff (!rst_n) res_ctx_ready_o && !ctx_hold |-> !res_rec_valid_o)
  else $error("ej_res_chk: context taken while a record waits for dma");

  // the hold flag of ej_spec matches the fields of the context it qualifies
  a_hold_flag :
  assert property (disable iff (!rst_n) spec_ctx_valid_i |-> ctx_hold_flag == ctx_hold)
  else $error("ej_res_chk: hold flag %0b for a context whose fields give %0b", ctx_hold_flag, ctx_hold);

  a_hold_only_when_empty :
  assert property (disable iff (!rst_n) res_ctx_ready_o && ctx_hold |-> !held_q)
  else $error("ej_res_chk: arm 0 taken while another is held");

  a_hold_taken_when_empty :
  assert property (disable iff (!rst_n) live_q && ctx_hold && !held_q |-> res_ctx_ready_o)
  else $error("ej_res_chk: arm 0 refused with none held");

  // the held arm 0 goes into exactly the next record, which belongs to its arm 1
  a_pairs_after_arm0 :
  assert property (disable iff (!rst_n) pairs_take |-> held_q)
  else $error("ej_res_chk: 2-D record of arm 1 with no arm 0 held");

  a_arm0_consumed_by_pairs :
  assert property (disable iff (!rst_n) rec_ctx_take && held_q && ctx_code == 3'd0 |-> pairs_take)
  else $error("ej_res_chk: held arm 0 consumed by a record of another job");

  a_pairs_x_arm :
  assert property (disable iff (!rst_n) pairs_take |=> res_rec_data_o[48+:4] == $past(
      held_sweeps_q
  ) && res_rec_data_o[56+:8] == $past(
      held_exp_q
  ) && res_rec_data_o[96+:32] == 32'(signed'($past(
      held_noise_q
  ))))
  else $error("ej_res_chk: 2-D record does not carry the held x arm");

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
    .ctx_code(ctx_code),
    .ctx_two_d(spec_ctx_i[EJ_X_ALT_M_LSB+:EJ_M_W] != 0),
    .ctx_arm(spec_ctx_i[EJ_X_ARM_LSB]),
    .ctx_zero_signal(spec_ctx_i[EJ_X_FLAG_LSB+EJ_FLAG_ZERO_SIGNAL]),
    .ctx_hold_flag(spec_ctx_hold_i),
    .ctx_sweeps(spec_ctx_i[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W]),
    .ctx_exp(spec_ctx_i[EJ_X_EXP_LSB+:EJ_EXP_W]),
    .ctx_noise(spec_ctx_i[EJ_X_NOISE_LSB+:EJ_NOISE_W])
);
