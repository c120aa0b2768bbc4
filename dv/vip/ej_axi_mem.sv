module ej_axi_mem #(
    parameter int ADDR_W = 40,
    parameter int DATA_W = 128,
    parameter int ID_W = 4,
    parameter int SIZE_LOG2 = 4,
    parameter int RD_LEN_MAX = 7,
    parameter int WR_LEN = 3,
    parameter int RD_OUTSTANDING = 8,
    parameter int QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awlock,
    input  logic [       3:0] awcache,
    input  logic [       2:0] awprot,
    input  logic [       3:0] awqos,
    input  logic              awvalid,
    output logic              awready,

    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,

    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    output logic            bvalid,
    input  logic            bready,

    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arlock,
    input  logic [       3:0] arcache,
    input  logic [       2:0] arprot,
    input  logic [       3:0] arqos,
    input  logic              arvalid,
    output logic              arready,

    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  localparam int BeatBytes = DATA_W / 8;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [DATA_W-1:0] Poison = {(DATA_W / 32) {32'hDEAD_BEEF}};

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    logic [ID_W-1:0] id;
    longint unsigned cycle;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [DATA_W/8-1:0] strb;
    logic last;
  } wbeat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } bresp_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0] resp;
    bit on_read;
    bit on_write;
    int unsigned remaining;
  } fault_t;

  // storage, one entry per beat-sized word
  logic [DATA_W-1:0] mem[longint unsigned];

  burst_t rd_queue[$];
  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  bresp_t b_queue[$];
  fault_t faults[$];
  burst_t ar_log[$];
  burst_t aw_log[$];
  int unsigned rd_next;
  longint unsigned cycle;

  // wait pattern
  int unsigned rng_state = 32'h1;
  int unsigned stall_pct = 0;
  int unsigned b_delay_max = 0;

  // statistics
  int unsigned rd_bursts;
  int unsigned wr_bursts;
  int unsigned rd_error_beats;
  int unsigned wr_error_bursts;

  function automatic int unsigned next_rand();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit willing();
    if (stall_pct == 0) return 1'b1;
    return (next_rand() % 100) >= stall_pct;
  endfunction

  function automatic void set_waits(int unsigned seed, int unsigned pct, int unsigned delay_max);
    rng_state   = (seed == 0) ? 32'h1 : seed;
    stall_pct   = pct;
    b_delay_max = delay_max;
  endfunction

  // backdoor access
  function automatic void write_byte(longint unsigned addr, byte unsigned value);
    longint unsigned word = addr / BeatBytes;
    int unsigned lane = int'(addr % BeatBytes);
    logic [DATA_W-1:0] data = mem.exists(word) ? mem[word] : '0;
    data[8*lane+:8] = value;
    mem[word] = data;
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr);
    longint unsigned word = addr / BeatBytes;
    int unsigned lane = int'(addr % BeatBytes);
    if (!mem.exists(word)) return 8'h00;
    return mem[word][8*lane+:8];
  endfunction

  function automatic void write_word(longint unsigned addr, logic [31:0] value);
    for (int i = 0; i < 4; i++) write_byte(addr + i, value[8*i+:8]);
  endfunction

  function automatic logic [31:0] read_word(longint unsigned addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = read_byte(addr + i);
    return value;
  endfunction

  function automatic void fill(longint unsigned addr, int unsigned count, byte unsigned value);
    for (int unsigned i = 0; i < count; i++) write_byte(addr + i, value);
  endfunction

  // error injection, a hit count of 0 keeps the range for good
  function automatic void add_error(longint unsigned low, longint unsigned high, logic [1:0] resp,
                                    bit on_read, bit on_write, int unsigned hits = 0);
    fault_t fault;
    fault.low = low;
    fault.high = high;
    fault.resp = resp;
    fault.on_read = on_read;
    fault.on_write = on_write;
    fault.remaining = hits;
    faults.push_back(fault);
  endfunction

  function automatic void clear_errors();
    faults.delete();
  endfunction

  function automatic int fault_match(longint unsigned addr, bit is_read);
    foreach (faults[i]) begin
      if (addr >= faults[i].low && addr < faults[i].high &&
          (is_read ? faults[i].on_read : faults[i].on_write))
        return i;
    end
    return -1;
  endfunction

  function automatic logic [1:0] fault_take(int index);
    logic [1:0] resp;
    if (index < 0) return RespOkay;
    resp = faults[index].resp;
    if (faults[index].remaining == 1) faults.delete(index);
    else if (faults[index].remaining > 1) faults[index].remaining--;
    return resp;
  endfunction

  // burst logs
  function automatic void clear_logs();
    ar_log.delete();
    aw_log.delete();
  endfunction

  function automatic int unsigned ar_count();
    return ar_log.size();
  endfunction

  function automatic longint unsigned ar_addr(int unsigned n);
    return ar_log[n].addr;
  endfunction

  function automatic int unsigned ar_len(int unsigned n);
    return ar_log[n].len;
  endfunction

  function automatic int unsigned aw_count();
    return aw_log.size();
  endfunction

  function automatic longint unsigned aw_addr(int unsigned n);
    return aw_log[n].addr;
  endfunction

  function automatic longint unsigned aw_cycle(int unsigned n);
    return aw_log[n].cycle;
  endfunction

  function automatic longint unsigned ar_cycle(int unsigned n);
    return ar_log[n].cycle;
  endfunction

  function automatic int unsigned rd_pending();
    return rd_queue.size();
  endfunction

  function automatic int unsigned wr_pending();
    return aw_queue.size() + b_queue.size();
  endfunction

  // write burst completion
  function automatic void finish_write();
    burst_t burst;
    bresp_t response;
    int last_at = -1;
    int hit = -1;
    logic [1:0] resp;

    foreach (w_queue[i]) begin
      if (w_queue[i].last) begin
        last_at = i;
        break;
      end
    end
    if (last_at < 0) begin
      a_wlast_missing :
      assert (aw_queue.size() == 0 || w_queue.size() <= aw_queue[0].len + 1)
      else $error("ej_axi_mem: no WLAST after %0d beats", w_queue.size());
      return;
    end
    if (aw_queue.size() == 0) return;

    burst = aw_queue.pop_front();
    a_wlast_beat :
    assert (last_at == int'(burst.len))
    else $error("ej_axi_mem: WLAST on beat %0d of a %0d-beat burst", last_at, burst.len + 1);

    for (int beat = 0; beat <= last_at && hit < 0; beat++)
    hit = fault_match(burst.addr + beat * BeatBytes, 1'b0);
    resp = fault_take(hit);
    if (resp == RespOkay) begin
      for (int beat = 0; beat <= last_at; beat++) begin
        for (int lane = 0; lane < BeatBytes; lane++) begin
          if (w_queue[beat].strb[lane])
            write_byte(burst.addr + beat * BeatBytes + lane, w_queue[beat].data[8*lane+:8]);
        end
      end
    end else begin
      wr_error_bursts++;
    end
    for (int beat = 0; beat <= last_at; beat++) void'(w_queue.pop_front());

    response.id   = burst.id;
    response.resp = resp;
    response.due  = cycle + ((b_delay_max == 0) ? 0 : (next_rand() % (b_delay_max + 1)));
    b_queue.push_back(response);
    wr_bursts++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      rd_next <= 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= RespOkay;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= RespOkay;
      rlast <= 1'b0;
    end else begin
      cycle++;

      // address and data acceptance
      if (arvalid && arready) begin
        burst_t burst;
        burst.addr = longint'(araddr);
        burst.len = arlen;
        burst.id = arid;
        burst.cycle = cycle;
        rd_queue.push_back(burst);
        ar_log.push_back(burst);
        a_rd_outstanding :
        assert (rd_queue.size() <= RD_OUTSTANDING)
        else $error("ej_axi_mem: %0d reads outstanding", rd_queue.size());
      end
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr = longint'(awaddr);
        burst.len = awlen;
        burst.id = awid;
        burst.cycle = cycle;
        aw_queue.push_back(burst);
        aw_log.push_back(burst);
      end
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
      end
      finish_write();

      // read data, one beat at a time in request order
      if (rvalid && rready) begin
        if (rlast) begin
          void'(rd_queue.pop_front());
          rd_bursts++;
        end
      end
      if (!rvalid || rready) begin
        int unsigned next;
        longint unsigned addr;
        longint unsigned word;
        logic [1:0] resp;
        next = rd_next;
        if (rd_queue.size() > 0 && willing()) begin
          addr = rd_queue[0].addr + next * BeatBytes;
          word = addr / BeatBytes;
          resp = fault_take(fault_match(addr, 1'b1));
          rvalid <= 1'b1;
          rid <= rd_queue[0].id;
          rresp <= resp;
          rdata <= (resp != RespOkay) ? Poison : (mem.exists(word) ? mem[word] : '0);
          rlast <= (next == rd_queue[0].len);
          rd_next <= (next == rd_queue[0].len) ? 0 : next + 1;
          if (resp != RespOkay) rd_error_beats++;
        end else begin
          rvalid  <= 1'b0;
          rlast   <= 1'b0;
          rd_next <= next;
        end
      end

      // write response after its delay
      if (bvalid && bready) void'(b_queue.pop_front());
      if (!bvalid || bready) begin
        if (b_queue.size() > 0 && b_queue[0].due <= cycle && willing()) begin
          bvalid <= 1'b1;
          bid <= b_queue[0].id;
          bresp <= b_queue[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // ready for the next cycle
      arready <= (rd_queue.size() < QUEUE_DEPTH) && willing();
      awready <= (aw_queue.size() < QUEUE_DEPTH) && willing();
      wready  <= (w_queue.size() < QUEUE_DEPTH * (WR_LEN + 1)) && willing();
    end
  end

  // handshake rules on the master's channels
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else $error("ej_axi_mem: ARVALID dropped before ARREADY");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("ej_axi_mem: AR payload changed while waiting");
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else $error("ej_axi_mem: AWVALID dropped before AWREADY");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("ej_axi_mem: AW payload changed while waiting");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else $error("ej_axi_mem: WVALID dropped before WREADY");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("ej_axi_mem: W payload changed while waiting");

  // bursts as the block issues them
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      arsize == 3'(SIZE_LOG2) && arburst == BurstIncr && arlen <= 8'(RD_LEN_MAX) && !arlock)
  else $error("ej_axi_mem: read burst len %0d size %0d burst %0d", arlen, arsize, arburst);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awsize == 3'(SIZE_LOG2) && awburst == BurstIncr && awlen == 8'(WR_LEN) && !awlock)
  else $error("ej_axi_mem: write burst len %0d size %0d burst %0d", awlen, awsize, awburst);
  a_ar_align :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[SIZE_LOG2-1:0] == '0)
  else $error("ej_axi_mem: unaligned read address %h", araddr);
  a_aw_align :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[SIZE_LOG2-1:0] == '0)
  else $error("ej_axi_mem: unaligned write address %h", awaddr);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      ({1'b0, araddr[11:0]} + ((13'(arlen) + 13'd1) << SIZE_LOG2)) <= 13'd4096)
  else $error("ej_axi_mem: read burst at %h len %0d crosses 4 KB", araddr, arlen);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      ({1'b0, awaddr[11:0]} + ((13'(awlen) + 13'd1) << SIZE_LOG2)) <= 13'd4096)
  else $error("ej_axi_mem: write burst at %h len %0d crosses 4 KB", awaddr, awlen);
  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb)
  else $error("ej_axi_mem: partial write strobes %h", wstrb);

endmodule
