module ej_mstore_keep_chk (
    input logic clk,
    input logic rst_n,
    input logic jac_own_i,
    input logic esp_own_i,
    input logic ms_a_rd_en_i,
    input logic ms_a_rd_col_i,
    input logic [3:0] ms_a_rd_line_i,
    input logic ms_a_rd_half_i,
    input logic [7:0] ms_a_rd_keep_i,
    input logic ms_a_wr_en_i,
    input logic ms_a_wr_col_i,
    input logic [3:0] ms_a_wr_line_i,
    input logic ms_a_wr_half_i,
    input logic [7:0] ms_a_wr_mask_i,
    input logic ms_v_rd_en_i,
    input logic ms_v_rd_col_i,
    input logic [3:0] ms_v_rd_line_i,
    input logic ms_v_rd_half_i,
    input logic [7:0] ms_v_rd_keep_i,
    input logic ms_v_wr_en_i,
    input logic ms_v_wr_col_i,
    input logic [3:0] ms_v_wr_line_i,
    input logic ms_v_wr_half_i,
    input logic [7:0] ms_v_wr_mask_i
);

  localparam BANKS = 8;

  // element (i, j) at 16 i + j
  function automatic logic [7:0] element(logic col, logic [3:0] line, logic half, int t);
    logic [3:0] along;
    along = {half, 3'(t)};
    return col ? {along, line} : {line, along};
  endfunction

  // A job starts with the first store write after ej_jac has owned the
  // store. The spectrum reads of a job come after ej_jac and before that
  // write, so they belong to the same job. The writes of ej_esp between the
  // two solves of a TLS-ESPRIT job belong to that job too.
  logic jac_seen_q;
  logic job_start;

  assign job_start = jac_seen_q && !jac_own_i && !esp_own_i && (ms_a_wr_en_i || ms_v_wr_en_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jac_seen_q <= 1'b0;
    end else if (jac_own_i) begin
      jac_seen_q <= 1'b1;
    end else if (job_start) begin
      jac_seen_q <= 1'b0;
    end
  end

  // elements written in the job
  logic [255:0] a_written_q;
  logic [255:0] v_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_written_q <= '0;
      v_written_q <= '0;
    end else begin
      logic [255:0] a_next;
      logic [255:0] v_next;
      a_next = job_start ? '0 : a_written_q;
      v_next = job_start ? '0 : v_written_q;
      for (int t = 0; t < BANKS; t++) begin
        if (ms_a_wr_en_i && ms_a_wr_mask_i[t]) begin
          a_next[element(ms_a_wr_col_i, ms_a_wr_line_i, ms_a_wr_half_i, t)] = 1'b1;
        end
        if (ms_v_wr_en_i && ms_v_wr_mask_i[t]) begin
          v_next[element(ms_v_wr_col_i, ms_v_wr_line_i, ms_v_wr_half_i, t)] = 1'b1;
        end
      end
      a_written_q <= a_next;
      v_written_q <= v_next;
    end
  end

  function automatic logic kept_written(logic [255:0] written, logic col, logic [3:0] line,
                                        logic half, logic [7:0] keep);
    kept_written = 1'b1;
    for (int t = 0; t < BANKS; t++) begin
      if (keep[t] && !written[element(col, line, half, t)]) kept_written = 1'b0;
    end
  endfunction

  // every element checked by a read was written in the job before it
  a_kept_written :
  assert property (@(posedge clk) disable iff (!rst_n) ms_a_rd_en_i |-> kept_written(
      a_written_q, ms_a_rd_col_i, ms_a_rd_line_i, ms_a_rd_half_i, ms_a_rd_keep_i
  ));
  v_kept_written :
  assert property (@(posedge clk) disable iff (!rst_n) ms_v_rd_en_i |-> kept_written(
      v_written_q, ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, ms_v_rd_keep_i
  ));

  // a V read also checks the A parity bit of its word
  v_kept_a_written :
  assert property (@(posedge clk) disable iff (!rst_n) ms_v_rd_en_i |-> kept_written(
      a_written_q, ms_v_rd_col_i, ms_v_rd_line_i, ms_v_rd_half_i, ms_v_rd_keep_i
  ));

  a_kept_read :
  cover property (@(posedge clk) disable iff (!rst_n) ms_a_rd_en_i && ms_a_rd_keep_i != '0);
  v_kept_row_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_v_rd_en_i && !ms_v_rd_col_i && ms_v_rd_keep_i != '0);
  v_kept_column_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_v_rd_en_i && ms_v_rd_col_i && ms_v_rd_keep_i != '0);

endmodule

// ej_jac is a sibling of the store in every testbench that holds both, and
// its instance is named u_jac in each, so the upward name finds it
`ifdef EJ_CHK_ESP
bind ej_mstore ej_mstore_keep_chk u_mstore_keep_chk (
    .*,
    .jac_own_i(u_jac.jac_own_o),
    .esp_own_i(u_esp.esp_own_o)
);
`else
bind ej_mstore ej_mstore_keep_chk u_mstore_keep_chk (
    .*,
    .jac_own_i(u_jac.jac_own_o),
    .esp_own_i(1'b0)
);
`endif
