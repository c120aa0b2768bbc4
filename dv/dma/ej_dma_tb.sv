module ej_dma_tb;

  `include "ej_defs.vh"
  `include "ej_layout.vh"

  localparam longint unsigned DescRegion = 64'h12_3400_0000;
  localparam longint unsigned SnapRegion = 64'h45_6700_0000;
  localparam longint unsigned DescPages = 2;
  localparam longint unsigned SnapPages = 12;
  localparam longint unsigned PageBytes = 4096;
  localparam longint unsigned BeatBytes = 16;
  localparam logic [127:0] Poison = {4{32'hDEAD_BEEF}};

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  // bus
  logic [EJ_AXI_ID_W-1:0] awid;
  logic [EJ_ADDR_W-1:0] awaddr;
  logic [EJ_AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [EJ_AXI_DATA_W-1:0] wdata;
  logic [EJ_AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [EJ_AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [EJ_AXI_ID_W-1:0] arid;
  logic [EJ_ADDR_W-1:0] araddr;
  logic [EJ_AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [EJ_AXI_ID_W-1:0] rid;
  logic [EJ_AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // block side
  logic [3:0] axi_cache;
  logic [2:0] axi_prot;
  logic desc_req_valid;
  logic desc_req_ready;
  logic [EJ_ADDR_W-1:0] desc_req_addr;
  logic desc_rsp_valid;
  logic [EJ_DESC_W-1:0] desc_rsp_data;
  logic desc_rsp_err;
  logic snap_req_valid;
  logic snap_req_ready;
  logic [EJ_ADDR_W-1:0] snap_req_addr;
  logic [EJ_SNAP_WORD_W:0] snap_req_beats;
  logic snap_req_buf;
  logic [EJ_SNAP_IDX_W-1:0] snap_req_snap;
  logic snap_done_valid;
  logic snap_done_buf;
  logic snap_done_err;
  logic abort;
  logic snap_rd_en;
  logic [EJ_SNAP_BUF_ADDR_W-1:0] snap_rd_addr;
  logic [EJ_AXI_DATA_W-1:0] snap_rd_data;
  logic rec_valid;
  logic rec_ready;
  logic [EJ_ADDR_W-1:0] rec_addr;
  logic [EJ_REC_W-1:0] rec_data;
  logic rec_done_valid;
  logic rec_done_err;
  logic ctx_valid;
  logic ctx_ready;
  logic [EJ_CTX_W-1:0] ctx;
  logic [EJ_ADDR_W-1:0] res_base;
  logic [EJ_RING_SIZE_W-1:0] res_size;
  logic [EJ_RING_IDX_W-1:0] res_cons;
  logic ring_clear;
  logic [EJ_RING_IDX_W-1:0] res_prod;
  logic res_rec_done;
  logic res_wr_err;
  logic [EJ_RING_IDX_W-1:0] res_wr_err_index;

  ej_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .axi_awid_o(awid),
      .axi_awaddr_o(awaddr),
      .axi_awlen_o(awlen),
      .axi_awsize_o(awsize),
      .axi_awburst_o(awburst),
      .axi_awlock_o(awlock),
      .axi_awcache_o(awcache),
      .axi_awprot_o(awprot),
      .axi_awqos_o(awqos),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(awready),
      .axi_wdata_o(wdata),
      .axi_wstrb_o(wstrb),
      .axi_wlast_o(wlast),
      .axi_wvalid_o(wvalid),
      .axi_wready_i(wready),
      .axi_bid_i(bid),
      .axi_bresp_i(bresp),
      .axi_bvalid_i(bvalid),
      .axi_bready_o(bready),
      .axi_arid_o(arid),
      .axi_araddr_o(araddr),
      .axi_arlen_o(arlen),
      .axi_arsize_o(arsize),
      .axi_arburst_o(arburst),
      .axi_arlock_o(arlock),
      .axi_arcache_o(arcache),
      .axi_arprot_o(arprot),
      .axi_arqos_o(arqos),
      .axi_arvalid_o(arvalid),
      .axi_arready_i(arready),
      .axi_rid_i(rid),
      .axi_rdata_i(rdata),
      .axi_rresp_i(rresp),
      .axi_rlast_i(rlast),
      .axi_rvalid_i(rvalid),
      .axi_rready_o(rready),
      .reg_axi_cache_i(axi_cache),
      .reg_axi_prot_i(axi_prot),
      .jobq_desc_req_valid_i(desc_req_valid),
      .dma_desc_req_ready_o(desc_req_ready),
      .jobq_desc_req_addr_i(desc_req_addr),
      .dma_desc_rsp_valid_o(desc_rsp_valid),
      .dma_desc_rsp_data_o(desc_rsp_data),
      .dma_desc_rsp_err_o(desc_rsp_err),
      .jobq_snap_req_valid_i(snap_req_valid),
      .dma_snap_req_ready_o(snap_req_ready),
      .jobq_snap_req_addr_i(snap_req_addr),
      .jobq_snap_req_beats_i(snap_req_beats),
      .jobq_snap_req_buf_i(snap_req_buf),
      .jobq_snap_req_snap_i(snap_req_snap),
      .dma_snap_done_valid_o(snap_done_valid),
      .dma_snap_done_buf_o(snap_done_buf),
      .dma_snap_done_err_o(snap_done_err),
      .jobq_abort_i(abort),
      .prep_snap_rd_en_i(snap_rd_en),
      .prep_snap_rd_addr_i(snap_rd_addr),
      .dma_snap_rd_data_o(snap_rd_data),
      .res_rec_valid_i(rec_valid),
      .dma_rec_ready_o(rec_ready),
      .res_rec_addr_i(rec_addr),
      .res_rec_data_i(rec_data),
      .dma_rec_done_valid_o(rec_done_valid),
      .dma_rec_done_err_o(rec_done_err)
  );

  ej_res u_res (
      .clk(clk),
      .rst_n(rst_n),
      .spec_ctx_valid_i(ctx_valid),
      .res_ctx_ready_o(ctx_ready),
      .spec_ctx_i(ctx),
      .spec_ctx_hold_i(arm0_held(ctx)),
      .reg_res_base_i(res_base),
      .reg_res_size_i(res_size),
      .reg_res_cons_i(res_cons),
      .reg_ring_clear_i(ring_clear),
      .res_prod_o(res_prod),
      .res_rec_valid_o(rec_valid),
      .dma_rec_ready_i(rec_ready),
      .res_rec_addr_o(rec_addr),
      .res_rec_data_o(rec_data),
      .dma_rec_done_valid_i(rec_done_valid),
      .dma_rec_done_err_i(rec_done_err),
      .res_rec_done_o(res_rec_done),
      .res_wr_err_o(res_wr_err),
      .res_wr_err_index_o(res_wr_err_index)
  );

  ej_axi_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awlock(awlock),
      .awcache(awcache),
      .awprot(awprot),
      .awqos(awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arlock(arlock),
      .arcache(arcache),
      .arprot(arprot),
      .arqos(arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  // run state
  int errors = 0;
  int seed = 1;
  int run_id = 0;
  bit checking = 1'b0;
  bit abort_random = 1'b0;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0] resp;
  } fault_t;

  fault_t read_faults[$];

  function automatic void fail(string msg);
    errors++;
    $display("%t ERROR run %0d: %s", $time, run_id, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic [127:0] pattern(longint unsigned word, int unsigned salt);
    logic [127:0] value;
    for (int i = 0; i < 4; i++) value[32*i+:32] = 32'(word * 2654435761 + i * 40503 + salt * 7919);
    return value;
  endfunction

  function automatic void fill_memory(int unsigned salt);
    for (longint unsigned b = 0; b < DescPages * PageBytes; b += BeatBytes)
    u_mem.mem[(DescRegion+b)/BeatBytes] = pattern((DescRegion + b) / BeatBytes, salt);
    for (longint unsigned b = 0; b < SnapPages * PageBytes; b += BeatBytes)
    u_mem.mem[(SnapRegion+b)/BeatBytes] = pattern((SnapRegion + b) / BeatBytes, salt);
  endfunction

  function automatic bit read_faulted(longint unsigned addr);
    foreach (read_faults[i])
    if (addr >= read_faults[i].low && addr < read_faults[i].high) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [127:0] mem_word(longint unsigned addr);
    longint unsigned word = addr / BeatBytes;
    return u_mem.mem.exists(word) ? u_mem.mem[word] : '0;
  endfunction

  function automatic void install_read_faults();
    u_mem.clear_errors();
    foreach (read_faults[i])
    u_mem.add_error(read_faults[i].low, read_faults[i].high, read_faults[i].resp, 1'b1, 1'b0);
  endfunction

  function automatic void make_read_faults(int count);
    read_faults.delete();
    for (int i = 0; i < count; i++) begin
      fault_t fault;
      longint unsigned region = ($urandom % 2 == 1) ? DescRegion : SnapRegion;
      int unsigned pages = (region == DescRegion) ? DescPages : SnapPages;
      fault.low  = region + BeatBytes * ($urandom % (pages * PageBytes / BeatBytes));
      fault.high = fault.low + BeatBytes * rand_range(1, 3);
      fault.resp = ($urandom % 2 == 1) ? EJ_AXI_RESP_SLVERR : EJ_AXI_RESP_DECERR;
      read_faults.push_back(fault);
    end
    install_read_faults();
  endfunction

  // descriptor scoreboard
  typedef struct {
    logic [EJ_DESC_W-1:0] data;
    bit err;
  } desc_exp_t;

  desc_exp_t desc_expect[$];
  int desc_sent;
  int desc_seen;

  task automatic desc_driver(int count);
    for (int n = 0; n < count; n++) begin
      longint unsigned addr;
      desc_exp_t exp;
      // the first request of a run comes in the first cycle after reset
      if (n > 0) repeat (rand_range(0, 12)) @(negedge clk);
      addr = DescRegion + 32 * ($urandom % (DescPages * PageBytes / 32));
      exp.data = {mem_word(addr + 16), mem_word(addr)};
      exp.err = read_faulted(addr) || read_faulted(addr + 16);
      desc_req_valid = 1'b1;
      desc_req_addr = EJ_ADDR_W'(addr);
      desc_expect.push_back(exp);
      @(posedge clk);
      while (!desc_req_ready) @(posedge clk);
      desc_sent++;
      @(negedge clk);
      desc_req_valid = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && checking && desc_rsp_valid) begin
      desc_seen++;
      if (desc_expect.size() == 0) begin
        fail("descriptor response with none outstanding");
      end else begin
        automatic desc_exp_t exp = desc_expect.pop_front();
        if (desc_rsp_err !== exp.err)
          fail($sformatf("descriptor error %0d, expected %0d", desc_rsp_err, exp.err));
        else if (!exp.err && desc_rsp_data !== exp.data)
          fail($sformatf("descriptor data %h, expected %h", desc_rsp_data, exp.data));
      end
    end
  end

  // snapshot scoreboard
  typedef struct {
    longint unsigned addr;
    int beats;
    bit buffer;
    int snap;
    bit last;
    bit err;
  } snap_exp_t;

  typedef struct {
    int count;
    int beats;
    longint unsigned base;
    longint stride;
  } snap_plan_t;

  snap_exp_t snap_expect[$];
  snap_exp_t snap_route[$];
  snap_exp_t snap_check_queue[$];
  snap_plan_t snap_plans[$];

  // buffer words as the bus delivered them, and whether the word came from a beat
  // that was kept (fresh) or is an older word that a dropped beat left in place
  logic [127:0] shadow[2][EJ_SNAPS_MAX][EJ_SNAP_BEATS_MAX];
  bit shadow_known[2][EJ_SNAPS_MAX][EJ_SNAP_BEATS_MAX];
  bit shadow_fresh[2][EJ_SNAPS_MAX][EJ_SNAP_BEATS_MAX];
  bit buffer_busy[2];
  int snap_sent;
  int snap_seen;
  int snap_jobs;
  int snap_full_jobs;
  int snap_back_jobs;
  int snap_checked_words;
  int snap_kept_words;
  int snap_split;
  int snap_err_seen;
  int beats_dropped;

  // a job of count snapshots inside the snapshot region: a stride of one snapshot, of
  // one page (every snapshot then crosses 4 KB alike), or random, of either sign
  task automatic pick_layout(int count, int beats, output longint unsigned base,
                             output longint stride);
    longint span, low, high;
    case ($urandom % 4)
      0: stride = BeatBytes * beats;
      1: stride = PageBytes;
      2: stride = BeatBytes * rand_range(1, (SnapPages - 2) * PageBytes / BeatBytes / 8);
      default: stride = (count == 1 && $urandom % 2 == 1) ? 0 : BeatBytes * rand_range(1, 16);
    endcase
    if ($urandom % 2 == 1) stride = -stride;
    span = (count - 1) * ((stride < 0) ? -stride : stride);
    low = SnapRegion + ((stride < 0) ? span : 0);
    high = SnapRegion + SnapPages * PageBytes - PageBytes - BeatBytes * EJ_SNAP_BEATS_MAX -
        ((stride > 0) ? span : 0);
    if ($urandom % 3 == 0) begin
      longint first_page = (low + PageBytes - 1) / PageBytes;
      longint last_page = high / PageBytes - 1;
      base = PageBytes * (first_page + rand_range(0, last_page - first_page)) + PageBytes -
          BeatBytes * rand_range(1, beats);
    end else begin
      base = low + BeatBytes * rand_range(0, (high - low) / BeatBytes);
    end
  endtask

  task automatic snap_job(bit buffer, snap_plan_t plan);
    snap_jobs++;
    if (plan.count == EJ_SNAPS_MAX) snap_full_jobs++;
    if (plan.stride < 0) snap_back_jobs++;
    for (int n = 0; n < plan.count; n++) begin
      snap_exp_t exp;
      if (n > 0) repeat (rand_range(0, 2)) @(negedge clk);
      exp.addr = plan.base + n * plan.stride;
      exp.beats = plan.beats;
      exp.buffer = buffer;
      exp.snap = n;
      exp.last = n == plan.count - 1;
      exp.err = 1'b0;
      for (int b = 0; b < exp.beats; b++)
      if (read_faulted(exp.addr + BeatBytes * b)) exp.err = 1'b1;
      if ((exp.addr % PageBytes) + BeatBytes * exp.beats > PageBytes) snap_split++;
      snap_req_valid = 1'b1;
      snap_req_addr  = EJ_ADDR_W'(exp.addr);
      snap_req_beats = (EJ_SNAP_WORD_W + 1)'(exp.beats);
      snap_req_buf   = exp.buffer;
      snap_req_snap  = EJ_SNAP_IDX_W'(n);
      snap_expect.push_back(exp);
      snap_route.push_back(exp);
      @(posedge clk);
      while (!snap_req_ready) @(posedge clk);
      snap_sent++;
      @(negedge clk);
      snap_req_valid = 1'b0;
    end
  endtask

  // jobs in turn, each into a free buffer; planned jobs go first
  task automatic snap_driver(int count);
    for (int j = 0; j < count; j++) begin
      snap_plan_t plan;
      bit buffer;
      if (j > 0) repeat (rand_range(0, 16)) @(negedge clk);
      while (buffer_busy[0] && buffer_busy[1]) @(negedge clk);
      buffer = buffer_busy[0] ? 1'b1 : (buffer_busy[1] ? 1'b0 : 1'($urandom));
      buffer_busy[buffer] = 1'b1;
      if (snap_plans.size() != 0) begin
        plan = snap_plans.pop_front();
      end else begin
        plan.count = ($urandom % 3 == 0) ? EJ_SNAPS_MAX : rand_range(1, EJ_SNAPS_MAX);
        plan.beats = rand_range(1, EJ_SNAP_BEATS_MAX);
        pick_layout(plan.count, plan.beats, plan.base, plan.stride);
      end
      snap_job(buffer, plan);
    end
  endtask

  // every read burst in issue order; a snapshot beat is routed to its buffer word and
  // settles one cycle later, kept with the abort low in both cycles and dropped with it
  // high in both
  typedef struct {
    longint unsigned addr;
    bit snap;
  } burst_t;

  burst_t bursts[$];
  int burst_beat;
  int route_beat;
  bit beat_pend;
  bit beat_abort;
  logic [127:0] beat_data;
  bit beat_buffer;
  int beat_snap;
  int beat_word;
  int routed_snap;

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      burst_beat  = 0;
      route_beat  = 0;
      beat_pend   = 1'b0;
      routed_snap = -1;
    end else begin
      if (beat_pend) begin
        if (!beat_abort && !abort) begin
          shadow[beat_buffer][beat_snap][beat_word] = beat_data;
          shadow_known[beat_buffer][beat_snap][beat_word] = 1'b1;
          shadow_fresh[beat_buffer][beat_snap][beat_word] = 1'b1;
        end else if (beat_abort && abort) begin
          shadow_fresh[beat_buffer][beat_snap][beat_word] = 1'b0;
          beats_dropped++;
        end else begin
          shadow_known[beat_buffer][beat_snap][beat_word] = 1'b0;
        end
        beat_pend = 1'b0;
      end
      if (rvalid && rready) begin
        if (bursts.size() == 0) begin
          fail("read data with no burst issued");
        end else begin
          automatic longint unsigned addr = bursts[0].addr + BeatBytes * burst_beat;
          if (bursts[0].snap) begin
            if (snap_route.size() == 0) begin
              fail("snapshot beat with no snapshot requested");
            end else begin
              if (addr != snap_route[0].addr + BeatBytes * route_beat)
                fail($sformatf(
                     "beat from %h taken as beat %0d of snapshot %0d at %h",
                     addr,
                     route_beat,
                     snap_route[0].snap,
                     snap_route[0].addr
                     ));
              if (rdata !== (read_faulted(addr) ? Poison : mem_word(addr)))
                fail($sformatf("memory returned %h from %h", rdata, addr));
              beat_pend   = 1'b1;
              beat_abort  = abort;
              beat_data   = rdata;
              beat_buffer = snap_route[0].buffer;
              beat_snap   = snap_route[0].snap;
              beat_word   = route_beat;
              routed_snap = snap_route[0].snap;
              route_beat++;
              if (route_beat == snap_route[0].beats) begin
                void'(snap_route.pop_front());
                route_beat = 0;
              end
            end
          end
          burst_beat++;
          if (rlast) begin
            void'(bursts.pop_front());
            burst_beat = 0;
          end
        end
      end
      if (arvalid && arready) bursts.push_back('{longint'(araddr), longint'(araddr) >= SnapRegion});
    end
  end

  always @(posedge clk) begin
    if (rst_n && checking && snap_done_valid) begin
      snap_seen++;
      if (snap_expect.size() == 0) begin
        fail("snapshot done with none outstanding");
      end else begin
        automatic snap_exp_t exp = snap_expect.pop_front();
        if (snap_done_buf !== exp.buffer)
          fail($sformatf("snapshot done for buffer %0d, expected %0d", snap_done_buf, exp.buffer));
        if (snap_done_err !== exp.err)
          fail($sformatf(
               "snapshot %0d error %0d, expected %0d at %h",
               exp.snap,
               snap_done_err,
               exp.err,
               exp.addr
               ));
        if (snap_done_err) snap_err_seen++;
        snap_check_queue.push_back(exp);
      end
    end
  end

  // read back each finished snapshot through the prep port, words past its beats included
  task automatic snap_reader();
    forever begin
      snap_exp_t exp;
      while (snap_check_queue.size() == 0) @(negedge clk);
      exp = snap_check_queue.pop_front();
      repeat (rand_range(0, 4)) @(negedge clk);
      for (int w = 0; w < EJ_SNAP_BEATS_MAX; w++) begin
        @(negedge clk);
        snap_rd_en   = 1'b1;
        snap_rd_addr = {exp.buffer, EJ_SNAP_IDX_W'(exp.snap), EJ_SNAP_WORD_W'(w)};
        @(negedge clk);
        snap_rd_en = 1'b0;
        if (shadow_known[exp.buffer][exp.snap][w]) begin
          if (snap_rd_data !== shadow[exp.buffer][exp.snap][w])
            fail($sformatf(
                 "buffer %0d snapshot %0d word %0d is %h, expected %h (at %h, %0d beats)",
                 exp.buffer,
                 exp.snap,
                 w,
                 snap_rd_data,
                 shadow[exp.buffer][exp.snap][w],
                 exp.addr,
                 exp.beats
                 ));
          else if (w < exp.beats && shadow_fresh[exp.buffer][exp.snap][w]) snap_checked_words++;
          else if (w < exp.beats) snap_kept_words++;
        end
      end
      if (exp.last) buffer_busy[exp.buffer] = 1'b0;
    end
  endtask

  // abort windows
  task automatic aborter();
    forever begin
      repeat (rand_range(200, 1500)) @(negedge clk);
      if (abort_random) begin
        abort = 1'b1;
        repeat (rand_range(5, 150)) @(negedge clk);
        abort = 1'b0;
      end
    end
  endtask

  // record path
  typedef byte unsigned rec_bytes_t[64];

  typedef struct {
    rec_bytes_t bytes;
    int slot;
    bit fault;
  } rec_exp_t;

  rec_exp_t rec_expect[$];
  bit model_held;
  logic [EJ_CTX_W-1:0] model_arm0;
  int holds;
  int holds_ring_full;
  int holds_during_write;
  int records_two_d;
  int rec_sent;
  int rec_written;
  int rec_lost;
  int ring_prod;
  int ring_full_stalls;
  int fault_pct;

  // arm 0 of a 2-D job that ends OK without ZERO_SIGNAL is held and writes no record
  function automatic bit arm0_held(logic [EJ_CTX_W-1:0] c);
    return c[EJ_X_ALT_M_LSB+:EJ_M_W] != 0 && !c[EJ_X_ARM_LSB] && c[EJ_X_CODE_LSB+:3] == 3'd0 &&
        !c[EJ_X_FLAG_LSB+2];
  endfunction

  // record image from the record table of the interface specification, with the
  // held arm 0 (if any) for the x arm of a 2-D record
  function automatic rec_bytes_t format_record(logic [EJ_CTX_W-1:0] c, bit held,
                                               logic [EJ_CTX_W-1:0] arm0);
    rec_bytes_t r;
    logic [2:0] code = c[EJ_X_CODE_LSB+:3];
    int k = int'(c[EJ_X_K_LSB+:3]);
    logic [31:0] tag = c[EJ_X_TAG_LSB+:32];
    logic [31:0] noise = 32'(signed'(c[EJ_X_NOISE_LSB+:24]));
    logic [31:0] noise_x = held ? 32'(signed'(arm0[EJ_X_NOISE_LSB+:24])) : '0;
    bit two_d = c[EJ_X_ALT_M_LSB+:EJ_M_W] != 0;
    bit pairs = two_d && c[EJ_X_ARM_LSB];
    foreach (r[i]) r[i] = 8'h00;
    if (code == 3'd2) tag = {c[EJ_X_RING_LSB], 21'd0, c[EJ_X_INDEX_LSB+:10]};
    for (int i = 0; i < 4; i++) r[i] = tag[8*i+:8];
    r[4] = {5'd0, code};
    if (code != 3'd0) return r;
    r[4][6:4] = c[EJ_X_FLAG_LSB+:3];
    r[4][7] = two_d;
    r[5] = 8'(k);
    r[8] = c[EJ_X_SAT_LSB+:8];
    r[9] = c[EJ_X_SAT_LSB+8+:8];
    for (int n = 0; n < 4 && n < k; n++) begin
      logic [15:0] angle = c[EJ_X_ANGLE_LSB+16*n+:16];
      logic [15:0] peak = c[EJ_X_PEAKM_LSB+16*n+:16];
      r[16+2*n] = angle[7:0];
      r[17+2*n] = angle[15:8];
      r[24+2*n] = peak[7:0];
      r[25+2*n] = peak[15:8];
      r[32+n]   = c[EJ_X_PEAKE_LSB+8*n+:8];
    end
    r[38] = 8'(c[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W]);
    r[39] = 8'(c[EJ_X_QR2_LSB+:EJ_ESP_QR_W]);
    if (pairs && held && 8'(arm0[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W]) > r[38])
      r[38] = 8'(arm0[EJ_X_SWEEPS2_LSB+:EJ_SWEEP_W]);
    if (pairs && held && 8'(arm0[EJ_X_QR2_LSB+:EJ_ESP_QR_W]) > r[39])
      r[39] = 8'(arm0[EJ_X_QR2_LSB+:EJ_ESP_QR_W]);
    if (!pairs) begin
      r[6] = 8'(c[EJ_X_SWEEPS_LSB+:4]);
      r[7] = c[EJ_X_EXP_LSB+:8];
      for (int i = 0; i < 4; i++) r[12+i] = noise[8*i+:8];
      for (int n = 0; n < 4 && n < k; n++) begin
        logic [31:0] eig = 32'(signed'(c[EJ_X_EIG_LSB+24*n+:24]));
        for (int i = 0; i < 4; i++) r[40+4*n+i] = eig[8*i+:8];
      end
      return r;
    end

    // pairs: u, powers and y arm from arm 1, x arm and its flags from arm 0
    r[4][3] = c[EJ_X_WEAK_PAIR_LSB];
    if (held) begin
      r[4][4] = r[4][4] | arm0[EJ_X_FLAG_LSB];
      r[4][5] = r[4][5] | arm0[EJ_X_FLAG_LSB+1];
      r[6] = 8'(arm0[EJ_X_SWEEPS_LSB+:4]);
      r[7] = arm0[EJ_X_EXP_LSB+:8];
    end
    for (int i = 0; i < 4; i++) r[12+i] = noise_x[8*i+:8];
    r[36] = 8'(c[EJ_X_SWEEPS_LSB+:4]);
    r[37] = c[EJ_X_EXP_LSB+:8];
    for (int n = 0; n < 4 && n < k; n++) begin
      logic [15:0] angle_y = c[EJ_X_ANGLE_Y_LSB+16*n+:16];
      r[40+2*n] = angle_y[7:0];
      r[41+2*n] = angle_y[15:8];
    end
    for (int i = 0; i < 4; i++) r[48+i] = noise[8*i+:8];
    return r;
  endfunction

  // kind 0 is a 1-D job, kind 1 arm 0 of a 2-D job and kind 2 its arm 1; every other
  // field is random, so a 1-D record must ignore the 2-D ones
  function automatic logic [EJ_CTX_W-1:0] random_ctx(int kind = 0);
    logic [EJ_CTX_W-1:0] c;
    int pick = $urandom % 10;
    for (int i = 0; i < EJ_CTX_W; i += 32) c[i+:32] = $urandom;
    c[EJ_X_CODE_LSB+:3] = (pick < 6) ? 3'd0 : 3'(rand_range(1, 4));
    if (pick == 9) c[EJ_X_CODE_LSB+:3] = 3'd2;
    c[EJ_X_K_LSB+:3] = 3'(rand_range(0, 4));
    c[EJ_X_ARM_LSB] = kind == 2;
    c[EJ_X_ALT_M_LSB+:EJ_M_W] = (kind == 0) ? '0 : EJ_M_W'(rand_range(4, 16));
    if (kind == 0) c[EJ_X_ALT_L_LSB+:EJ_L_W] = '0;
    return c;
  endfunction

  // arm 0 of a 2-D job, held unless forced to end the job
  function automatic logic [EJ_CTX_W-1:0] arm0_ctx(bit ends);
    logic [EJ_CTX_W-1:0] c = random_ctx(1);
    if (!ends) begin
      c[EJ_X_CODE_LSB+:3] = 3'd0;
      c[EJ_X_FLAG_LSB+2]  = 1'b0;
    end else if (c[EJ_X_CODE_LSB+:3] == 3'd0) begin
      c[EJ_X_FLAG_LSB+2] = 1'b1;
    end
    return c;
  endfunction

  longint unsigned ring_base;

  function automatic longint unsigned slot_addr(int slot);
    return (ring_base & ~longint'(63)) + 64 * slot;
  endfunction

  task automatic send_ctx(logic [EJ_CTX_W-1:0] c, int gap);
    repeat (rand_range(0, gap)) @(negedge clk);
    ctx_valid = 1'b1;
    ctx = c;
    @(posedge clk);
    while (!ctx_ready) @(posedge clk);
    @(negedge clk);
    ctx_valid = 1'b0;
    ctx = random_ctx($urandom % 3);
  endtask

  // contexts in chain order: a 1-D job, or arm 0 of a 2-D job followed by its arm 1
  // unless arm 0 ended the job
  task automatic rec_driver(int count);
    for (int n = 0; n < count; n++) begin
      int gap = (n > 0) ? 30 : 0;
      if ($urandom % 3 == 0) begin
        send_ctx(random_ctx(0), gap);
      end else if ($urandom % 4 == 0) begin
        send_ctx(arm0_ctx(1'b1), gap);
      end else begin
        send_ctx(arm0_ctx(1'b0), gap);
        send_ctx(random_ctx(2), 4);
      end
    end
  endtask

  // done first, so a context taken in the same cycle sees the new producer index
  always @(posedge clk) begin
    if (rst_n && checking && res_rec_done) begin
      if (rec_expect.size() == 0) begin
        fail("record done with none outstanding");
      end else begin
        automatic rec_exp_t exp = rec_expect.pop_front();
        if (exp.fault) begin
          rec_lost++;
          install_read_faults();
          if (!res_wr_err) fail("record write error not reported");
          else if (int'(res_wr_err_index) != exp.slot)
            fail($sformatf("lost record index %0d, expected %0d", res_wr_err_index, exp.slot));
        end else begin
          rec_written++;
          if (res_wr_err) fail("record write error reported for an okay write");
          for (int i = 0; i < 64; i++) begin
            automatic byte unsigned got = u_mem.read_byte(slot_addr(exp.slot) + i);
            if (got != exp.bytes[i]) begin
              fail($sformatf(
                   "record slot %0d byte %0d is %h, expected %h", exp.slot, i, got, exp.bytes[i]));
              break;
            end
          end
          ring_prod = (ring_prod + 1) % int'(res_size);
        end
        if (int'(res_prod) != ring_prod)
          fail($sformatf("producer index %0d, expected %0d", res_prod, ring_prod));
      end
    end
    if (rst_n && checking && res_wr_err && !res_rec_done) fail("record write error without a done");
    if (rst_n && checking && rec_valid && rec_ready) begin
      if (rec_expect.size() == 0) fail("record request with no context");
      else if (longint'(rec_addr) != slot_addr(rec_expect[0].slot))
        fail($sformatf("record address %h, expected %h", rec_addr, slot_addr(rec_expect[0].slot)));
    end
    if (rst_n && checking && ctx_valid && ctx_ready && arm0_held(ctx)) begin
      if (model_held) fail("arm 0 taken while another is held");
      model_held = 1'b1;
      model_arm0 = ctx;
      holds++;
      if (((ring_prod + 1) % int'(res_size)) == int'(res_cons) || res_size == 0) holds_ring_full++;
      if (rec_expect.size() != 0) holds_during_write++;
    end else if (rst_n && checking && ctx_valid && ctx_ready) begin
      rec_exp_t exp;
      exp.bytes = format_record(ctx, model_held, model_arm0);
      exp.slot  = ring_prod;
      exp.fault = ($urandom % 100) < fault_pct;
      if (ctx[EJ_X_CODE_LSB+:3] == 3'd0 && ctx[EJ_X_ARM_LSB] && ctx[EJ_X_ALT_M_LSB+:EJ_M_W] != 0)
        records_two_d++;
      model_held = 1'b0;
      if (exp.fault)
        u_mem.add_error(slot_addr(exp.slot), slot_addr(exp.slot) + 64, EJ_AXI_RESP_SLVERR, 1'b0,
                        1'b1);
      rec_expect.push_back(exp);
      rec_sent++;
    end
    if (rst_n && checking && ctx_valid && !ctx_ready && ((ring_prod + 1) % int'(res_size)) == int'(res_cons))
      ring_full_stalls++;
  end

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checking) ctx_ready && !arm0_held(
      ctx
  ) |-> res_size != 0 && ((int'(res_prod) + 1) % int'(res_size)) != int'(res_cons))
  else fail("context taken while the result ring is full");

  // software consumes records now and then
  task automatic consumer();
    forever begin
      int pending;
      repeat (rand_range(1, 120)) @(negedge clk);
      pending = (int'(res_prod) - int'(res_cons) + int'(res_size)) % int'(res_size);
      if (pending > 0)
        res_cons = EJ_RING_IDX_W'((int'(res_cons) + rand_range(1, pending)) % int'(res_size));
    end
  endtask

  // every valid and ready is low in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(arvalid || awvalid || wvalid || rready || bready ||
      desc_req_ready || snap_req_ready || rec_ready || desc_rsp_valid || snap_done_valid ||
      rec_done_valid || ctx_ready || rec_valid || res_rec_done || res_wr_err))
  else fail("valid or ready high in reset");

  a_ar_attr :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arcache == axi_cache && arprot == axi_prot && arid == EJ_AXI_RD_ID && arqos == 0 && arlen < 8)
  else fail("read address attributes");

  a_aw_attr :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awcache == axi_cache && awprot == axi_prot && awid == EJ_AXI_WR_ID && awqos == 0 && awaddr[5:0] == 0)
  else fail("write address attributes");

  // outstanding reads, for the summary
  int reads_open;
  int reads_open_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= 0;
    end else begin
      reads_open <= reads_open + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      if (reads_open > reads_open_max) reads_open_max <= reads_open;
    end
  end

  // reads of both kinds in flight, and write data ahead of its address
  bit read_kinds[$];
  int mixed_reads;
  int w_before_aw;
  bit aw_done_seen;
  bit w_done_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kinds.delete();
      aw_done_seen = 1'b0;
      w_done_seen  = 1'b0;
    end else begin
      if (arvalid && arready) read_kinds.push_back(longint'(araddr) < SnapRegion);
      if (rvalid && rready && rlast) void'(read_kinds.pop_front());
      if (1 inside {read_kinds} && 0 inside {read_kinds}) mixed_reads++;
      if (rec_valid && rec_ready) begin
        aw_done_seen = 1'b0;
        w_done_seen  = 1'b0;
      end else begin
        if (wvalid && wready && !w_done_seen && !aw_done_seen && !(awvalid && awready))
          w_before_aw++;
        if (wvalid && wready) w_done_seen = 1'b1;
        if (awvalid && awready) aw_done_seen = 1'b1;
      end
    end
  end

  task automatic idle_inputs();
    desc_req_valid = 1'b0;
    desc_req_addr = '0;
    snap_req_valid = 1'b0;
    snap_req_addr = '0;
    snap_req_beats = '0;
    snap_req_buf = 1'b0;
    snap_req_snap = '0;
    snap_rd_en = 1'b0;
    snap_rd_addr = '0;
    ctx_valid = 1'b0;
    ctx = '0;
    ring_clear = 1'b0;
    abort = 1'b0;
  endtask

  task automatic clear_scoreboards();
    desc_expect.delete();
    snap_expect.delete();
    snap_route.delete();
    snap_check_queue.delete();
    snap_plans.delete();
    rec_expect.delete();
    model_held = 1'b0;
    buffer_busy[0] = 1'b0;
    buffer_busy[1] = 1'b0;
    foreach (shadow_known[b, n, w]) shadow_known[b][n][w] = 1'b0;
    ring_prod = 0;
  endtask

  // reset with the memory, then a request in the first cycle after it
  task automatic do_reset(int cycles);
    @(negedge clk);
    checking = 1'b0;
    rst_n = 1'b0;
    idle_inputs();
    clear_scoreboards();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
  endtask

  task automatic configure();
    axi_cache = 4'($urandom);
    axi_prot = 3'($urandom);
    ring_base = {$urandom, $urandom} & 64'h0F_FFFF_FFFF | 64'h80_0000_0000;
    res_base = EJ_ADDR_W'(ring_base);
    res_size = ($urandom % 2 == 1) ? EJ_RING_SIZE_W'(rand_range(2, 5)) :
        EJ_RING_SIZE_W'(rand_range(6, 1024));
    res_cons = '0;
    fault_pct = ($urandom % 2 == 1) ? 10 : 0;
    abort_random = ($urandom % 3) == 0;
    make_read_faults(rand_range(0, 6));
    u_mem.set_waits($urandom, rand_range(0, 60), rand_range(0, 20));
  endtask

  task automatic traffic(int n_desc, int n_snap, int n_rec, int limit);
    fork
      begin
        fork
          desc_driver(n_desc);
          snap_driver(n_snap);
          rec_driver(n_rec);
        join
        // drain
        while (desc_expect.size() != 0 || snap_expect.size() != 0 || snap_check_queue.size() != 0 ||
               buffer_busy[0] || buffer_busy[1] || rec_expect.size() != 0)
        @(negedge clk);
      end
      snap_reader();
      aborter();
      consumer();
      begin
        repeat (limit) @(negedge clk);
        fail($sformatf(
             "run timed out: %0d descriptors, %0d snapshots, %0d records open",
             desc_expect.size(),
             snap_expect.size(),
             rec_expect.size()
             ));
      end
    join_any
    disable fork;
    abort = 1'b0;
    snap_rd_en = 1'b0;
  endtask

  task automatic mid_traffic_reset(int cycles);
    fork
      begin
        fork
          desc_driver(1000);
          snap_driver(1000);
          rec_driver(1000);
          snap_reader();
          consumer();
        join
      end
      repeat (cycles) @(negedge clk);
    join_any
    disable fork;
    checking = 1'b0;
    rst_n = 1'b0;
  endtask

  // abort held across whole snapshots: the buffer keeps its words, descriptors still arrive
  task automatic abort_drain_case();
    abort_random = 1'b0;
    traffic(4, 6, 2, 20000);
    @(negedge clk);
    abort = 1'b1;
    fork
      begin
        fork
          desc_driver(4);
          snap_driver(4);
        join
        while (desc_expect.size() != 0 || snap_expect.size() != 0 || snap_check_queue.size() != 0 ||
               buffer_busy[0] || buffer_busy[1])
        @(negedge clk);
      end
      snap_reader();
    join_any
    disable fork;
    @(negedge clk);
    abort = 1'b0;
  endtask

  // SLVERR on the first beat of snapshot 0 and DECERR on the last beat of the last
  // snapshot, each alone in its job; the other snapshots and every burst still arrive
  task automatic error_edges_case();
    snap_plan_t first, last;
    fault_t fault;
    int errors_before;
    abort_random = 1'b0;
    read_faults.delete();
    first.count = rand_range(1, EJ_SNAPS_MAX);
    first.beats = rand_range(1, EJ_SNAP_BEATS_MAX);
    pick_layout(first.count, first.beats, first.base, first.stride);
    fault.low  = first.base;
    fault.high = fault.low + BeatBytes;
    fault.resp = EJ_AXI_RESP_SLVERR;
    read_faults.push_back(fault);
    do begin
      last.count = rand_range(2, EJ_SNAPS_MAX);
      last.beats = rand_range(1, EJ_SNAP_BEATS_MAX);
      pick_layout(last.count, last.beats, last.base, last.stride);
      fault.low = last.base + (last.count - 1) * last.stride + BeatBytes * (last.beats - 1);
    end while (fault.low >= first.base - BeatBytes * EJ_SNAP_BEATS_MAX &&
               fault.low < first.base + BeatBytes * EJ_SNAP_BEATS_MAX);
    fault.high = fault.low + BeatBytes;
    fault.resp = EJ_AXI_RESP_DECERR;
    read_faults.push_back(fault);
    install_read_faults();
    snap_plans.push_back(first);
    snap_plans.push_back(last);
    errors_before = snap_err_seen;
    traffic(2, 2, 2, 20000);
    if (snap_err_seen - errors_before < 2)
      fail($sformatf("%0d snapshot errors for two faulted snapshots", snap_err_seen - errors_before
           ));
    make_read_faults(0);
  endtask

  // abort raised on the first beat of snapshot k of a job of eight and held to its end:
  // the later snapshots are drained and leave the buffer as it was
  task automatic abort_snapshot_case(int k);
    snap_plan_t plan;
    int dropped_before;
    abort_random = 1'b0;
    plan.count   = EJ_SNAPS_MAX;
    plan.beats   = rand_range(1, EJ_SNAP_BEATS_MAX);
    pick_layout(plan.count, plan.beats, plan.base, plan.stride);
    snap_plans.push_back(plan);
    dropped_before = beats_dropped;
    fork
      begin
        fork
          snap_driver(1);
          desc_driver(2);
        join
        while (desc_expect.size() != 0 || snap_expect.size() != 0 ||
               snap_check_queue.size() != 0 || buffer_busy[0] || buffer_busy[1])
        @(negedge clk);
      end
      snap_reader();
      begin
        while (routed_snap != k) @(negedge clk);
        abort = 1'b1;
        while (snap_expect.size() != 0) @(negedge clk);
        @(negedge clk);
        abort = 1'b0;
        forever @(negedge clk);
      end
      begin
        repeat (20000) @(negedge clk);
        fail($sformatf("abort at snapshot %0d timed out", k));
      end
    join_any
    disable fork;
    abort = 1'b0;
    snap_rd_en = 1'b0;
    if (beats_dropped - dropped_before < (EJ_SNAPS_MAX - 1 - k) * plan.beats)
      fail($sformatf("abort at snapshot %0d dropped %0d beats", k, beats_dropped - dropped_before));
  endtask

  // offers a context for some cycles and withdraws it if it was not taken
  task automatic offer_ctx(logic [EJ_CTX_W-1:0] c, int cycles, output bit taken);
    ctx_valid = 1'b1;
    ctx = c;
    taken = 1'b0;
    for (int i = 0; i < cycles && !taken; i++) begin
      @(posedge clk);
      taken = ctx_ready;
    end
    @(negedge clk);
    ctx_valid = 1'b0;
  endtask

  // with the result ring full: arm 0 is taken at once, a second arm 0 waits while one is
  // held, and arm 1 waits for ring space and then writes the 2-D record
  task automatic hold_full_case();
    bit taken;
    int full_before;
    abort_random = 1'b0;
    fork
      begin
        for (int n = 0; n < int'(res_size) - 1; n++) send_ctx(random_ctx(0), 3);
        while (rec_expect.size() != 0) @(negedge clk);
        offer_ctx(random_ctx(0), 40, taken);
        if (taken) fail("1-D context taken with the result ring full");
        full_before = holds_ring_full;
        offer_ctx(arm0_ctx(1'b0), 4, taken);
        if (!taken || holds_ring_full != full_before + 1)
          fail("arm 0 not taken at once with the result ring full");
        offer_ctx(arm0_ctx(1'b0), 40, taken);
        if (taken) fail("second arm 0 taken while one is held");
        offer_ctx(random_ctx(2), 40, taken);
        if (taken) fail("arm 1 taken with the result ring full");
        res_cons = res_prod;
        fork
          consumer();
        join_none
        send_ctx(random_ctx(2), 0);
        send_ctx(random_ctx(0), 10);
        send_ctx(arm0_ctx(1'b0), 10);
        send_ctx(random_ctx(2), 10);
        while (rec_expect.size() != 0) @(negedge clk);
      end
      begin
        repeat (20000) @(negedge clk);
        fail("held arm 0 case timed out");
      end
    join_any
    disable fork;
  endtask

  // 31-channel snapshots (L = LY = 16, eight beats) across a 4 KB boundary and ending
  // at the top of the 40-bit space
  task automatic two_d_snapshot_case();
    snap_plan_t plan;
    longint unsigned top = 64'h100_0000_0000;
    abort_random = 1'b0;
    for (longint unsigned b = top - 2 * PageBytes; b < top; b += BeatBytes)
      u_mem.mem[b/BeatBytes] = pattern(b / BeatBytes, 77);
    plan.count  = 2;
    plan.beats  = 8;
    plan.base   = SnapRegion + 3 * PageBytes - 3 * BeatBytes;
    plan.stride = PageBytes;
    snap_plans.push_back(plan);
    plan.count  = 1;
    plan.beats  = 8;
    plan.base   = top - 8 * BeatBytes;
    plan.stride = 0;
    snap_plans.push_back(plan);
    plan.count  = 2;
    plan.beats  = 7;
    plan.base   = top - 7 * BeatBytes;
    plan.stride = -PageBytes;
    snap_plans.push_back(plan);
    traffic(2, 3, 4, 40000);
  endtask

  initial begin
    automatic int runs = 30;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("runs=%d", runs));
    void'($urandom(seed));
    rst_n = 1'b0;
    idle_inputs();
    axi_cache = '0;
    axi_prot  = '0;
    res_base  = '0;
    res_size  = '0;
    res_cons  = '0;
    ring_base = 0;
    repeat (3) @(negedge clk);

    for (run_id = 0; run_id < runs; run_id++) begin
      checking = 1'b0;
      configure();
      fill_memory(run_id);
      do_reset(rand_range(2, 5));
      if (run_id % 4 == 3) begin
        abort_drain_case();
      end else if (run_id % 4 == 1) begin
        error_edges_case();
      end else begin
        traffic(rand_range(10, 40), rand_range(10, 40), rand_range(10, 40), 200000);
      end
      $display(
          "run %0d: desc %0d/%0d snap %0d/%0d in %0d jobs, records %0d written %0d lost, full stalls %0d, words checked %0d kept %0d, split %0d, errors %0d, reads open max %0d",
          run_id, desc_seen, desc_sent, snap_seen, snap_sent, snap_jobs, rec_written, rec_lost,
          ring_full_stalls, snap_checked_words, snap_kept_words, snap_split, snap_err_seen,
          reads_open_max);

      // mid-traffic reset, then a clean run starts in the first cycle after it
      if (run_id % 3 == 1) mid_traffic_reset(rand_range(50, 800));
    end

    // abort during each snapshot of a job
    for (int k = 0; k < EJ_SNAPS_MAX; k++) begin
      checking = 1'b0;
      configure();
      make_read_faults(0);
      fill_memory(runs + k);
      do_reset(2);
      abort_snapshot_case(k);
    end

    // the held arm 0 with the result ring full, and 2-D snapshot lengths
    for (int n = 0; n < 4; n++) begin
      checking = 1'b0;
      configure();
      fault_pct = 0;
      make_read_faults(0);
      res_size = EJ_RING_SIZE_W'(rand_range(2, 6));
      fill_memory(runs + EJ_SNAPS_MAX + n);
      do_reset(2);
      hold_full_case();
      two_d_snapshot_case();
    end

    // ring of size 0 never takes a record, but takes an arm 0 to hold
    do_reset(2);
    res_size = '0;
    ctx_valid = 1'b1;
    ctx = random_ctx(0);
    repeat (20) @(negedge clk);
    if (ctx_ready || rec_valid) fail("record taken with a result ring of size 0");
    ctx_valid = 1'b0;
    begin
      bit taken;
      offer_ctx(arm0_ctx(1'b0), 4, taken);
      if (!taken) fail("arm 0 not taken with a result ring of size 0");
    end

    // ring clear returns the producer index to zero
    checking = 1'b0;
    configure();
    fault_pct = 0;
    do_reset(2);
    traffic(0, 0, 3, 20000);
    @(negedge clk);
    ring_clear = 1'b1;
    @(negedge clk);
    ring_clear = 1'b0;
    if (res_prod != 0) fail("producer index not cleared");

    if (rec_written == 0 || rec_lost == 0 || snap_checked_words == 0 || snap_kept_words == 0 ||
        snap_split == 0 || ring_full_stalls == 0 || reads_open_max < 8 || mixed_reads == 0 ||
        w_before_aw == 0 || snap_full_jobs == 0 || snap_back_jobs == 0 || snap_err_seen == 0 ||
        holds_ring_full == 0 || holds_during_write == 0 || records_two_d == 0)
      fail($sformatf(
           "coverage hole: written %0d lost %0d checked %0d kept %0d split %0d full %0d open %0d mixed %0d w first %0d eight %0d back %0d errors %0d",
           rec_written,
           rec_lost,
           snap_checked_words,
           snap_kept_words,
           snap_split,
           ring_full_stalls,
           reads_open_max,
           mixed_reads,
           w_before_aw,
           snap_full_jobs,
           snap_back_jobs,
           snap_err_seen
           ));
    $display("mixed reads %0d, write data before address %0d", mixed_reads, w_before_aw);
    $display("arm 0 held %0d, with the ring full %0d, beside a record write %0d, 2-D records %0d",
             holds, holds_ring_full, holds_during_write, records_two_d);
    if (errors == 0) $display("PASS ej_dma_tb seed %0d", seed);
    else $display("FAIL ej_dma_tb seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
