module ej_bus_chk (
    input logic clk,
    input logic rst_n,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,

    input logic [ 39:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic [  3:0] awid,
    input logic [  3:0] awcache,
    input logic [  2:0] awprot,
    input logic         awvalid,
    input logic         awready,
    input logic [127:0] wdata,
    input logic [ 15:0] wstrb,
    input logic         wlast,
    input logic         wvalid,
    input logic         wready,
    input logic [  1:0] bresp,
    input logic         bvalid,
    input logic         bready,
    input logic [ 39:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic [  3:0] arid,
    input logic [  3:0] arcache,
    input logic [  2:0] arprot,
    input logic         arvalid,
    input logic         arready,
    input logic [127:0] rdata,
    input logic [  1:0] rresp,
    input logic         rlast,
    input logic         rvalid,
    input logic         rready
);

  default clocking cb @(posedge clk);
  endclocking

  // flops that start in a random state see no reset edge when the reset
  // synchronizer also starts low, so they are reset by the first clock edge.
  // The reset values are checked from the second edge on.
  logic powered;

  always @(posedge clk) powered <= 1'b1;

  initial powered = 1'b0;

  // apb slave
  a_apb_idle_in_reset :
  assert property (powered && !rst_n |-> !pready && !pslverr && prdata == '0)
  else
    $error(
        "ej_bus_chk: APB response in reset, pready %b pslverr %b prdata %h", pready, pslverr, prdata
    );
  a_apb_ready_known :
  assert property (disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("ej_bus_chk: PREADY unknown in an access phase");
  a_apb_slverr_known :
  assert property (disable iff (!rst_n) psel && penable && pready |-> !$isunknown(pslverr))
  else $error("ej_bus_chk: PSLVERR unknown at completion");
  a_apb_rdata_known :
  assert property (disable iff (!rst_n)
      psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else $error("ej_bus_chk: PRDATA unknown at %h", paddr);

  // apb master, so a driver fault is not blamed on the block
  a_apb_access_follows_setup :
  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("ej_bus_chk: setup phase not followed by access");
  a_apb_hold :
  assert property (disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ))
  else $error("ej_bus_chk: APB request changed during wait states");

  // reset
  a_axi_quiet_in_reset :
  assert property (powered && !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready)
  else $error("ej_bus_chk: AXI VALID or READY high in reset");
  a_irq_low_in_reset :
  assert property (powered && !rst_n |-> !irq)
  else $error("ej_bus_chk: irq high in reset");
  a_outputs_known :
  assert property (disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready, irq}
  ))
  else $error("ej_bus_chk: block control output unknown");

  // block as master
  a_ar_hold :
  assert property (disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen, arsize, arburst, arid, arcache, arprot}
  ))
  else $error("ej_bus_chk: AR request dropped or changed before ARREADY");
  a_aw_hold :
  assert property (disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen, awsize, awburst, awid, awcache, awprot}
  ))
  else $error("ej_bus_chk: AW request dropped or changed before AWREADY");
  a_w_hold :
  assert property (disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("ej_bus_chk: W beat dropped or changed before WREADY");
  a_ar_known :
  assert property (disable iff (!rst_n) arvalid |-> !$isunknown({araddr, arlen, arsize, arburst}))
  else $error("ej_bus_chk: AR payload unknown");
  a_aw_known :
  assert property (disable iff (!rst_n) awvalid |-> !$isunknown({awaddr, awlen, awsize, awburst}))
  else $error("ej_bus_chk: AW payload unknown");
  a_w_known :
  assert property (disable iff (!rst_n) wvalid |-> !$isunknown({wdata, wstrb, wlast}))
  else $error("ej_bus_chk: W payload unknown");

  // memory as slave
  a_r_hold :
  assert property (disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp, rlast}
  ))
  else $error("ej_bus_chk: R beat dropped or changed before RREADY");
  a_b_hold :
  assert property (disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("ej_bus_chk: B response dropped or changed before BREADY");

endmodule
