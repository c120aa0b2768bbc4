module ej_job_flow_chk #(
    parameter int FLIGHT_MAX = 4
) (
    input logic clk,
    input logic rst_n,
    input logic jobq_desc_req_valid,
    input logic dma_desc_req_ready,
    input logic jobq_ctx_valid,
    input logic prep_ctx_ready,
    input logic [31:0] jobq_ctx_tag,
    input logic spec_ctx_valid,
    input logic res_ctx_ready,
    input logic [31:0] spec_ctx_tag,
    input logic res_rec_valid,
    input logic dma_rec_ready,
    input logic [31:0] res_rec_tag,
    input logic dma_rec_done_valid,
    input logic res_rec_done,
    input logic jobq_busy
);

  logic desc_accept;
  logic ctx_out;
  logic ctx_in;
  logic rec_take;

  assign desc_accept = jobq_desc_req_valid && dma_desc_req_ready;
  assign ctx_out = jobq_ctx_valid && prep_ctx_ready;
  assign ctx_in = spec_ctx_valid && res_ctx_ready;
  assign rec_take = res_rec_valid && dma_rec_ready;

  // jobs counted along the path
  int unsigned accepted_q;
  int unsigned handed_q;
  int unsigned taken_q;
  int unsigned written_q;
  int unsigned answered_q;
  int unsigned reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 0;
      handed_q <= 0;
      taken_q <= 0;
      written_q <= 0;
      answered_q <= 0;
      reported_q <= 0;
    end else begin
      accepted_q <= accepted_q + 32'(desc_accept);
      handed_q <= handed_q + 32'(ctx_out);
      taken_q <= taken_q + 32'(ctx_in);
      written_q <= written_q + 32'(rec_take);
      answered_q <= answered_q + 32'(dma_rec_done_valid);
      reported_q <= reported_q + 32'(res_rec_done);
    end
  end

  // tags in flight, oldest first
  logic [31:0] tags_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_q.delete();
    end else begin
      if (rec_take && tags_q.size() != 0) tags_q.pop_front();
      if (ctx_out) tags_q.push_back(jobq_ctx_tag);
    end
  end

  // jobq holds one job, ej_res one record
  job_fetch_one :
  assert property (@(posedge clk) disable iff (!rst_n) desc_accept |-> accepted_q == handed_q);
  job_handed_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_out |-> accepted_q == handed_q + 1);
  job_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_in |-> taken_q < handed_q && taken_q == written_q && written_q == answered_q);
  job_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take |-> written_q + 1 == taken_q);
  job_reported_once :
  assert property (@(posedge clk) disable iff (!rst_n) res_rec_done == $past(
      dma_rec_done_valid
  ) && reported_q <= answered_q && answered_q <= written_q);

  // jobs in flight
  job_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      reported_q <= accepted_q && accepted_q - reported_q <= FLIGHT_MAX);
  job_busy :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_busy == (accepted_q != reported_q));

  // acceptance order
  job_chain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_in |-> tags_q.size() != 0 && spec_ctx_tag == tags_q[0]);
  job_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> tags_q.size() != 0 && res_rec_tag == tags_q[0]);

  job_full_flight :
  cover property (@(posedge clk) disable iff (!rst_n) accepted_q - reported_q == FLIGHT_MAX);

endmodule

bind ej_top ej_job_flow_chk u_job_flow_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .jobq_desc_req_valid(jobq_desc_req_valid),
    .dma_desc_req_ready (dma_desc_req_ready),
    .jobq_ctx_valid     (jobq_ctx_valid),
    .prep_ctx_ready     (prep_ctx_ready),
    .jobq_ctx_tag       (jobq_ctx[31:0]),
    .spec_ctx_valid     (spec_ctx_valid),
    .res_ctx_ready      (res_ctx_ready),
    .spec_ctx_tag       (spec_ctx[31:0]),
    .res_rec_valid      (res_rec_valid),
    .dma_rec_ready      (dma_rec_ready),
    .res_rec_tag        (res_rec_data[31:0]),
    .dma_rec_done_valid (dma_rec_done_valid),
    .res_rec_done       (res_rec_done),
    .jobq_busy          (jobq_busy)
);
