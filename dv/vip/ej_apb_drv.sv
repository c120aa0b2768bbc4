module ej_apb_drv #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32
) (
    input logic clk,

    output logic [  ADDR_W-1:0] paddr,
    output logic                psel,
    output logic                penable,
    output logic                pwrite,
    output logic [  DATA_W-1:0] pwdata,
    output logic [DATA_W/8-1:0] pstrb,
    output logic [         2:0] pprot,
    input  logic [  DATA_W-1:0] prdata,
    input  logic                pready,
    input  logic                pslverr
);

  int unsigned timeout_cycles = 10000;
  int unsigned transfers = 0;
  int unsigned errors = 0;
  bit busy = 1'b0;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // pins change at the falling edge, away from the sampling edge. Verilator can
  // commit the nonblocking writes of two transfers that meet in one time step
  // in the wrong order, which lost every setup phase after the first.
  bit active = 1'b0;

  always @(negedge clk) begin
    if (!active) begin
      psel = 1'b0;
      penable = 1'b0;
    end
  end

  // a transfer called right after a rising edge has its setup phase sampled at
  // the next one, so an access can begin in the first cycle after reset
  task automatic transfer(input logic write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] data, input logic [DATA_W/8-1:0] strb,
                          input logic [2:0] prot, output logic [DATA_W-1:0] rdata,
                          output logic err);
    int unsigned waited = 0;

    while (busy) @(posedge clk);
    busy   = 1'b1;
    active = 1'b1;

    // setup
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = write ? data : '0;
    pstrb = write ? strb : '0;
    pprot = prot;
    @(posedge clk);

    // access
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready && waited < timeout_cycles) begin
      waited++;
      @(posedge clk);
    end
    if (!pready) begin
      $error("ej_apb_drv: no PREADY after %0d cycles at %h", timeout_cycles, addr);
      rdata = 'x;
      err   = 1'b1;
    end else begin
      rdata = prdata;
      err   = pslverr;
    end

    active = 1'b0;
    transfers++;
    if (err) errors++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input logic [DATA_W/8-1:0] strb, input logic [2:0] prot, output logic err);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, prot, unused, err);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, input logic [2:0] prot,
                      output logic [DATA_W-1:0] data, output logic err);
    transfer(1'b0, addr, '0, '0, prot, data, err);
  endtask

endmodule
