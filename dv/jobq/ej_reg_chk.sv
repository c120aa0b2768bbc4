module ej_reg_chk #(
    parameter int ADDR_W = 40,
    parameter int IDX_W  = 10,
    parameter int SIZE_W = 11,
    parameter int CH_MAX = 32,
    parameter int CH_W   = 5,
    parameter int CFG_W  = 5 + 6 + 8 + 4 + 3
) (
    input logic clk,
    input logic rst_n,
    input logic rst_live_i,

    input logic [11:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [31:0] prdata_o,
    input logic pready_o,
    input logic pslverr_o,
    input logic irq_o,

    input logic reg_enable_o,
    input logic reg_abort_o,
    input logic [CFG_W-1:0] job_config,
    input logic [ADDR_W-1:0] reg_urg_base_o,
    input logic [SIZE_W-1:0] reg_urg_size_o,
    input logic [IDX_W-1:0] reg_urg_prod_o,
    input logic [ADDR_W-1:0] reg_nrm_base_o,
    input logic [SIZE_W-1:0] reg_nrm_size_o,
    input logic [IDX_W-1:0] reg_nrm_prod_o,
    input logic [ADDR_W-1:0] reg_res_base_o,
    input logic [SIZE_W-1:0] reg_res_size_o,
    input logic [IDX_W-1:0] reg_res_cons_o,
    input logic [2:0] reg_ring_clear_o,
    input logic [CH_MAX*CH_W-1:0] reg_chmap_o,
    input logic [CH_MAX*CH_W-1:0] reg_chmap_pmax_o,
    input logic prep_cal_rd_en_i,
    input logic walk_q,

    input logic jobq_busy_i,
    input logic jobq_abort_i,
    input logic jobq_abort_done_i
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire apb_done = psel_i & penable_i & pready_o;
  wire config_addr = (paddr_i >= 12'h020 && paddr_i < 12'h02C) ||
      (paddr_i >= 12'h040 && paddr_i < 12'h04C) || (paddr_i >= 12'h060 && paddr_i < 12'h06C) ||
      (paddr_i >= 12'h080 && paddr_i < 12'h08C) || (paddr_i >= 12'h100 && paddr_i < 12'h180) ||
      (paddr_i >= 12'h200 && paddr_i < 12'h400);

  logic [ADDR_W*3+SIZE_W*3-1:0] ring_config;
  assign ring_config = {
    reg_urg_base_o, reg_urg_size_o, reg_nrm_base_o, reg_nrm_size_o, reg_res_base_o, reg_res_size_o
  };

  // running maximum of the map, computed here independently
  logic [CH_MAX*CH_W-1:0] pmax_expect;
  always_comb begin
    logic [CH_W-1:0] run;
    run = '0;
    for (int m = 0; m < CH_MAX; m++) begin
      if (m == 0 || reg_chmap_o[m*CH_W+:CH_W] > run) run = reg_chmap_o[m*CH_W+:CH_W];
      pmax_expect[m*CH_W+:CH_W] = run;
    end
  end

  // outputs in reset, from the first edge that saw it
  logic in_reset_q = 1'b0;
  always @(posedge clk) begin
    in_reset_q <= !rst_n;
    if (!rst_n && in_reset_q) begin
      a_reset_quiet :
      assert (!pready_o && !pslverr_o && !irq_o && prdata_o == '0 && !reg_enable_o && !reg_abort_o)
      else $error("ej_reg_chk: an output is active in reset");
    end
  end

  // the data copy of the last synchronizer stage follows the reset tree
  logic reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen_q <= 1'b1;
    if (reset_seen_q) begin
      a_live_with_reset :
      assert (rst_live_i == rst_n)
      else $error("ej_reg_chk: end of reset seen apart from the reset tree");
    end
  end

  // apb rules
  a_slverr_with_ready :
  assert property (pslverr_o |-> apb_done)
  else $error("ej_reg_chk: PSLVERR outside a completing access");

  a_ready_after_reset :
  assert property (psel_i && penable_i && !pready_o |-> $past(prep_cal_rd_en_i))
  else $error("ej_reg_chk: wait state at %h without a table conflict", paddr_i);

  a_wait_only_for_table :
  assert property (psel_i && penable_i && !pready_o |-> paddr_i[11:9] == 3'b001 && !pwrite_i)
  else $error("ej_reg_chk: wait state outside a calibration read");

  // configuration holds while the engine may use it
  a_config_write_refused :
  assert property (apb_done && pwrite_i && config_addr && (reg_enable_o || jobq_busy_i) |-> pslverr_o)
  else $error("ej_reg_chk: configuration write at %h accepted while running", paddr_i);

  // the engine is never enabled with a result ring of size 0
  a_enable_write_refused :
  assert property (apb_done && pwrite_i && paddr_i == 12'h004 && pwdata_i[0] && reg_res_size_o == 0
                   |-> pslverr_o)
  else $error("ej_reg_chk: ENABLE accepted while RES_SIZE is 0");

  a_enable_with_res_size :
  assert property (reg_enable_o |-> reg_res_size_o != 0)
  else $error("ej_reg_chk: engine enabled while RES_SIZE is 0");

  a_config_stable_enabled :
  assert property (reg_enable_o || jobq_busy_i |-> $stable({job_config, ring_config, reg_chmap_o}))
  else $error("ej_reg_chk: configuration changed while the engine runs");

  a_error_changes_nothing :
  assert property (pslverr_o |=> $stable(
      {job_config, ring_config, reg_chmap_o, reg_urg_prod_o, reg_nrm_prod_o, reg_res_cons_o}
  ) && reg_ring_clear_o == 3'b000)
  else $error("ej_reg_chk: a refused write changed a register");

  a_pmax_valid :
  assert property (reg_enable_o |=> reg_chmap_pmax_o == pmax_expect)
  else $error("ej_reg_chk: running map maximum is stale a cycle after enable");

  a_pmax_settled :
  assert property (!walk_q |-> reg_chmap_pmax_o == pmax_expect)
  else $error("ej_reg_chk: running map maximum wrong after the walk");

  // ring indices stay inside their rings
  a_urg_prod_range :
  assert property (reg_urg_size_o == 0 ? reg_urg_prod_o == 0 : SIZE_W'(reg_urg_prod_o) < reg_urg_size_o)
  else $error("ej_reg_chk: urgent producer index %0d outside the ring", reg_urg_prod_o);

  a_nrm_prod_range :
  assert property (reg_nrm_size_o == 0 ? reg_nrm_prod_o == 0 : SIZE_W'(reg_nrm_prod_o) < reg_nrm_size_o)
  else $error("ej_reg_chk: normal producer index %0d outside the ring", reg_nrm_prod_o);

  a_res_cons_range :
  assert property (reg_res_size_o == 0 ? reg_res_cons_o == 0 : SIZE_W'(reg_res_cons_o) < reg_res_size_o)
  else $error("ej_reg_chk: result consumer index %0d outside the ring", reg_res_cons_o);

  a_ring_clear_from_write :
  assert property (|reg_ring_clear_o |-> $past(apb_done && pwrite_i && !pslverr_o))
  else $error("ej_reg_chk: ring clear without a ring write");

  // enable and abort
  a_abort_pulse :
  assert property (reg_abort_o |=> !reg_abort_o)
  else $error("ej_reg_chk: abort request longer than one cycle");

  a_abort_not_nested :
  assert property (reg_abort_o |-> !jobq_abort_i)
  else $error("ej_reg_chk: abort requested while one is in progress");

  a_enable_clears :
  assert property (jobq_abort_done_i |=> !reg_enable_o)
  else $error("ej_reg_chk: enable still set after the abort completed");

  a_no_enable_while_walking :
  assert property (walk_q && reg_enable_o |=> !walk_q)
  else $error("ej_reg_chk: engine enabled before the last step of the map walk");

  c_config_refused :
  cover property (apb_done && pwrite_i && config_addr && pslverr_o);
  c_enable_refused :
  cover property (apb_done && pwrite_i && paddr_i == 12'h004 && pwdata_i[0] && reg_res_size_o == 0);
  c_table_wait :
  cover property (psel_i && penable_i && !pready_o && $past(rst_n));

endmodule

bind ej_reg ej_reg_chk #(
    .ADDR_W(EJ_ADDR_W),
    .IDX_W (EJ_RING_IDX_W),
    .SIZE_W(EJ_RING_SIZE_W),
    .CH_MAX(EJ_CH_MAX),
    .CH_W  (EJ_CH_W),
    .CFG_W (EJ_THRESH_W + EJ_LOAD_W + EJ_STARVE_W + 4 + 3)
) u_reg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rst_live_i(rst_live_i),
    .paddr_i(paddr_i),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .pwdata_i(pwdata_i),
    .prdata_o(prdata_o),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .irq_o(irq_o),
    .reg_enable_o(reg_enable_o),
    .reg_abort_o(reg_abort_o),
    .job_config({reg_thresh_o, reg_load_o, reg_starve_o, reg_axi_cache_o, reg_axi_prot_o}),
    .reg_urg_base_o(reg_urg_base_o),
    .reg_urg_size_o(reg_urg_size_o),
    .reg_urg_prod_o(reg_urg_prod_o),
    .reg_nrm_base_o(reg_nrm_base_o),
    .reg_nrm_size_o(reg_nrm_size_o),
    .reg_nrm_prod_o(reg_nrm_prod_o),
    .reg_res_base_o(reg_res_base_o),
    .reg_res_size_o(reg_res_size_o),
    .reg_res_cons_o(reg_res_cons_o),
    .reg_ring_clear_o(reg_ring_clear_o),
    .reg_chmap_o(reg_chmap_o),
    .reg_chmap_pmax_o(reg_chmap_pmax_o),
    .prep_cal_rd_en_i(prep_cal_rd_en_i),
    .walk_q(walk_q),
    .jobq_busy_i(jobq_busy_i),
    .jobq_abort_i(jobq_abort_i),
    .jobq_abort_done_i(jobq_abort_done_i)
);
