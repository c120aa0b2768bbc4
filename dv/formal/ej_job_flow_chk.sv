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
    input logic [4:0] jobq_ctx_alt_m,
    input logic spec_ctx_valid,
    input logic res_ctx_ready,
    input logic [31:0] spec_ctx_tag,
    input logic [2:0] spec_ctx_code,
    input logic [2:0] spec_ctx_flag,
    input logic spec_ctx_arm,
    input logic [4:0] spec_ctx_alt_m,
    input logic spec_ctx_weak_pair,
    input logic [3:0] spec_ctx_sweeps,
    input logic [7:0] spec_ctx_exp,
    input logic [23:0] spec_ctx_noise,
    input logic res_rec_valid,
    input logic dma_rec_ready,
    input logic [511:0] res_rec_data,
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
    input logic [5:0] reg_ly,
    input logic [9:0] res_prod,
    input logic [39:0] jobq_desc_req_addr,
    input logic [255:0] dma_desc_rsp_data,
    input logic dma_desc_rsp_err,
    input logic [39:0] jobq_snap_req_addr,
    input logic [3:0] jobq_snap_req_beats,
    input logic jobq_snap_req_buf,
    input logic [2:0] jobq_snap_req_snap,
    input logic dma_snap_done_buf,
    input logic dma_snap_done_err,
    input logic [2:0] jobq_ctx_code,
    input logic jobq_ctx_buf,
    input logic [2:0] jobq_ctx_nx,
    input logic [39:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic axi_rvalid,
    input logic axi_rready,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic [127:0] axi_rdata,
    input logic snap_wr_en,
    input logic [6:0] snap_wr_addr,
    input logic [127:0] snap_wr_data
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  localparam [EJ_FLAG_W-1:0] ARM0_FLAGS = (1 << EJ_FLAG_SWEEP_CAP) | (1 << EJ_FLAG_FEWER_PEAKS);

  logic desc_accept;
  logic ctx_out;
  logic ctx_in;
  logic ctx_hold;
  logic job_in;
  logic rec_take;

  // arm 0 of a 2-D job that ends well writes no record
  assign desc_accept = jobq_desc_req_valid && dma_desc_req_ready;
  assign ctx_out = jobq_ctx_valid && prep_ctx_ready;
  assign ctx_in = spec_ctx_valid && res_ctx_ready;
  assign ctx_hold = spec_ctx_alt_m != 0 && !spec_ctx_arm && spec_ctx_code == EJ_CODE_OK &&
      !spec_ctx_flag[EJ_FLAG_ZERO_SIGNAL];
  assign job_in = ctx_in && !ctx_hold;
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
      taken_q <= taken_q + 32'(job_in);
      written_q <= written_q + 32'(rec_take);
      answered_q <= answered_q + 32'(dma_rec_done_valid);
      reported_q <= reported_q + 32'(res_rec_done);
    end
  end

  // jobs in the chain and records due, oldest first
  typedef struct packed {
    logic [31:0] tag;
    logic two_d;
  } job_t;

  typedef struct packed {
    logic [31:0] tag;
    logic [7:0] status;
    logic [3:0] sweeps;
    logic [7:0] exp;
    logic [23:0] noise;
    logic pairs;
    logic [3:0] sweeps_y;
    logic [7:0] exp_y;
    logic [23:0] noise_y;
  } record_t;

  job_t jobs_q[$];
  record_t records_q[$];
  logic held_q;
  logic [31:0] held_tag_q;
  logic [3:0] held_sweeps_q;
  logic [7:0] held_exp_q;
  logic [23:0] held_noise_q;
  logic [EJ_FLAG_W-1:0] held_flag_q;
  record_t record_due;
  job_t job_head;
  record_t record_head;

  always_comb begin
    job_head = (jobs_q.size() != 0) ? jobs_q[0] : '0;
    record_head = (records_q.size() != 0) ? records_q[0] : '0;
  end

  // the record of the job whose last context ej_res takes
  always_comb begin
    record_due = '0;
    record_due.tag = spec_ctx_tag;
    record_due.status[EJ_ST_CODE_LSB+:EJ_CODE_W] = spec_ctx_code;
    if (spec_ctx_code == EJ_CODE_OK) begin
      record_due.status[EJ_ST_FLAG_LSB+:EJ_FLAG_W] = spec_ctx_flag | (held_q ? held_flag_q : '0);
      record_due.status[EJ_ST_WEAK_PAIR_BIT] = held_q && spec_ctx_weak_pair;
      record_due.status[EJ_ST_TWO_D_BIT] = spec_ctx_alt_m != 0;
      record_due.sweeps = held_q ? held_sweeps_q : spec_ctx_sweeps;
      record_due.exp = held_q ? held_exp_q : spec_ctx_exp;
      record_due.noise = held_q ? held_noise_q : spec_ctx_noise;
      if (held_q) begin
        record_due.pairs = 1'b1;
        record_due.sweeps_y = spec_ctx_sweeps;
        record_due.exp_y = spec_ctx_exp;
        record_due.noise_y = spec_ctx_noise;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q.delete();
      records_q.delete();
      held_q <= 1'b0;
    end else begin
      if (rec_take && records_q.size() != 0) records_q.pop_front();
      if (job_in) records_q.push_back(record_due);
      if (job_in && jobs_q.size() != 0) jobs_q.pop_front();
      if (ctx_out) jobs_q.push_back({jobq_ctx_tag, jobq_ctx_alt_m != 0});
      if (job_in) held_q <= 1'b0;
      else if (ctx_in) held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_in && ctx_hold) begin
      held_tag_q <= spec_ctx_tag;
      held_sweeps_q <= spec_ctx_sweeps;
      held_exp_q <= spec_ctx_exp;
      held_noise_q <= spec_ctx_noise;
      held_flag_q <= spec_ctx_flag & ARM0_FLAGS;
    end
  end

  // record fields as ej_res must write them
  logic [31:0] rec_tag;
  logic [7:0] rec_status;
  logic [3:0] rec_sweeps;
  logic [7:0] rec_exp;
  logic [31:0] rec_noise;
  logic [3:0] rec_sweeps_y;
  logic [7:0] rec_exp_y;
  logic [31:0] rec_noise_y;
  logic rec_fields_ok;

  assign rec_tag = res_rec_data[EJ_R_TAG_LSB+:32];
  assign rec_status = res_rec_data[EJ_R_STATUS_LSB+:8];
  assign rec_sweeps = res_rec_data[EJ_R_SWEEPS_LSB+:4];
  assign rec_exp = res_rec_data[EJ_R_EXP_LSB+:8];
  assign rec_noise = res_rec_data[EJ_R_NOISE_LSB+:32];
  assign rec_sweeps_y = res_rec_data[EJ_R_SWEEPS_Y_LSB+:4];
  assign rec_exp_y = res_rec_data[EJ_R_EXP_Y_LSB+:8];
  assign rec_noise_y = res_rec_data[EJ_R_NOISE_Y_LSB+:32];

  always_comb begin
    rec_fields_ok = 1'b1;
    if (record_head.status[EJ_ST_CODE_LSB+:EJ_CODE_W] == EJ_CODE_OK) begin
      rec_fields_ok = rec_sweeps == record_head.sweeps && rec_exp == record_head.exp &&
          rec_noise == 32'(signed'(record_head.noise));
      if (record_head.pairs) begin
        rec_fields_ok = rec_fields_ok && rec_sweeps_y == record_head.sweeps_y &&
            rec_exp_y == record_head.exp_y && rec_noise_y == 32'(signed'(record_head.noise_y));
      end else begin
        rec_fields_ok = rec_fields_ok && res_rec_data[EJ_R_SWEEPS_Y_LSB+:16] == 0;
      end
    end
  end

  // jobq holds one job, ej_res one record and one arm 0
  job_fetch_one :
  assert property (@(posedge clk) disable iff (!rst_n) desc_accept |-> accepted_q == handed_q);
  job_handed_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_out |-> accepted_q == handed_q + 1);
  job_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_in |-> taken_q < handed_q && taken_q == written_q && written_q == answered_q);
  job_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_in && ctx_hold |-> taken_q < handed_q && !held_q);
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

  // acceptance order, arm 1 right after the arm 0 of its own job
  job_chain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_in |-> jobs_q.size() != 0 && spec_ctx_tag == job_head.tag &&
      (spec_ctx_alt_m != 0) == job_head.two_d);
  job_arm_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_in |-> spec_ctx_arm == held_q && (!held_q || spec_ctx_tag == held_tag_q));
  job_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> records_q.size() != 0 && rec_tag == record_head.tag &&
      rec_status == record_head.status);
  job_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rec_take |-> rec_fields_ok);

  // bounded response
  localparam ABORT_OFFER_MAX = 10;

  logic fetch_allowed;
  logic fetch_wanted;
  logic [10:0] prod_inc;
  logic res_space;
  logic desc_open_q;
  int unsigned snap_open_q;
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
      snap_open_q <= 0;
      live_q <= 1'b0;
      abort_offer_q <= 0;
    end else begin
      if (desc_accept) desc_open_q <= 1'b1;
      else if (dma_desc_rsp_valid) desc_open_q <= 1'b0;
      snap_open_q <= snap_open_q + 32'(jobq_snap_req_valid && dma_snap_req_ready) -
          32'(dma_snap_done_valid);
      live_q <= 1'b1;
      if (jobq_abort && accepted_q != handed_q && !desc_open_q && snap_open_q == 0 && !jobq_ctx_valid) begin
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
  assert property (@(posedge clk) disable iff (!unit_rst_n) job_in |=> res_rec_valid);
  job_res_ready :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      live_q && taken_q == answered_q && res_space && !(ctx_hold && held_q) |-> res_ctx_ready);
  job_hold_ready :
  assert property (@(posedge clk) disable iff (!unit_rst_n) live_q && ctx_hold && !held_q |-> res_ctx_ready);
  job_abort_idle :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      jobq_abort && accepted_q == reported_q |-> jobq_abort_done);
  job_abort_offer :
  assert property (@(posedge clk) disable iff (!unit_rst_n) abort_offer_q <= ABORT_OFFER_MAX);

  // snapshot requests of the job held by ej_jobq, snapshot n at ADDR + n STRIDE
  localparam int ReachW = EJ_ADDR_W + 2;

  logic snap_accept;
  logic [ReachW-1:0] snap_next_q;
  logic [EJ_STRIDE_W-1:0] stride_q;
  logic [7:0] nx_q;
  logic [3:0] beats_q;
  logic job_buf_q;
  logic snap_err_q;
  logic abort_seen_q;
  int unsigned issued_q;
  int unsigned desc_wait_q;
  logic [7:0] desc_l;
  logic [7:0] desc_my;
  logic [8:0] desc_channels;

  // a 2-D snapshot holds both arms, the corner once
  assign snap_accept = jobq_snap_req_valid && dma_snap_req_ready;
  assign desc_l = dma_desc_rsp_data[EJ_D_L_LSB+:8];
  assign desc_my = dma_desc_rsp_data[EJ_D_MY_LSB+:8];
  assign desc_channels = (desc_my != 0) ? {1'b0, desc_l} + 9'(reg_ly) - 9'd1 : {1'b0, desc_l};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 0;
      desc_wait_q <= 0;
      snap_err_q <= 1'b0;
      abort_seen_q <= 1'b0;
    end else begin
      desc_wait_q <= desc_wait_q + 32'(desc_accept) - 32'(dma_desc_rsp_valid);
      if (desc_accept) begin
        issued_q <= 0;
        snap_err_q <= 1'b0;
        abort_seen_q <= 1'b0;
      end else begin
        issued_q <= issued_q + 32'(snap_accept);
        if (dma_snap_done_valid && dma_snap_done_err) snap_err_q <= 1'b1;
        if (accepted_q != handed_q && (reg_abort || jobq_abort)) abort_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dma_desc_rsp_valid) begin
      snap_next_q <= {2'b00, dma_desc_rsp_data[EJ_D_ADDR_LSB+:EJ_ADDR_W]};
      stride_q <= dma_desc_rsp_data[EJ_D_STRIDE_LSB+:EJ_STRIDE_W];
      nx_q <= dma_desc_rsp_data[EJ_D_NX_LSB+:8];
      beats_q <= 4'((desc_channels[5:0] + 6'd3) >> 2);
    end else if (snap_accept) begin
      snap_next_q <= snap_next_q + ReachW'(signed'(stride_q));
    end
    if (snap_accept) job_buf_q <= jobq_snap_req_buf;
  end

  job_snap_request :
  assert property (@(posedge clk) disable iff (!rst_n) snap_accept |->
      accepted_q == handed_q + 1 && desc_wait_q == 0 && !jobq_abort && issued_q <= 32'(nx_q) &&
      snap_next_q[ReachW-1:EJ_ADDR_W] == 0 && jobq_snap_req_addr == snap_next_q[EJ_ADDR_W-1:0] &&
      jobq_snap_req_beats == beats_q && jobq_snap_req_snap == 3'(issued_q) &&
      (issued_q == 0 || jobq_snap_req_buf == job_buf_q));
  job_desc_alone :
  assert property (@(posedge clk) disable iff (!rst_n) desc_accept |-> snap_open_q == 0);
  job_snap_complete :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_ctx_valid |->
      snap_open_q == 0 && (snap_err_q == (jobq_ctx_code == EJ_CODE_SNAP_ERROR)) &&
      (jobq_ctx_code != EJ_CODE_ABORTED || abort_seen_q) &&
      (!(jobq_ctx_code inside {EJ_CODE_MALFORMED, EJ_CODE_DESC_ERROR}) || issued_q == 0) &&
      (issued_q == 0 || abort_seen_q || issued_q == 32'(nx_q) + 1));
  job_snap_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_ctx_valid && jobq_ctx_code == EJ_CODE_OK |->
      issued_q == 32'(nx_q) + 1 && jobq_ctx_buf == job_buf_q && jobq_ctx_nx == nx_q[2:0]);

  // read bursts as ej_dma must issue them, split at 4 KB, and their beats
  typedef struct packed {
    logic desc;
    logic [EJ_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic last;
    logic [EJ_SNAP_BUF_ADDR_W-1:0] word;
  } burst_t;

  typedef struct packed {
    logic aborting;
    logic [EJ_SNAP_BUF_ADDR_W-1:0] word;
    logic [EJ_AXI_DATA_W-1:0] data;
  } beat_t;

  burst_t bursts_q[$];
  burst_t reads_q[$];
  beat_t beats_due_q[$];
  logic [1:0] dones_due_q[$];
  logic [EJ_AXI_DATA_W-1:0] desc_low_q;
  logic [EJ_AXI_DATA_W-1:0] desc_high_q;
  logic desc_err_q;
  logic read_err_q;
  int unsigned read_beat_q;
  logic beat_pushed_q;
  logic beats_kept_q;

  logic ar_take;
  logic r_take;
  burst_t ar_due;
  burst_t read_head;
  logic [8:0] page_room;

  assign ar_take = axi_arvalid && axi_arready;
  assign r_take  = axi_rvalid && axi_rready;
  always_comb begin
    ar_due = (bursts_q.size() != 0) ? bursts_q[0] : '0;
    read_head = (reads_q.size() != 0) ? reads_q[0] : '0;
  end
  assign page_room = 9'd256 - {1'b0, jobq_snap_req_addr[11:4]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_q.delete();
      reads_q.delete();
      beats_due_q.delete();
      dones_due_q.delete();
      read_err_q <= 1'b0;
      read_beat_q <= 0;
      beat_pushed_q <= 1'b0;
      beats_kept_q <= 1'b1;
    end else begin
      // ej_dma writes a beat in the cycle after it arrives and drops it if the abort is
      // high by then, so an abort that rises in that cycle also marks the beat
      if (jobq_abort && beat_pushed_q && beats_due_q.size() != 0) begin
        beats_due_q[beats_due_q.size()-1].aborting = 1'b1;
      end
      beat_pushed_q <= r_take && reads_q.size() != 0 && !read_head.desc;

      if (desc_accept) bursts_q.push_back({1'b1, jobq_desc_req_addr, 8'd1, 1'b1, 7'd0});
      if (snap_accept && {5'd0, jobq_snap_req_beats} > page_room) begin
        bursts_q.push_back({
                           1'b0,
                           jobq_snap_req_addr,
                           8'(page_room - 1),
                           1'b0,
                           jobq_snap_req_buf,
                           jobq_snap_req_snap,
                           3'd0
                           });
        bursts_q.push_back({
                           1'b0,
                           jobq_snap_req_addr[39:12] + 28'd1,
                           12'd0,
                           {4'h0, jobq_snap_req_beats - page_room[3:0] - 4'd1},
                           1'b1,
                           jobq_snap_req_buf,
                           jobq_snap_req_snap,
                           page_room[2:0]
                           });
      end else if (snap_accept) begin
        bursts_q.push_back({
                           1'b0,
                           jobq_snap_req_addr,
                           {4'h0, jobq_snap_req_beats - 4'd1},
                           1'b1,
                           jobq_snap_req_buf,
                           jobq_snap_req_snap,
                           3'd0
                           });
      end
      if (ar_take && bursts_q.size() != 0) begin
        reads_q.push_back(bursts_q[0]);
        bursts_q.pop_front();
      end

      if (r_take && reads_q.size() != 0) begin
        if (!read_head.desc) begin
          beats_due_q.push_back({jobq_abort, read_head.word + 7'(read_beat_q), axi_rdata});
        end else if (read_beat_q == 0) begin
          desc_low_q <= axi_rdata;
        end else begin
          desc_high_q <= axi_rdata;
          desc_err_q  <= read_err_q || axi_rresp[1];
        end
        read_beat_q <= axi_rlast ? 0 : read_beat_q + 1;
        read_err_q  <= axi_rlast && read_head.last ? 1'b0 : read_err_q || axi_rresp[1];
        if (axi_rlast && read_head.last && !read_head.desc) begin
          dones_due_q.push_back({read_head.word[6], read_err_q || axi_rresp[1]});
        end
        if (axi_rlast) reads_q.pop_front();
      end

      if (snap_wr_en) begin
        while (beats_due_q.size() != 0 && beats_due_q[0].aborting &&
               {beats_due_q[0].word, beats_due_q[0].data} != {snap_wr_addr, snap_wr_data}) begin
          beats_due_q.pop_front();
        end
        if (beats_due_q.size() != 0) beats_due_q.pop_front();
      end
      if (dma_snap_done_valid && dones_due_q.size() != 0) dones_due_q.pop_front();

      // beats of the drained reads were never written; none other may be left
      if (jobq_abort_done) begin
        beats_kept_q <= 1'b1;
        foreach (beats_due_q[i]) if (!beats_due_q[i].aborting) beats_kept_q <= 1'b0;
        beats_due_q.delete();
      end
    end
  end

  // the write of the oldest beat, or of a later one if those before it arrived in an abort
  logic beat_found;
  logic beat_skip;

  always_comb begin
    beat_found = 1'b0;
    beat_skip  = 1'b1;
    foreach (beats_due_q[i]) begin
      if (beat_skip && {beats_due_q[i].word, beats_due_q[i].data} == {snap_wr_addr, snap_wr_data}) begin
        beat_found = 1'b1;
      end
      beat_skip = beat_skip && !beat_found && beats_due_q[i].aborting;
    end
  end

  dma_burst_order :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |->
      bursts_q.size() != 0 && reads_q.size() < EJ_AXI_OUTSTANDING &&
      axi_araddr == ar_due.addr && axi_arlen == ar_due.len);
  dma_burst_read :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> reads_q.size() != 0);
  dma_beat_word :
  assert property (@(posedge clk) disable iff (!rst_n) snap_wr_en |-> beat_found && !jobq_abort);
  dma_desc_data :
  assert property (@(posedge clk) disable iff (!rst_n) dma_desc_rsp_valid |->
      dma_desc_rsp_data == {desc_high_q, desc_low_q} && dma_desc_rsp_err == desc_err_q);
  dma_snap_done :
  assert property (@(posedge clk) disable iff (!rst_n) dma_snap_done_valid |->
      dones_due_q.size() != 0 && {dma_snap_done_buf, dma_snap_done_err} == dones_due_q[0]);
  job_snap_landed :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_ctx_valid |->
      bursts_q.size() == 0 && reads_q.size() == 0 &&
      (jobq_ctx_code != EJ_CODE_OK || beats_due_q.size() == 0));
  job_abort_drained :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_abort_done |->
      bursts_q.size() == 0 && reads_q.size() == 0 && snap_open_q == 0);
  job_abort_no_lost_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beats_kept_q);

  job_full_flight :
  cover property (@(posedge clk) disable iff (!rst_n) accepted_q - reported_q == FLIGHT_MAX);

endmodule

// the chain holds one job at the top level, so at most one job is fetched ahead, one is
// computed and one record is in write
bind ej_top ej_job_flow_chk #(
    .FLIGHT_MAX(3)
) u_job_flow_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .jobq_desc_req_valid(jobq_desc_req_valid),
    .dma_desc_req_ready (dma_desc_req_ready),
    .jobq_ctx_valid     (jobq_ctx_valid),
    .prep_ctx_ready     (prep_ctx_ready),
    .jobq_ctx_tag       (jobq_ctx[31:0]),
    .jobq_ctx_alt_m     (jobq_ctx[EJ_X_ALT_M_LSB+:EJ_M_W]),
    .spec_ctx_valid     (spec_ctx_valid),
    .res_ctx_ready      (res_ctx_ready),
    .spec_ctx_tag       (spec_ctx[31:0]),
    .spec_ctx_code      (spec_ctx[EJ_X_CODE_LSB+:EJ_CODE_W]),
    .spec_ctx_flag      (spec_ctx[EJ_X_FLAG_LSB+:EJ_FLAG_W]),
    .spec_ctx_arm       (spec_ctx[EJ_X_ARM_LSB]),
    .spec_ctx_alt_m     (spec_ctx[EJ_X_ALT_M_LSB+:EJ_M_W]),
    .spec_ctx_weak_pair (spec_ctx[EJ_X_WEAK_PAIR_LSB]),
    .spec_ctx_sweeps    (spec_ctx[EJ_X_SWEEPS_LSB+:EJ_SWEEP_W]),
    .spec_ctx_exp       (spec_ctx[EJ_X_EXP_LSB+:EJ_EXP_W]),
    .spec_ctx_noise     (spec_ctx[EJ_X_NOISE_LSB+:EJ_NOISE_W]),
    .res_rec_valid      (res_rec_valid),
    .dma_rec_ready      (dma_rec_ready),
    .res_rec_data       (res_rec_data),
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
    .reg_ly             (reg_ly),
    .res_prod           (res_prod),
    .jobq_desc_req_addr (jobq_desc_req_addr),
    .dma_desc_rsp_data  (dma_desc_rsp_data),
    .dma_desc_rsp_err   (dma_desc_rsp_err),
    .jobq_snap_req_addr (jobq_snap_req_addr),
    .jobq_snap_req_beats(jobq_snap_req_beats),
    .jobq_snap_req_buf  (jobq_snap_req_buf),
    .jobq_snap_req_snap (jobq_snap_req_snap),
    .dma_snap_done_buf  (dma_snap_done_buf),
    .dma_snap_done_err  (dma_snap_done_err),
    .jobq_ctx_code      (jobq_ctx[EJ_X_CODE_LSB+:EJ_CODE_W]),
    .jobq_ctx_buf       (jobq_ctx[EJ_X_BUF_LSB]),
    .jobq_ctx_nx        (jobq_ctx[EJ_X_NX_LSB+:EJ_SNAP_IDX_W]),
    .axi_araddr         (araddr),
    .axi_arlen          (arlen),
    .axi_arvalid        (arvalid),
    .axi_arready        (arready),
    .axi_rvalid         (rvalid),
    .axi_rready         (rready),
    .axi_rresp          (rresp),
    .axi_rlast          (rlast),
    .axi_rdata          (rdata),
    .snap_wr_en         (u_dma.u_snap_ram.wr_en_i),
    .snap_wr_addr       (u_dma.u_snap_ram.wr_addr_i),
    .snap_wr_data       (u_dma.u_snap_ram.wr_data_i)
);
