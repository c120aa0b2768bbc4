module ej_jobq_prop #(
    parameter BOUNDED = 0
) (
    input logic clk,
    input logic rst_n,
    input logic reg_enable_i,
    input logic reg_abort_i,
    input logic [7:0] reg_starve_i,
    input logic [9:0] reg_urg_prod_i,
    input logic [9:0] reg_nrm_prod_i,
    input logic [1:0] reg_ring_clear_i,
    input logic reg_res_clear_i,
    input logic [9:0] reg_res_cons_i,
    input logic [32*5-1:0] reg_chmap_pmax_i,
    input logic dma_desc_req_ready_i,
    input logic dma_desc_rsp_valid_i,
    input logic [255:0] dma_desc_rsp_data_i,
    input logic dma_desc_rsp_err_i,
    input logic dma_snap_req_ready_i,
    input logic dma_snap_done_valid_i,
    input logic dma_snap_done_buf_i,
    input logic dma_snap_done_err_i,
    input logic prep_buf_release_i,
    input logic prep_buf_release_id_i,
    input logic chain_take_i,
    input logic chain_give_i,
    input logic chain_abort_i,
    input logic chain_store_error_i,
    input logic [462:0] chain_result_i,
    input logic dma_rec_ready_i,
    input logic dma_rec_done_valid_i,
    input logic dma_rec_done_err_i
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  // smallest rings that wrap, ring named by address
  localparam [EJ_RING_SIZE_W-1:0] RING_SIZE = 2;
  localparam [EJ_ADDR_W-1:0] NRM_BASE = 0;
  localparam [EJ_ADDR_W-1:0] URG_BASE = 1 << 20;
  localparam RING_BIT = 20;
  localparam INDEX_LSB = 5;
  localparam [EJ_ADDR_W-1:0] RES_BASE = 0;
  localparam CHAIN_DEPTH = 2;
  localparam SEQ_W = 3;
  localparam FLIGHT_W = 3;
  localparam TAG_W = 32;
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = 1 + CHAIN_DEPTH + 1;

  if (EJ_CTX_W != 463) begin : g_ctx_width
    $error("chain_result_i must be EJ_CTX_W bits wide");
  end

  logic [EJ_RING_IDX_W-1:0] jobq_urg_cons_o;
  logic [EJ_RING_IDX_W-1:0] jobq_nrm_cons_o;
  logic jobq_busy_o;
  logic jobq_abort_o;
  logic jobq_abort_done_o;
  logic jobq_stopped_o;
  logic jobq_desc_req_valid_o;
  logic [EJ_ADDR_W-1:0] jobq_desc_req_addr_o;
  logic jobq_snap_req_valid_o;
  logic [EJ_ADDR_W-1:0] jobq_snap_req_addr_o;
  logic [EJ_SNAP_WORD_W:0] jobq_snap_req_beats_o;
  logic jobq_snap_req_buf_o;
  logic jobq_ctx_valid_o;
  logic prep_ctx_ready_i;
  logic [EJ_CTX_W-1:0] jobq_ctx_o;
  logic spec_ctx_valid_i;
  logic res_ctx_ready_o;
  logic [EJ_CTX_W-1:0] spec_ctx_i;
  logic [EJ_RING_IDX_W-1:0] res_prod_o;
  logic res_rec_valid_o;
  logic [EJ_ADDR_W-1:0] res_rec_addr_o;
  logic [EJ_REC_W-1:0] res_rec_data_o;
  logic res_rec_done_o;
  logic res_wr_err_o;
  logic [EJ_RING_IDX_W-1:0] res_wr_err_index_o;

  ej_jobq u_jobq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_enable_i         (reg_enable_i),
      .reg_abort_i          (reg_abort_i),
      .reg_starve_i         (reg_starve_i),
      .reg_urg_base_i       (URG_BASE),
      .reg_urg_size_i       (RING_SIZE),
      .reg_urg_prod_i       (reg_urg_prod_i),
      .reg_nrm_base_i       (NRM_BASE),
      .reg_nrm_size_i       (RING_SIZE),
      .reg_nrm_prod_i       (reg_nrm_prod_i),
      .reg_ring_clear_i     (reg_ring_clear_i),
      .reg_chmap_pmax_i     (reg_chmap_pmax_i),
      .jobq_urg_cons_o      (jobq_urg_cons_o),
      .jobq_nrm_cons_o      (jobq_nrm_cons_o),
      .jobq_busy_o          (jobq_busy_o),
      .jobq_abort_o         (jobq_abort_o),
      .jobq_abort_done_o    (jobq_abort_done_o),
      .jobq_stopped_o       (jobq_stopped_o),
      .jobq_desc_req_valid_o(jobq_desc_req_valid_o),
      .dma_desc_req_ready_i (dma_desc_req_ready_i),
      .jobq_desc_req_addr_o (jobq_desc_req_addr_o),
      .dma_desc_rsp_valid_i (dma_desc_rsp_valid_i),
      .dma_desc_rsp_data_i  (dma_desc_rsp_data_i),
      .dma_desc_rsp_err_i   (dma_desc_rsp_err_i),
      .jobq_snap_req_valid_o(jobq_snap_req_valid_o),
      .dma_snap_req_ready_i (dma_snap_req_ready_i),
      .jobq_snap_req_addr_o (jobq_snap_req_addr_o),
      .jobq_snap_req_beats_o(jobq_snap_req_beats_o),
      .jobq_snap_req_buf_o  (jobq_snap_req_buf_o),
      .dma_snap_done_valid_i(dma_snap_done_valid_i),
      .dma_snap_done_buf_i  (dma_snap_done_buf_i),
      .dma_snap_done_err_i  (dma_snap_done_err_i),
      .prep_buf_release_i   (prep_buf_release_i),
      .prep_buf_release_id_i(prep_buf_release_id_i),
      .jobq_ctx_valid_o     (jobq_ctx_valid_o),
      .prep_ctx_ready_i     (prep_ctx_ready_i),
      .jobq_ctx_o           (jobq_ctx_o),
      .res_rec_done_i       (res_rec_done_o),
      .res_wr_err_i         (res_wr_err_o)
  );

  ej_res u_res (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spec_ctx_valid_i    (spec_ctx_valid_i),
      .res_ctx_ready_o     (res_ctx_ready_o),
      .spec_ctx_i          (spec_ctx_i),
      .reg_res_base_i      (RES_BASE),
      .reg_res_size_i      (RING_SIZE),
      .reg_res_cons_i      (reg_res_cons_i),
      .reg_ring_clear_i    (reg_res_clear_i),
      .res_prod_o          (res_prod_o),
      .res_rec_valid_o     (res_rec_valid_o),
      .dma_rec_ready_i     (dma_rec_ready_i),
      .res_rec_addr_o      (res_rec_addr_o),
      .res_rec_data_o      (res_rec_data_o),
      .dma_rec_done_valid_i(dma_rec_done_valid_i),
      .dma_rec_done_err_i  (dma_rec_done_err_i),
      .res_rec_done_o      (res_rec_done_o),
      .res_wr_err_o        (res_wr_err_o),
      .res_wr_err_index_o  (res_wr_err_index_o)
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // handshakes
  logic desc_accept;
  logic ctx_out;
  logic ctx_in;
  logic rec_take;

  assign desc_accept = jobq_desc_req_valid_o && dma_desc_req_ready_i;
  assign ctx_out = jobq_ctx_valid_o && prep_ctx_ready_i;
  assign ctx_in = spec_ctx_valid_i && res_ctx_ready_o;
  assign rec_take = res_rec_valid_o && dma_rec_ready_i;

  // bus replies and ring indices
  logic desc_open_q;
  logic snap_open_q;
  logic snap_buf_q;
  logic rec_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_open_q <= 1'b0;
      snap_open_q <= 1'b0;
      snap_buf_q  <= 1'b0;
      rec_open_q  <= 1'b0;
    end else begin
      if (desc_accept) desc_open_q <= 1'b1;
      else if (dma_desc_rsp_valid_i) desc_open_q <= 1'b0;
      if (jobq_snap_req_valid_o && dma_snap_req_ready_i) begin
        snap_open_q <= 1'b1;
        snap_buf_q  <= jobq_snap_req_buf_o;
      end else if (dma_snap_done_valid_i) begin
        snap_open_q <= 1'b0;
      end
      if (rec_take) rec_open_q <= 1'b1;
      else if (dma_rec_done_valid_i) rec_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (dma_desc_rsp_valid_i) assume (desc_open_q);
      if (dma_snap_done_valid_i) assume (snap_open_q && dma_snap_done_buf_i == snap_buf_q);
      if (dma_rec_done_valid_i) assume (rec_open_q);
    end
    assume (reg_urg_prod_i < RING_SIZE);
    assume (reg_nrm_prod_i < RING_SIZE);
    assume (reg_res_cons_i < RING_SIZE);
  end

  // sequence numbers in the low tag bits
  logic [SEQ_W-1:0] accept_seq_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic [SEQ_W-1:0] write_seq_q;
  logic exp_ring_q;
  logic [EJ_RING_IDX_W-1:0] exp_index_q;

  always_comb begin
    if (rst_n && dma_desc_rsp_valid_i) begin
      assume (dma_desc_rsp_data_i[EJ_D_TAG_LSB+:SEQ_W] == accept_seq_q - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seq_q <= '0;
      out_seq_q <= '0;
      write_seq_q <= '0;
      exp_ring_q <= 1'b0;
      exp_index_q <= '0;
    end else begin
      if (desc_accept) begin
        accept_seq_q <= accept_seq_q + 1'b1;
        exp_ring_q   <= jobq_desc_req_addr_o[RING_BIT];
        exp_index_q  <= jobq_desc_req_addr_o[INDEX_LSB+:EJ_RING_IDX_W];
      end
      if (ctx_out) out_seq_q <= out_seq_q + 1'b1;
      if (rec_take) write_seq_q <= write_seq_q + 1'b1;
    end
  end

  logic [TAG_W-1:0] out_tag;
  logic [EJ_CODE_W-1:0] out_code;

  assign out_tag  = jobq_ctx_o[EJ_X_TAG_LSB+:TAG_W];
  assign out_code = jobq_ctx_o[EJ_X_CODE_LSB+:EJ_CODE_W];

  // in-order chain that may abort a job or end it on a parity error, which
  // takes precedence
  logic [1:0] chain_count_q;
  logic [TAG_W-1:0] chain_tag_q[CHAIN_DEPTH];
  logic [EJ_CODE_W-1:0] chain_code_q[CHAIN_DEPTH];
  logic chain_ring_q[CHAIN_DEPTH];
  logic [EJ_RING_IDX_W-1:0] chain_index_q[CHAIN_DEPTH];
  logic [EJ_CODE_W-1:0] chain_code;

  assign prep_ctx_ready_i = chain_take_i && (chain_count_q < CHAIN_DEPTH);
  assign spec_ctx_valid_i = chain_give_i && (chain_count_q != 0);
  assign chain_code = (chain_code_q[0] != EJ_CODE_OK) ? chain_code_q[0] :
      chain_store_error_i ? EJ_CODE_STORE_ERROR : chain_abort_i ? EJ_CODE_ABORTED : EJ_CODE_OK;

  always_comb begin
    spec_ctx_i = chain_result_i;
    spec_ctx_i[EJ_X_TAG_LSB+:TAG_W] = chain_tag_q[0];
    spec_ctx_i[EJ_X_CODE_LSB+:EJ_CODE_W] = chain_code;
    spec_ctx_i[EJ_X_RING_LSB] = chain_ring_q[0];
    spec_ctx_i[EJ_X_INDEX_LSB+:EJ_RING_IDX_W] = chain_index_q[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_count_q <= '0;
    end else begin
      chain_count_q <= chain_count_q + {1'b0, ctx_out} - {1'b0, ctx_in};
    end
  end

  // entry for the incoming job
  logic chain_slot;

  assign chain_slot = (chain_count_q == 2'd2) || (chain_count_q == 2'd1 && !ctx_in);

  always_ff @(posedge clk) begin
    if (ctx_in) begin
      chain_tag_q[0]   <= chain_tag_q[1];
      chain_code_q[0]  <= chain_code_q[1];
      chain_ring_q[0]  <= chain_ring_q[1];
      chain_index_q[0] <= chain_index_q[1];
    end
    if (ctx_out && !chain_slot) begin
      chain_tag_q[0]   <= out_tag;
      chain_code_q[0]  <= out_code;
      chain_ring_q[0]  <= jobq_ctx_o[EJ_X_RING_LSB];
      chain_index_q[0] <= jobq_ctx_o[EJ_X_INDEX_LSB+:EJ_RING_IDX_W];
    end
    if (ctx_out && chain_slot) begin
      chain_tag_q[1]   <= out_tag;
      chain_code_q[1]  <= out_code;
      chain_ring_q[1]  <= jobq_ctx_o[EJ_X_RING_LSB];
      chain_index_q[1] <= jobq_ctx_o[EJ_X_INDEX_LSB+:EJ_RING_IDX_W];
    end
  end

  // jobs held by each stage
  logic fetch_q;
  logic format_q;
  logic write_q;
  logic report_q;
  logic [FLIGHT_W-1:0] in_flight;
  logic [FLIGHT_W-1:0] unwritten;
  logic [TAG_W-1:0] rec_tag_q;
  logic [EJ_CODE_W-1:0] rec_code_q;

  assign unwritten = {2'b00, fetch_q} + {1'b0, chain_count_q} + {2'b00, format_q};
  assign in_flight = unwritten + {2'b00, write_q} + {2'b00, report_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q  <= 1'b0;
      format_q <= 1'b0;
      write_q  <= 1'b0;
      report_q <= 1'b0;
    end else begin
      if (desc_accept) fetch_q <= 1'b1;
      else if (ctx_out) fetch_q <= 1'b0;
      if (ctx_in) format_q <= 1'b1;
      else if (rec_take) format_q <= 1'b0;
      if (rec_take) write_q <= 1'b1;
      else if (dma_rec_done_valid_i) write_q <= 1'b0;
      report_q <= dma_rec_done_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_in) begin
      rec_tag_q <= (chain_code_q[0] == EJ_CODE_DESC_ERROR) ?
          {chain_ring_q[0], {(TAG_W - EJ_RING_IDX_W - 1) {1'b0}}, chain_index_q[0]} :
          chain_tag_q[0];
      rec_code_q <= chain_code;
    end
  end

  logic [TAG_W-1:0] rec_tag;
  logic [EJ_CODE_W-1:0] rec_code;

  assign rec_tag  = res_rec_data_o[EJ_R_TAG_LSB+:TAG_W];
  assign rec_code = res_rec_data_o[EJ_R_STATUS_LSB+EJ_ST_CODE_LSB+:EJ_CODE_W];

  // one job per stage
  always_comb begin
    if (rst_n) begin
      if (desc_accept) assert (!fetch_q);
      if (ctx_out) assert (fetch_q);
      if (ctx_in) assert (!format_q && !write_q);
      if (rec_take) assert (format_q);
      assert (res_rec_done_o == report_q);
    end
  end

  // jobs in flight
  always_comb begin
    if (rst_n) begin
      assert (in_flight <= FLIGHT_MAX);
      assert (jobq_busy_o == (in_flight != 0));
      assert (u_jobq.accepted_q == {1'b0, in_flight});
      assert (accept_seq_q == write_seq_q + unwritten[SEQ_W-1:0]);
    end
  end

  // no job dropped
  logic jobq_holds;

  assign jobq_holds = (u_jobq.state_q != u_jobq.ST_IDLE) && (u_jobq.state_q != u_jobq.ST_DESC_REQ);

  always_comb begin
    if (rst_n) begin
      assert (fetch_q == jobq_holds);
      assert (format_q == u_res.rec_valid_q);
      assert ((format_q || write_q) == u_res.res_busy_q);
    end
  end

  // acceptance order
  always_comb begin
    if (rst_n && ctx_out) begin
      assert (jobq_ctx_o[EJ_X_RING_LSB] == exp_ring_q);
      assert (jobq_ctx_o[EJ_X_INDEX_LSB+:EJ_RING_IDX_W] == exp_index_q);
      if (out_code == EJ_CODE_DESC_ERROR) begin
        assert (out_tag == {exp_ring_q, {(TAG_W - EJ_RING_IDX_W - 1) {1'b0}}, exp_index_q});
      end else begin
        assert (out_tag[SEQ_W-1:0] == out_seq_q);
      end
    end
    if (rst_n && rec_take) begin
      assert (rec_tag == rec_tag_q);
      assert (rec_code == rec_code_q);
      if (rec_code != EJ_CODE_DESC_ERROR) assert (rec_tag[SEQ_W-1:0] == write_seq_q);
    end
  end

  // bounded response
  localparam ABORT_OFFER_MAX = 10;
  localparam OFFER_W = 4;

  logic fetch_allowed;
  logic ring_waiting;
  logic fetch_wanted;
  logic res_space;
  logic live_q;
  logic fetch_wanted_q;
  logic ctx_in_q;
  logic abort_idle_q;
  logic [OFFER_W-1:0] abort_offer_q;

  assign fetch_allowed = reg_enable_i && !reg_abort_i && !jobq_abort_o && !jobq_stopped_o;
  assign ring_waiting = (reg_urg_prod_i != jobq_urg_cons_o) || (reg_nrm_prod_i != jobq_nrm_cons_o);
  assign fetch_wanted = fetch_allowed && ring_waiting && !fetch_q && !jobq_desc_req_valid_o;
  assign res_space = ((res_prod_o + 1'b1) % RING_SIZE) != reg_res_cons_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      fetch_wanted_q <= 1'b0;
      ctx_in_q <= 1'b0;
      abort_idle_q <= 1'b0;
      abort_offer_q <= '0;
    end else begin
      live_q <= 1'b1;
      fetch_wanted_q <= fetch_wanted;
      ctx_in_q <= ctx_in;
      abort_idle_q <= reg_abort_i && in_flight == 0;
      if (jobq_abort_o && fetch_q && !desc_open_q && !snap_open_q && !jobq_ctx_valid_o) begin
        abort_offer_q <= abort_offer_q + 1'b1;
      end else begin
        abort_offer_q <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (fetch_wanted_q && fetch_allowed) assert (jobq_desc_req_valid_o);
      if (ctx_in_q) assert (res_rec_valid_o);
      if (live_q && !format_q && !write_q && res_space) assert (res_ctx_ready_o);
      if (jobq_abort_o && in_flight == 0) assert (jobq_abort_done_o);
      if (abort_idle_q) assert (jobq_abort_done_o);
      assert (abort_offer_q <= ABORT_OFFER_MAX);
    end
  end

  // Progress needs an environment that answers, so the bus takes and answers
  // every request within BUS_WAIT cycles and the chain and prep take, offer
  // and release a job within CHAIN_WAIT cycles. Software keeps the result ring
  // empty, because the abort bound of the specification assumes ring space.
  // Short waits keep the proof small, and the bounds grow with them.
  localparam BUS_WAIT = 2;
  localparam CHAIN_WAIT = 2;
  localparam REC_GAP_MAX = 25;
  localparam ABORT_MAX = 20;
  localparam WAIT_W = 2;
  localparam AGE_W = 6;

  if (BOUNDED) begin : g_bounded
    logic [WAIT_W-1:0] desc_req_wait_q;
    logic [WAIT_W-1:0] desc_rsp_wait_q;
    logic [WAIT_W-1:0] snap_req_wait_q;
    logic [WAIT_W-1:0] snap_done_wait_q;
    logic [WAIT_W-1:0] rec_req_wait_q;
    logic [WAIT_W-1:0] rec_done_wait_q;
    logic [WAIT_W-1:0] take_wait_q;
    logic [WAIT_W-1:0] give_wait_q;
    logic give_held_q;
    logic [1:0] release_due_q;
    logic [WAIT_W-1:0] release_wait_q[2];
    logic [AGE_W-1:0] rec_gap_q;
    logic [AGE_W-1:0] abort_age_q;
    logic chain_room;
    logic out_buf;

    assign chain_room = chain_count_q < CHAIN_DEPTH;
    assign out_buf = jobq_ctx_o[EJ_X_BUF_LSB];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        desc_req_wait_q <= '0;
        desc_rsp_wait_q <= '0;
        snap_req_wait_q <= '0;
        snap_done_wait_q <= '0;
        rec_req_wait_q <= '0;
        rec_done_wait_q <= '0;
        take_wait_q <= '0;
        give_wait_q <= '0;
        give_held_q <= 1'b0;
        release_due_q <= '0;
        release_wait_q[0] <= '0;
        release_wait_q[1] <= '0;
        rec_gap_q <= '0;
        abort_age_q <= '0;
      end else begin
        desc_req_wait_q <= (jobq_desc_req_valid_o && !dma_desc_req_ready_i) ? desc_req_wait_q + 1'b1 : '0;
        desc_rsp_wait_q <= (desc_open_q && !dma_desc_rsp_valid_i) ? desc_rsp_wait_q + 1'b1 : '0;
        snap_req_wait_q <= (jobq_snap_req_valid_o && !dma_snap_req_ready_i) ? snap_req_wait_q + 1'b1 : '0;
        snap_done_wait_q <= (snap_open_q && !dma_snap_done_valid_i) ? snap_done_wait_q + 1'b1 : '0;
        rec_req_wait_q <= (res_rec_valid_o && !dma_rec_ready_i) ? rec_req_wait_q + 1'b1 : '0;
        rec_done_wait_q <= (rec_open_q && !dma_rec_done_valid_i) ? rec_done_wait_q + 1'b1 : '0;
        take_wait_q <= (jobq_ctx_valid_o && chain_room && !prep_ctx_ready_i) ? take_wait_q + 1'b1 : '0;
        give_wait_q <= (chain_count_q != 0 && !spec_ctx_valid_i) ? give_wait_q + 1'b1 : '0;
        give_held_q <= spec_ctx_valid_i && !res_ctx_ready_o;
        for (int b = 0; b < 2; b++) begin
          if (ctx_out && out_code == EJ_CODE_OK && out_buf == b) begin
            release_due_q[b]  <= 1'b1;
            release_wait_q[b] <= '0;
          end else if (prep_buf_release_i && prep_buf_release_id_i == b) begin
            release_due_q[b] <= 1'b0;
          end else if (release_due_q[b]) begin
            release_wait_q[b] <= release_wait_q[b] + 1'b1;
          end
        end
        rec_gap_q   <= (in_flight != 0 && !res_rec_done_o) ? rec_gap_q + 1'b1 : '0;
        abort_age_q <= (jobq_abort_o && !jobq_abort_done_o) ? abort_age_q + 1'b1 : '0;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (jobq_desc_req_valid_o && desc_req_wait_q == BUS_WAIT - 1) assume (dma_desc_req_ready_i);
        if (desc_open_q && desc_rsp_wait_q == BUS_WAIT - 1) assume (dma_desc_rsp_valid_i);
        if (jobq_snap_req_valid_o && snap_req_wait_q == BUS_WAIT - 1) assume (dma_snap_req_ready_i);
        if (snap_open_q && snap_done_wait_q == BUS_WAIT - 1) assume (dma_snap_done_valid_i);
        if (res_rec_valid_o && rec_req_wait_q == BUS_WAIT - 1) assume (dma_rec_ready_i);
        if (rec_open_q && rec_done_wait_q == BUS_WAIT - 1) assume (dma_rec_done_valid_i);
        if (jobq_ctx_valid_o && chain_room && take_wait_q == CHAIN_WAIT - 1) assume (chain_take_i);
        if (chain_count_q != 0 && give_wait_q == CHAIN_WAIT - 1) assume (chain_give_i);

        // a context offered to ej_res stays offered until taken
        if (give_held_q) assume (chain_give_i);

        // prep releases only the buffer of a job it holds
        if (prep_buf_release_i) assume (release_due_q[prep_buf_release_id_i]);
        for (int b = 0; b < 2; b++) begin
          if (release_due_q[b] && release_wait_q[b] == CHAIN_WAIT - 1) begin
            assume (prep_buf_release_i && prep_buf_release_id_i == b);
          end
        end
      end
      assume (reg_res_cons_i == res_prod_o);
    end

    always_comb begin
      if (rst_n) begin
        assert (rec_gap_q <= REC_GAP_MAX);
        assert (abort_age_q <= ABORT_MAX);
        cover (rec_gap_q == REC_GAP_MAX);
        cover (abort_age_q == ABORT_MAX);
      end
    end
  end

  // non-vacuity
  always_comb begin
    if (rst_n) begin
      cover (abort_offer_q == ABORT_OFFER_MAX);
      cover (in_flight == FLIGHT_MAX);
      cover (rec_take && rec_code == EJ_CODE_DESC_ERROR && write_seq_q == 3'd2);
      cover (rec_take && rec_code == EJ_CODE_ABORTED && write_seq_q == 3'd1);
      cover (rec_take && rec_code == EJ_CODE_STORE_ERROR && jobq_abort_o);
      cover (rec_take && rec_code == EJ_CODE_OK && write_seq_q == 3'd3);
    end
  end

endmodule
