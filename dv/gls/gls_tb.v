`timescale 1ns / 10ps

module gls_tb;

  `include "ej_defs.vh"
  `include "ej_regmap.vh"

  localparam HALF = 5.0;
  localparam MEM_WORDS = 4096;
  localparam FIFO_DEPTH = 16;
  localparam MAX_WRITES = 512;
  localparam MAX_RECORDS = 3;

  reg                          clk = 1'b0;
  reg                          rst_n = 1'b1;

  reg  [    EJ_APB_ADDR_W-1:0] paddr = 0;
  reg                          psel = 1'b0;
  reg                          penable = 1'b0;
  reg                          pwrite = 1'b0;
  reg  [    EJ_APB_DATA_W-1:0] pwdata = 0;
  reg  [  EJ_APB_DATA_W/8-1:0] pstrb = 0;
  wire [    EJ_APB_DATA_W-1:0] prdata;
  wire                         pready;
  wire                         pslverr;
  wire                         irq;

  wire [      EJ_AXI_ID_W-1:0] awid;
  wire [        EJ_ADDR_W-1:0] awaddr;
  wire [     EJ_AXI_LEN_W-1:0] awlen;
  wire [                  2:0] awsize;
  wire [                  1:0] awburst;
  wire                         awlock;
  wire [                  3:0] awcache;
  wire [                  2:0] awprot;
  wire [                  3:0] awqos;
  wire                         awvalid;
  reg                          awready = 1'b0;
  wire [    EJ_AXI_DATA_W-1:0] wdata;
  wire [    EJ_AXI_STRB_W-1:0] wstrb;
  wire                         wlast;
  wire                         wvalid;
  reg                          wready = 1'b0;
  reg  [      EJ_AXI_ID_W-1:0] bid = 0;
  reg                          bvalid = 1'b0;
  wire                         bready;
  wire [      EJ_AXI_ID_W-1:0] arid;
  wire [        EJ_ADDR_W-1:0] araddr;
  wire [     EJ_AXI_LEN_W-1:0] arlen;
  wire [                  2:0] arsize;
  wire [                  1:0] arburst;
  wire                         arlock;
  wire [                  3:0] arcache;
  wire [                  2:0] arprot;
  wire [                  3:0] arqos;
  wire                         arvalid;
  reg                          arready = 1'b0;
  reg  [      EJ_AXI_ID_W-1:0] rid = 0;
  reg  [    EJ_AXI_DATA_W-1:0] rdata = 0;
  reg                          rlast = 1'b0;
  reg                          rvalid = 1'b0;
  wire                         rready;

  ej_top u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (3'b000),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awqos  (awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (2'b00),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (2'b00),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  always #(HALF) clk = !clk;

  integer cycle = 0;
  integer started = 0;
  integer errors = 0;
  reg     running = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Ports are sampled 0.1 ns before the rising edge and driven at the falling
  // edge, so that the zero-delay netlist and the testbench never race.
  reg apb_done_s;
  reg [EJ_APB_DATA_W-1:0] prdata_s;
  reg pslverr_s;
  reg ar_fire_s;
  reg r_fire_s;
  reg aw_fire_s;
  reg w_fire_s;
  reg b_fire_s;
  reg [EJ_ADDR_W-1:0] araddr_s;
  reg [EJ_AXI_LEN_W-1:0] arlen_s;
  reg [EJ_AXI_ID_W-1:0] arid_s;
  reg [EJ_ADDR_W-1:0] awaddr_s;
  reg [EJ_AXI_ID_W-1:0] awid_s;
  reg [EJ_AXI_DATA_W-1:0] wdata_s;
  reg [EJ_AXI_STRB_W-1:0] wstrb_s;
  reg wlast_s;

  always @(negedge clk) begin
    #(HALF - 0.1);
    apb_done_s = psel && penable && pready;
    prdata_s   = prdata;
    pslverr_s  = pslverr;
    ar_fire_s  = arvalid && arready;
    r_fire_s   = rvalid && rready;
    aw_fire_s  = awvalid && awready;
    w_fire_s   = wvalid && wready;
    b_fire_s   = bvalid && bready;
    araddr_s   = araddr;
    arlen_s    = arlen;
    arid_s     = arid;
    awaddr_s   = awaddr;
    awid_s     = awid;
    wdata_s    = wdata;
    wstrb_s    = wstrb;
    wlast_s    = wlast;

    // control outputs known from the end of reset on
    if (running && ^{pready, pslverr, irq, awvalid, wvalid, bready, arvalid, rready} === 1'bx) begin
      if (errors < 10)
        $display("[%0d] unknown control output: pready %b pslverr %b irq %b awvalid %b wvalid %b bready %b arvalid %b rready %b",
                 cycle, pready, pslverr, irq, awvalid, wvalid, bready, arvalid, rready);
      errors = errors + 1;
    end
  end

  // memory, 16-byte words
  reg [EJ_AXI_DATA_W-1:0] mem[0:MEM_WORDS-1];

  // read bursts in order of acceptance
  reg [EJ_ADDR_W-1:0] ar_addr_q[0:FIFO_DEPTH-1];
  reg [EJ_AXI_LEN_W-1:0] ar_len_q[0:FIFO_DEPTH-1];
  reg [EJ_AXI_ID_W-1:0] ar_id_q[0:FIFO_DEPTH-1];
  integer ar_head = 0;
  integer ar_tail = 0;
  integer r_beat = 0;

  // write bursts
  reg [EJ_ADDR_W-1:0] aw_addr_q[0:FIFO_DEPTH-1];
  reg [EJ_AXI_ID_W-1:0] aw_id_q[0:FIFO_DEPTH-1];
  integer aw_head = 0;
  integer aw_tail = 0;
  integer w_beat = 0;
  integer b_pending = 0;
  reg [EJ_AXI_ID_W-1:0] b_id_q[0:FIFO_DEPTH-1];
  integer b_head = 0;
  integer b_tail = 0;
  integer writes = 0;

  function [11:0] word_index;
    input [EJ_ADDR_W-1:0] addr;
    begin
      if (addr >= MEM_WORDS * 16) begin
        $display("[%0d] access outside the memory at %h", cycle, addr);
        errors = errors + 1;
      end
      word_index = addr[15:4];
    end
  endfunction

  integer byte_index;
  reg [EJ_ADDR_W-1:0] beat_addr;

  always @(negedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // read address
      if (ar_fire_s === 1'b1) begin
        ar_addr_q[ar_tail%FIFO_DEPTH] = araddr_s;
        ar_len_q[ar_tail%FIFO_DEPTH]  = arlen_s;
        ar_id_q[ar_tail%FIFO_DEPTH]   = arid_s;
        ar_tail = ar_tail + 1;
      end

      // read data
      if (r_fire_s === 1'b1) begin
        if (r_beat == ar_len_q[ar_head%FIFO_DEPTH]) begin
          r_beat  = 0;
          ar_head = ar_head + 1;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      if (ar_head != ar_tail) begin
        beat_addr = ar_addr_q[ar_head%FIFO_DEPTH] + 16 * r_beat;
        rvalid <= 1'b1;
        rid    <= ar_id_q[ar_head%FIFO_DEPTH];
        rdata  <= mem[word_index(beat_addr)];
        rlast  <= r_beat == ar_len_q[ar_head%FIFO_DEPTH];
      end else begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end
      arready <= ar_tail - ar_head < FIFO_DEPTH - 1;

      // write address and data
      if (aw_fire_s === 1'b1) begin
        aw_addr_q[aw_tail%FIFO_DEPTH] = awaddr_s;
        aw_id_q[aw_tail%FIFO_DEPTH]   = awid_s;
        aw_tail = aw_tail + 1;
      end
      if (w_fire_s === 1'b1) begin
        beat_addr = aw_addr_q[aw_head%FIFO_DEPTH] + 16 * w_beat;
        for (byte_index = 0; byte_index < EJ_AXI_STRB_W; byte_index = byte_index + 1)
          if (wstrb_s[byte_index])
            mem[word_index(beat_addr)][8*byte_index+:8] = wdata_s[8*byte_index+:8];
        writes = writes + 1;
        if (wlast_s) begin
          $display("[%0d] write burst to %h complete, %0d cycles after the doorbell", cycle,
                   aw_addr_q[aw_head%FIFO_DEPTH], cycle - started);
          b_id_q[b_tail%FIFO_DEPTH] = aw_id_q[aw_head%FIFO_DEPTH];
          b_tail = b_tail + 1;
          aw_head = aw_head + 1;
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      awready <= aw_tail - aw_head < FIFO_DEPTH - 1;
      wready  <= aw_head != aw_tail;

      // write response
      if (b_fire_s === 1'b1) b_head = b_head + 1;
      bvalid <= b_head != b_tail;
      bid    <= b_id_q[b_head%FIFO_DEPTH];
    end
  end

  // register access
  task apb;
    input write;
    input [EJ_APB_ADDR_W-1:0] addr;
    input [EJ_APB_DATA_W-1:0] data;
    output [EJ_APB_DATA_W-1:0] read_data;
    integer wait_cycles;
    begin
      @(negedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= write;
      paddr   <= addr;
      pwdata  <= data;
      pstrb   <= write ? {(EJ_APB_DATA_W / 8) {1'b1}} : 0;
      @(negedge clk);
      penable <= 1'b1;
      wait_cycles = 0;
      @(negedge clk);
      while (apb_done_s !== 1'b1 && wait_cycles < 64) begin
        wait_cycles = wait_cycles + 1;
        @(negedge clk);
      end
      if (apb_done_s !== 1'b1 || pslverr_s !== 1'b0) begin
        $display("[%0d] APB %s of %h failed: pready %b pslverr %b", cycle, write ? "write" : "read",
                 addr, apb_done_s, pslverr_s);
        errors = errors + 1;
      end
      read_data = prdata_s;
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  endtask

  reg [63:0] reg_writes[0:MAX_WRITES];
  reg [15:0] expected[0:2+64*MAX_RECORDS-1];
  reg [8*64-1:0] job_dir;
  reg [EJ_APB_DATA_W-1:0] value;
  reg [EJ_ADDR_W-1:0] rec_addr;
  reg [8*16-1:0] want;
  integer records;
  integer limit;
  integer n;
  integer record;
  integer mismatches;

  initial begin
    if (!$value$plusargs("job=%s", job_dir)) job_dir = "build/gls";
    if (!$value$plusargs("limit=%d", limit)) limit = 10000;
    for (n = 0; n < MEM_WORDS; n = n + 1) mem[n] = 0;
    for (n = 0; n < 2 + 64 * MAX_RECORDS; n = n + 1) expected[n] = 16'hxxxx;
    $readmemh({job_dir, "/mem.hex"}, mem);
    $readmemh({job_dir, "/apb.hex"}, reg_writes);
    $readmemh({job_dir, "/expected.hex"}, expected);
    records = expected[1];
    if (expected[1] === 16'hxxxx || records < 1 || records > MAX_RECORDS ||
        ^expected[2+64*records-1] === 1'bx) begin
      $fatal(1, "FAIL gls: %0s/expected.hex holds no complete list of records", job_dir);
    end

    // reset falls after time zero, so that the flops see it as an event
    #1 rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    running = 1'b1;

    apb(1'b0, EJ_REG_ID, 0, value);
    if (value !== EJ_ID_VALUE) begin
      $display("ID reads %h, expected %h", value, EJ_ID_VALUE);
      errors = errors + 1;
    end else begin
      $display("ID reads %h", value);
    end

    // rings, configuration, enable and doorbell
    for (n = 1; n <= reg_writes[0]; n = n + 1) apb(1'b1, reg_writes[n][63:32], reg_writes[n][31:0], value);
    started = cycle;

    // the interrupt is coalesced over every record of the run
    while (irq !== 1'b1 && cycle - started < limit) @(negedge clk);
    if (irq !== 1'b1) begin
      $display("no interrupt after %0d cycles", limit);
      errors = errors + 1;
    end
    $display("%0d read bursts, %0d write beats, interrupt %0d cycles after the doorbell", ar_tail,
             writes, cycle - started);
    apb(1'b0, EJ_REG_RES_PROD, 0, value);
    if (value[9:0] !== records) begin
      $display("RES_PROD reads %h, expected %0d", value, records);
      errors = errors + 1;
    end

    // records against the model
    for (record = 0; record < records; record = record + 1) begin
      rec_addr = expected[0] + 64 * record;
      mismatches = 0;
      for (n = 0; n < 64; n = n + 1) begin
        if (mem[rec_addr[15:4]+n/16][8*(n%16)+:8] !== expected[2+64*record+n][7:0])
          mismatches = mismatches + 1;
      end
      if (mismatches != 0) begin
        $display("record %0d differs from the model in %0d bytes", record, mismatches);
        for (n = 0; n < 4; n = n + 1) $display("  got      %h", mem[rec_addr[15:4]+n]);
        for (n = 0; n < 64; n = n + 1) begin
          want[8*(n%16)+:8] = expected[2+64*record+n][7:0];
          if (n % 16 == 15) $display("  expected %h", want);
        end
        errors = errors + 1;
      end else begin
        $display("record %0d equals the model", record);
      end
    end

    if (errors != 0) $fatal(1, "FAIL gls: %0d errors", errors);
    $display("PASS gls (%0d records, %0d cycles)", records, cycle);
    $finish;
  end

endmodule
