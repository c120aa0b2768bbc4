module ej_dma (
    clk,
    rst_n,
    axi_awid_o,
    axi_awaddr_o,
    axi_awlen_o,
    axi_awsize_o,
    axi_awburst_o,
    axi_awlock_o,
    axi_awcache_o,
    axi_awprot_o,
    axi_awqos_o,
    axi_awvalid_o,
    axi_awready_i,
    axi_wdata_o,
    axi_wstrb_o,
    axi_wlast_o,
    axi_wvalid_o,
    axi_wready_i,
    axi_bid_i,
    axi_bresp_i,
    axi_bvalid_i,
    axi_bready_o,
    axi_arid_o,
    axi_araddr_o,
    axi_arlen_o,
    axi_arsize_o,
    axi_arburst_o,
    axi_arlock_o,
    axi_arcache_o,
    axi_arprot_o,
    axi_arqos_o,
    axi_arvalid_o,
    axi_arready_i,
    axi_rid_i,
    axi_rdata_i,
    axi_rresp_i,
    axi_rlast_i,
    axi_rvalid_i,
    axi_rready_o,
    reg_axi_cache_i,
    reg_axi_prot_i,
    jobq_desc_req_valid_i,
    dma_desc_req_ready_o,
    jobq_desc_req_addr_i,
    dma_desc_rsp_valid_o,
    dma_desc_rsp_data_o,
    dma_desc_rsp_err_o,
    jobq_snap_req_valid_i,
    dma_snap_req_ready_o,
    jobq_snap_req_addr_i,
    jobq_snap_req_beats_i,
    jobq_snap_req_buf_i,
    jobq_snap_req_snap_i,
    dma_snap_done_valid_o,
    dma_snap_done_buf_o,
    dma_snap_done_err_o,
    jobq_abort_i,
    prep_snap_rd_en_i,
    prep_snap_rd_addr_i,
    dma_snap_rd_data_o,
    res_rec_valid_i,
    dma_rec_ready_o,
    res_rec_addr_i,
    res_rec_data_i,
    dma_rec_done_valid_o,
    dma_rec_done_err_o
);

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  input wire clk;
  input wire rst_n;
  output wire [EJ_AXI_ID_W-1:0] axi_awid_o;
  output wire [EJ_ADDR_W-1:0] axi_awaddr_o;
  output wire [EJ_AXI_LEN_W-1:0] axi_awlen_o;
  output wire [2:0] axi_awsize_o;
  output wire [1:0] axi_awburst_o;
  output wire axi_awlock_o;
  output wire [3:0] axi_awcache_o;
  output wire [2:0] axi_awprot_o;
  output wire [3:0] axi_awqos_o;
  output wire axi_awvalid_o;
  input wire axi_awready_i;
  output wire [EJ_AXI_DATA_W-1:0] axi_wdata_o;
  output wire [EJ_AXI_STRB_W-1:0] axi_wstrb_o;
  output wire axi_wlast_o;
  output wire axi_wvalid_o;
  input wire axi_wready_i;
  // bid is not checked because one write id is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_AXI_ID_W-1:0] axi_bid_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] axi_bresp_i;
  input wire axi_bvalid_i;
  output wire axi_bready_o;
  output wire [EJ_AXI_ID_W-1:0] axi_arid_o;
  output wire [EJ_ADDR_W-1:0] axi_araddr_o;
  output wire [EJ_AXI_LEN_W-1:0] axi_arlen_o;
  output wire [2:0] axi_arsize_o;
  output wire [1:0] axi_arburst_o;
  output wire axi_arlock_o;
  output wire [3:0] axi_arcache_o;
  output wire [2:0] axi_arprot_o;
  output wire [3:0] axi_arqos_o;
  output wire axi_arvalid_o;
  input wire axi_arready_i;
  // rid is not checked because read data returns in issue order
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [EJ_AXI_ID_W-1:0] axi_rid_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [EJ_AXI_DATA_W-1:0] axi_rdata_i;
  input wire [1:0] axi_rresp_i;
  input wire axi_rlast_i;
  input wire axi_rvalid_i;
  output wire axi_rready_o;
  input wire [3:0] reg_axi_cache_i;
  input wire [2:0] reg_axi_prot_i;
  input wire jobq_desc_req_valid_i;
  output wire dma_desc_req_ready_o;
  input wire [EJ_ADDR_W-1:0] jobq_desc_req_addr_i;
  output wire dma_desc_rsp_valid_o;
  output wire [EJ_DESC_W-1:0] dma_desc_rsp_data_o;
  output wire dma_desc_rsp_err_o;
  input wire jobq_snap_req_valid_i;
  output wire dma_snap_req_ready_o;
  input wire [EJ_ADDR_W-1:0] jobq_snap_req_addr_i;
  input wire [EJ_SNAP_WORD_W+1-1:0] jobq_snap_req_beats_i;
  input wire jobq_snap_req_buf_i;
  input wire [EJ_SNAP_IDX_W-1:0] jobq_snap_req_snap_i;
  output wire dma_snap_done_valid_o;
  output wire dma_snap_done_buf_o;
  output wire dma_snap_done_err_o;
  input wire jobq_abort_i;
  input wire prep_snap_rd_en_i;
  input wire [EJ_SNAP_BUF_ADDR_W-1:0] prep_snap_rd_addr_i;
  output wire [EJ_AXI_DATA_W-1:0] dma_snap_rd_data_o;
  input wire res_rec_valid_i;
  output wire dma_rec_ready_o;
  input wire [EJ_ADDR_W-1:0] res_rec_addr_i;
  input wire [EJ_REC_W-1:0] res_rec_data_i;
  output wire dma_rec_done_valid_o;
  output wire dma_rec_done_err_o;

  localparam BEAT_LSB = 4;
  localparam PAGE_LSB = 12;
  localparam PAGE_BEAT_W = PAGE_LSB - BEAT_LSB;
  localparam BEATS_W = EJ_SNAP_WORD_W + 1;
  localparam SNAP_DEPTH = 2 * EJ_SNAPS_MAX * EJ_SNAP_BEATS_MAX;

  // read tracker entry, with the buffer word {snapshot, beat} of the burst's first beat
  localparam TRK_DESC = 0;
  localparam TRK_FINAL = 1;
  localparam TRK_BUF = 2;
  localparam TRK_BEAT_LSB = 3;
  localparam TRK_SNAP_LSB = TRK_BEAT_LSB + EJ_SNAP_WORD_W;
  localparam TRK_W = TRK_SNAP_LSB + EJ_SNAP_IDX_W;
  localparam TRK_ADDR_W = 3;
  localparam TRK_PTR_W = TRK_ADDR_W + 1;
  localparam TRK_CNT_W = TRK_ADDR_W + 1;

  localparam REC_BEAT_W = 2;
  localparam [REC_BEAT_W-1:0] REC_BEAT_LAST = {REC_BEAT_W{1'b1}};
  localparam [EJ_AXI_LEN_W-1:0] DESC_LEN = EJ_DESC_BEATS - 1;
  localparam [EJ_AXI_LEN_W-1:0] REC_LEN = EJ_REC_BEATS - 1;

  reg dma_live_q;

  reg ar_valid_q;
  reg [EJ_ADDR_W-1:0] ar_addr_q;
  reg [EJ_AXI_LEN_W-1:0] ar_len_q;
  reg [3:0] ar_cache_q;
  reg [2:0] ar_prot_q;

  reg split_valid_q;
  reg [EJ_ADDR_W-1:0] split_addr_q;
  reg [BEATS_W-1:0] split_beats_q;
  reg split_buf_q;
  reg [EJ_SNAP_IDX_W-1:0] split_snap_q;
  reg [EJ_SNAP_WORD_W-1:0] split_beat_q;

  reg [TRK_PTR_W-1:0] trk_wr_ptr_q;
  reg [TRK_PTR_W-1:0] trk_rd_ptr_q;
  reg [TRK_ADDR_W-1:0] trk_head_ptr_q;
  reg [TRK_CNT_W-1:0] trk_cnt_q;
  reg trk_head_valid_q;
  wire [TRK_W-1:0] trk_head;

  reg [EJ_SNAP_WORD_W-1:0] r_beat_q;
  reg r_valid_s1;
  reg [EJ_AXI_DATA_W-1:0] r_data_s1;
  reg r_err_s1;
  reg r_last_s1;
  reg r_desc_s1;
  reg r_final_s1;
  reg r_buf_s1;
  reg [EJ_SNAP_IDX_W-1:0] r_snap_s1;
  reg [EJ_SNAP_WORD_W-1:0] r_beat_s1;

  reg [EJ_AXI_DATA_W-1:0] desc_low_q;
  reg desc_err_q;
  reg snap_err_q;

  reg rec_busy_q;
  reg aw_valid_q;
  reg [EJ_ADDR_W-1:0] aw_addr_q;
  reg [3:0] aw_cache_q;
  reg [2:0] aw_prot_q;
  reg w_valid_q;
  reg w_last_q;
  reg [REC_BEAT_W-1:0] w_beat_q;
  reg [EJ_AXI_DATA_W-1:0] w_data_q;
  reg rec_done_valid_q;
  reg rec_done_err_q;

  // read request arbitration
  wire ar_room;
  wire split_take;
  wire desc_take;
  wire snap_take;
  wire ar_load;
  wire ar_done;

  assign ar_room = dma_live_q & ~ar_valid_q & ~trk_cnt_q[TRK_CNT_W-1];
  assign split_take = ar_room & split_valid_q;
  assign dma_desc_req_ready_o = ar_room & ~split_valid_q;
  assign dma_snap_req_ready_o = ar_room & ~split_valid_q & ~jobq_desc_req_valid_i;
  assign desc_take = dma_desc_req_ready_o & jobq_desc_req_valid_i;
  assign snap_take = dma_snap_req_ready_o & jobq_snap_req_valid_i;
  assign ar_load = split_take | desc_take | snap_take;
  assign ar_done = ar_valid_q & axi_arready_i;

  // snapshot split at the 4 KB page end
  wire [PAGE_BEAT_W-1:0] snap_page_beat;
  wire [PAGE_BEAT_W:0] snap_end;
  wire snap_cross;
  wire [BEATS_W-1:0] snap_first_beats;
  wire [BEATS_W-1:0] snap_beats;
  wire [EJ_ADDR_W-PAGE_LSB-1:0] snap_next_page;

  assign snap_page_beat = jobq_snap_req_addr_i[PAGE_LSB-1:BEAT_LSB];
  assign snap_end = {1'b0, snap_page_beat} + {{(PAGE_BEAT_W + 1 - BEATS_W) {1'b0}}, jobq_snap_req_beats_i};
  assign snap_cross = snap_end[PAGE_BEAT_W] & (|snap_end[PAGE_BEAT_W-1:0]);
  assign snap_first_beats = ~snap_page_beat[BEATS_W-1:0] + 1'b1;
  assign snap_beats = snap_cross ? snap_first_beats : jobq_snap_req_beats_i;
  assign snap_next_page = jobq_snap_req_addr_i[EJ_ADDR_W-1:PAGE_LSB] + 1'b1;

  reg [EJ_ADDR_W-1:0] ar_addr_d;
  reg [EJ_AXI_LEN_W-1:0] ar_len_d;
  reg [TRK_W-1:0] trk_entry_d;

  always @(*) begin
    ar_addr_d = jobq_snap_req_addr_i;
    ar_len_d = {{(EJ_AXI_LEN_W - BEATS_W) {1'b0}}, snap_beats - 1'b1};
    trk_entry_d = {
      jobq_snap_req_snap_i, {EJ_SNAP_WORD_W{1'b0}}, jobq_snap_req_buf_i, ~snap_cross, 1'b0
    };
    if (split_take) begin
      ar_addr_d = split_addr_q;
      ar_len_d = {{(EJ_AXI_LEN_W - BEATS_W) {1'b0}}, split_beats_q - 1'b1};
      trk_entry_d = {split_snap_q, split_beat_q, split_buf_q, 1'b1, 1'b0};
    end else if (desc_take) begin
      ar_addr_d = jobq_desc_req_addr_i;
      ar_len_d = DESC_LEN;
      trk_entry_d = {{(EJ_SNAP_IDX_W + EJ_SNAP_WORD_W) {1'b0}}, 1'b0, 1'b1, 1'b1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_live_q <= 1'b0;
    end else begin
      dma_live_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_done) begin
      ar_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_len_q <= {EJ_AXI_LEN_W{1'b0}};
    end else if (ar_load) begin
      ar_len_q <= ar_len_d;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_addr_q  <= ar_addr_d;
      ar_cache_q <= reg_axi_cache_i;
      ar_prot_q  <= reg_axi_prot_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (snap_take) begin
      split_valid_q <= snap_cross;
    end else if (split_take) begin
      split_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_beats_q <= {BEATS_W{1'b0}};
      split_buf_q   <= 1'b0;
      split_snap_q  <= {EJ_SNAP_IDX_W{1'b0}};
      split_beat_q  <= {EJ_SNAP_WORD_W{1'b0}};
    end else if (snap_take) begin
      split_beats_q <= snap_end[BEATS_W-1:0];
      split_buf_q   <= jobq_snap_req_buf_i;
      split_snap_q  <= jobq_snap_req_snap_i;
      split_beat_q  <= snap_first_beats[EJ_SNAP_WORD_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (snap_take) begin
      split_addr_q <= {snap_next_page, {PAGE_LSB{1'b0}}};
    end
  end

  // read tracker
  wire r_take;
  wire r_end;
  wire trk_load;

  assign axi_rready_o = trk_head_valid_q;
  assign r_take = axi_rvalid_i & trk_head_valid_q;
  assign r_end = r_take & axi_rlast_i;
  assign trk_load = (trk_rd_ptr_q != trk_wr_ptr_q) & (~trk_head_valid_q | r_end);

  // the head entry is read again while its burst arrives, so no held read data is used
  wire trk_rd_en = trk_load | trk_head_valid_q;
  wire [TRK_ADDR_W-1:0] trk_rd_addr = trk_load ? trk_rd_ptr_q[TRK_ADDR_W-1:0] : trk_head_ptr_q;

  ej_ram_1r1w #(
      .DEPTH (EJ_AXI_OUTSTANDING),
      .WIDTH (TRK_W),
      .ADDR_W(TRK_ADDR_W)
  ) u_trk_ram (
      .clk(clk),
      .rd_en_i(trk_rd_en),
      .rd_addr_i(trk_rd_addr),
      .rd_data_o(trk_head),
      .wr_en_i(ar_load),
      .wr_addr_i(trk_wr_ptr_q[TRK_ADDR_W-1:0]),
      .wr_mask_i({(TRK_W) {1'b1}}),
      .wr_data_i(trk_entry_d)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_wr_ptr_q <= {TRK_PTR_W{1'b0}};
      trk_rd_ptr_q <= {TRK_PTR_W{1'b0}};
      trk_head_ptr_q <= {TRK_ADDR_W{1'b0}};
      trk_cnt_q <= {TRK_CNT_W{1'b0}};
      trk_head_valid_q <= 1'b0;
    end else begin
      if (ar_load) begin
        trk_wr_ptr_q <= trk_wr_ptr_q + 1'b1;
      end
      if (trk_load) begin
        trk_rd_ptr_q   <= trk_rd_ptr_q + 1'b1;
        trk_head_ptr_q <= trk_rd_ptr_q[TRK_ADDR_W-1:0];
      end
      if (ar_load & ~r_end) begin
        trk_cnt_q <= trk_cnt_q + 1'b1;
      end else if (~ar_load & r_end) begin
        trk_cnt_q <= trk_cnt_q - 1'b1;
      end
      trk_head_valid_q <= trk_load | (trk_head_valid_q & ~r_end);
    end
  end

  // read data capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat_q   <= {EJ_SNAP_WORD_W{1'b0}};
      r_valid_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= r_take;
      if (r_end) begin
        r_beat_q <= {EJ_SNAP_WORD_W{1'b0}};
      end else if (r_take) begin
        r_beat_q <= r_beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_err_s1   <= 1'b0;
      r_last_s1  <= 1'b0;
      r_desc_s1  <= 1'b0;
      r_final_s1 <= 1'b0;
      r_buf_s1   <= 1'b0;
      r_snap_s1  <= {EJ_SNAP_IDX_W{1'b0}};
      r_beat_s1  <= {EJ_SNAP_WORD_W{1'b0}};
    end else if (r_take) begin
      r_err_s1   <= (axi_rresp_i == EJ_AXI_RESP_SLVERR) | (axi_rresp_i == EJ_AXI_RESP_DECERR);
      r_last_s1  <= axi_rlast_i;
      r_desc_s1  <= trk_head[TRK_DESC];
      r_final_s1 <= trk_head[TRK_FINAL];
      r_buf_s1   <= trk_head[TRK_BUF];
      r_snap_s1  <= trk_head[TRK_SNAP_LSB+:EJ_SNAP_IDX_W];
      r_beat_s1  <= trk_head[TRK_BEAT_LSB+:EJ_SNAP_WORD_W] + r_beat_q;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      r_data_s1 <= axi_rdata_i;
    end
  end

  // descriptor response
  wire desc_beat;
  wire snap_beat;

  assign desc_beat = r_valid_s1 & r_desc_s1;
  assign snap_beat = r_valid_s1 & ~r_desc_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_err_q <= 1'b0;
      snap_err_q <= 1'b0;
    end else begin
      if (desc_beat) begin
        desc_err_q <= ~r_last_s1 & (desc_err_q | r_err_s1);
      end
      if (snap_beat) begin
        snap_err_q <= ~(r_last_s1 & r_final_s1) & (snap_err_q | r_err_s1);
      end
    end
  end

  always @(posedge clk) begin
    if (desc_beat & ~r_last_s1) begin
      desc_low_q <= r_data_s1;
    end
  end

  assign dma_desc_rsp_valid_o = desc_beat & r_last_s1;
  assign dma_desc_rsp_data_o  = {r_data_s1, desc_low_q};
  assign dma_desc_rsp_err_o   = desc_err_q | r_err_s1;

  // snapshot buffers
  wire snap_wr_en;

  // beats that arrive during an abort drain are dropped, the done report still goes out
  assign snap_wr_en = snap_beat & ~jobq_abort_i;

  ej_ram_1r1w #(
      .DEPTH (SNAP_DEPTH),
      .WIDTH (EJ_AXI_DATA_W),
      .ADDR_W(EJ_SNAP_BUF_ADDR_W)
  ) u_snap_ram (
      .clk(clk),
      .rd_en_i(prep_snap_rd_en_i),
      .rd_addr_i(prep_snap_rd_addr_i),
      .rd_data_o(dma_snap_rd_data_o),
      .wr_en_i(snap_wr_en),
      .wr_addr_i({r_buf_s1, r_snap_s1, r_beat_s1}),
      .wr_mask_i({(EJ_AXI_DATA_W) {1'b1}}),
      .wr_data_i(r_data_s1)
  );

  assign dma_snap_done_valid_o = snap_beat & r_last_s1 & r_final_s1;
  assign dma_snap_done_buf_o = r_buf_s1;
  assign dma_snap_done_err_o = snap_err_q | r_err_s1;

  // read address channel
  assign axi_arid_o = EJ_AXI_RD_ID;
  assign axi_araddr_o = ar_addr_q;
  assign axi_arlen_o = ar_len_q;
  assign axi_arsize_o = EJ_AXI_SIZE_16B;
  assign axi_arburst_o = EJ_AXI_BURST_INCR;
  assign axi_arlock_o = 1'b0;
  assign axi_arcache_o = ar_cache_q;
  assign axi_arprot_o = ar_prot_q;
  assign axi_arqos_o = 4'd0;
  assign axi_arvalid_o = ar_valid_q;

  // record write
  wire rec_take;
  wire aw_done;
  wire w_done;
  wire b_done;

  assign dma_rec_ready_o = dma_live_q & ~rec_busy_q;
  assign rec_take = dma_rec_ready_o & res_rec_valid_i;
  assign aw_done = aw_valid_q & axi_awready_i;
  assign w_done = w_valid_q & axi_wready_i;
  assign b_done = rec_busy_q & axi_bvalid_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_busy_q <= 1'b0;
      rec_done_valid_q <= 1'b0;
    end else begin
      if (rec_take) begin
        rec_busy_q <= 1'b1;
      end else if (b_done) begin
        rec_busy_q <= 1'b0;
      end
      rec_done_valid_q <= b_done;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_done_err_q <= 1'b0;
    end else if (b_done) begin
      rec_done_err_q <= (axi_bresp_i == EJ_AXI_RESP_SLVERR) | (axi_bresp_i == EJ_AXI_RESP_DECERR);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (rec_take) begin
      aw_valid_q <= 1'b1;
    end else if (aw_done) begin
      aw_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rec_take) begin
      aw_addr_q  <= res_rec_addr_i;
      aw_cache_q <= reg_axi_cache_i;
      aw_prot_q  <= reg_axi_prot_i;
    end
  end

  // beats are taken from res_rec_data_i, which res holds until the done report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (rec_take) begin
      w_valid_q <= 1'b1;
      w_last_q  <= 1'b0;
    end else if (w_done) begin
      w_valid_q <= ~w_last_q;
      w_last_q  <= (w_beat_q + 1'b1) == REC_BEAT_LAST;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= {REC_BEAT_W{1'b0}};
    end else if (rec_take) begin
      w_beat_q <= {REC_BEAT_W{1'b0}};
    end else if (w_done) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  reg [EJ_AXI_DATA_W-1:0] w_next_data;

  always @(*) begin
    case (w_beat_q)
      2'd0: w_next_data = res_rec_data_i[2*EJ_AXI_DATA_W-1:EJ_AXI_DATA_W];
      2'd1: w_next_data = res_rec_data_i[3*EJ_AXI_DATA_W-1:2*EJ_AXI_DATA_W];
      default: w_next_data = res_rec_data_i[4*EJ_AXI_DATA_W-1:3*EJ_AXI_DATA_W];
    endcase
  end

  always @(posedge clk) begin
    if (rec_take) begin
      w_data_q <= res_rec_data_i[EJ_AXI_DATA_W-1:0];
    end else if (w_done & ~w_last_q) begin
      w_data_q <= w_next_data;
    end
  end

  assign axi_awid_o = EJ_AXI_WR_ID;
  assign axi_awaddr_o = aw_addr_q;
  assign axi_awlen_o = REC_LEN;
  assign axi_awsize_o = EJ_AXI_SIZE_16B;
  assign axi_awburst_o = EJ_AXI_BURST_INCR;
  assign axi_awlock_o = 1'b0;
  assign axi_awcache_o = aw_cache_q;
  assign axi_awprot_o = aw_prot_q;
  assign axi_awqos_o = 4'd0;
  assign axi_awvalid_o = aw_valid_q;

  assign axi_wdata_o = w_data_q;
  assign axi_wstrb_o = {EJ_AXI_STRB_W{1'b1}};
  assign axi_wlast_o = w_last_q;
  assign axi_wvalid_o = w_valid_q;

  assign axi_bready_o = rec_busy_q;

  assign dma_rec_done_valid_o = rec_done_valid_q;
  assign dma_rec_done_err_o = rec_done_err_q;

endmodule
