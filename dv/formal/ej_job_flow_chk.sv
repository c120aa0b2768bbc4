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
    input logic jobq_busy,
    input logic unit_rst_n,
    input logic reg_enable,
    input logic reg_abort,
    input logic [9:0] reg_urg_prod,
    input logic [9:0] reg_nrm_prod,
    input logic [9:0] jobq_urg_cons,
    input logic [9:0] jobq_nrm_cons,
    input logic jobq_abort,
    input logic jobq_abort_done,
    input logic jobq_stopped,
    input logic dma_desc_rsp_valid,
    input logic jobq_snap_req_valid,
    input logic dma_snap_req_ready,
    input logic dma_snap_done_valid,
    input logic [10:0] reg_res_size,
    input logic [9:0] reg_res_cons,
    input logic [9:0] res_prod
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

  // bounded response
  localparam ABORT_OFFER_MAX = 10;

  logic fetch_allowed;
  logic fetch_wanted;
  logic [10:0] prod_inc;
  logic res_space;
  logic desc_open_q;
  logic snap_open_q;
  logic live_q;
  int unsigned abort_offer_q;

  assign fetch_allowed = reg_enable && !reg_abort && !jobq_abort && !jobq_stopped;
  assign fetch_wanted = fetch_allowed && accepted_q == handed_q && !jobq_desc_req_valid &&
      (reg_urg_prod != jobq_urg_cons || reg_nrm_prod != jobq_nrm_cons);
  assign prod_inc = {1'b0, res_prod} + 11'd1;
  assign res_space = reg_res_size != 0 &&
      ((prod_inc == reg_res_size) ? 10'd0 : prod_inc[9:0]) != reg_res_cons;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      desc_open_q <= 1'b0;
      snap_open_q <= 1'b0;
      live_q <= 1'b0;
      abort_offer_q <= 0;
    end else begin
      if (desc_accept) desc_open_q <= 1'b1;
      else if (dma_desc_rsp_valid) desc_open_q <= 1'b0;
      if (jobq_snap_req_valid && dma_snap_req_ready) snap_open_q <= 1'b1;
      else if (dma_snap_done_valid) snap_open_q <= 1'b0;
      live_q <= 1'b1;
      if (jobq_abort && accepted_q != handed_q && !desc_open_q && !snap_open_q && !jobq_ctx_valid) begin
        abort_offer_q <= abort_offer_q + 1;
      end else begin
        abort_offer_q <= 0;
      end
    end
  end

  job_fetch_prompt :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      fetch_wanted |=> jobq_desc_req_valid || !fetch_allowed);
  job_record_prompt :
  assert property (@(posedge clk) disable iff (!unit_rst_n) ctx_in |=> res_rec_valid);
  job_res_ready :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      live_q && taken_q == answered_q && res_space |-> res_ctx_ready);
  job_abort_idle :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      jobq_abort && accepted_q == reported_q |-> jobq_abort_done);
  job_abort_offer :
  assert property (@(posedge clk) disable iff (!unit_rst_n) abort_offer_q <= ABORT_OFFER_MAX);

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
    .jobq_busy          (jobq_busy),
    .unit_rst_n         (rst_n_sync),
    .reg_enable         (reg_enable),
    .reg_abort          (reg_abort),
    .reg_urg_prod       (reg_urg_prod),
    .reg_nrm_prod       (reg_nrm_prod),
    .jobq_urg_cons      (jobq_urg_cons),
    .jobq_nrm_cons      (jobq_nrm_cons),
    .jobq_abort         (jobq_abort),
    .jobq_abort_done    (jobq_abort_done),
    .jobq_stopped       (jobq_stopped),
    .dma_desc_rsp_valid (dma_desc_rsp_valid),
    .jobq_snap_req_valid(jobq_snap_req_valid),
    .dma_snap_req_ready (dma_snap_req_ready),
    .dma_snap_done_valid(dma_snap_done_valid),
    .reg_res_size       (reg_res_size),
    .reg_res_cons       (reg_res_cons),
    .res_prod           (res_prod)
);
