module ej_jac_order_prop #(
    parameter M_LOW  = 4,
    parameter M_HIGH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [4:0] ord_m_i,
    input logic advance_i,
    input logic [3:0] watch_p_i,
    input logic [3:0] watch_q_i
);

  `include "ej_defs.vh"

  localparam PAIRS = EJ_M_MAX / 2;
  localparam PAIR_W = 3;
  localparam COUNT_W = 2;

  logic [EJ_IDX_W-1:0] ord_step_i;
  logic [PAIRS*EJ_IDX_W-1:0] ord_p_o;
  logic [PAIRS*EJ_IDX_W-1:0] ord_q_o;
  logic [PAIRS-1:0] ord_valid_o;
  logic ord_phantom_o;
  logic [EJ_M_MAX*PAIR_W-1:0] ord_col_pair_o;
  logic [EJ_M_MAX-1:0] ord_col_side_o;

  ej_jac_order u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .ord_m_i       (ord_m_i),
      .ord_step_i    (ord_step_i),
      .ord_p_o       (ord_p_o),
      .ord_q_o       (ord_q_o),
      .ord_valid_o   (ord_valid_o),
      .ord_phantom_o (ord_phantom_o),
      .ord_col_pair_o(ord_col_pair_o),
      .ord_col_side_o(ord_col_side_o)
  );

  // reset first, then at any time
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // fixed size and watched pair
  always_comb begin
    assume (ord_m_i >= M_LOW && ord_m_i <= M_HIGH);
    assume (watch_p_i < watch_q_i && {1'b0, watch_q_i} < ord_m_i);
  end

  always_ff @(posedge clk) begin
    if (!first_q) begin
      assume (ord_m_i == $past(ord_m_i));
      assume (watch_p_i == $past(watch_p_i));
      assume (watch_q_i == $past(watch_q_i));
    end
  end

  // steps 0 to n - 1
  logic [  EJ_M_W-1:0] size;
  logic [EJ_IDX_W-1:0] last_step;
  logic [EJ_IDX_W-1:0] step_q;

  assign size = ord_m_i + {4'd0, ord_m_i[0]};
  assign last_step = size[EJ_IDX_W-1:0] - 4'd2;
  assign ord_step_i = step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (advance_i) begin
      step_q <= (step_q == last_step) ? '0 : step_q + 1'b1;
    end
  end

  // pairs lag the step by one cycle, column tables by two
  logic out_live_q;
  logic out_new_q;
  logic [EJ_IDX_W-1:0] out_step_q;
  logic col_live_q;
  logic [PAIRS*EJ_IDX_W-1:0] col_p_q;
  logic [PAIRS*EJ_IDX_W-1:0] col_q_q;
  logic [PAIRS-1:0] col_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_live_q <= 1'b0;
      out_new_q  <= 1'b0;
      out_step_q <= '0;
      col_live_q <= 1'b0;
    end else begin
      out_live_q <= 1'b1;
      out_new_q  <= !out_live_q || (step_q != out_step_q);
      out_step_q <= step_q;
      col_live_q <= out_live_q;
    end
  end

  always_ff @(posedge clk) begin
    col_p_q <= ord_p_o;
    col_q_q <= ord_q_o;
    col_valid_q <= ord_valid_o;
  end

  function automatic logic [EJ_IDX_W-1:0] p_of(logic [PAIRS*EJ_IDX_W-1:0] p, int k);
    return p[EJ_IDX_W*k+:EJ_IDX_W];
  endfunction

  // disjoint pairs of one step
  always_comb begin
    if (rst_n && out_live_q) begin
      for (int k = 0; k < PAIRS; k++) begin
        assert (ord_valid_o[k] == (k < size / 2));
        if (ord_valid_o[k]) begin
          assert (p_of(ord_p_o, k) < p_of(ord_q_o, k));
          assert ({1'b0, p_of(ord_q_o, k)} < size);
          if (k > 0) assert ({1'b0, p_of(ord_q_o, k)} < ord_m_i);
          for (int l = k + 1; l < PAIRS; l++) begin
            if (ord_valid_o[l]) begin
              assert (p_of(ord_p_o, k) != p_of(ord_p_o, l));
              assert (p_of(ord_p_o, k) != p_of(ord_q_o, l));
              assert (p_of(ord_q_o, k) != p_of(ord_p_o, l));
              assert (p_of(ord_q_o, k) != p_of(ord_q_o, l));
            end
          end
        end
      end
      assert (ord_phantom_o == ord_m_i[0]);
      if (ord_m_i[0]) assert ({1'b0, p_of(ord_q_o, 0)} == ord_m_i);
    end
  end

  // constant selects only, so that no out-of-range select gives x
  function automatic logic [PAIR_W-1:0] pair_of(logic [EJ_IDX_W-1:0] index);
    pair_of = '0;
    for (int c = 0; c < EJ_M_MAX; c++) begin
      if (index == c) pair_of = ord_col_pair_o[PAIR_W*c+:PAIR_W];
    end
  endfunction

  // column tables
  always_comb begin
    if (rst_n && col_live_q) begin
      for (int k = 0; k < PAIRS; k++) begin
        if (col_valid_q[k]) begin
          assert (pair_of(p_of(col_p_q, k)) == k[PAIR_W-1:0]);
          assert (pair_of(p_of(col_q_q, k)) == k[PAIR_W-1:0]);
          assert (!ord_col_side_o[p_of(col_p_q, k)]);
          assert (ord_col_side_o[p_of(col_q_q, k)]);
        end
      end
    end
  end

  // watched pair once per sweep
  logic watch_hit;
  logic [COUNT_W-1:0] seen_before;
  logic [COUNT_W-1:0] seen_now;
  logic [COUNT_W-1:0] seen_q;
  logic sweep_q;

  always_comb begin
    watch_hit = 1'b0;
    for (int k = 0; k < PAIRS; k++) begin
      if (ord_valid_o[k] && p_of(ord_p_o, k) == watch_p_i && p_of(ord_q_o, k) == watch_q_i) begin
        watch_hit = 1'b1;
      end
    end
  end

  assign seen_before = (out_step_q == 0) ? '0 : seen_q;
  assign seen_now = seen_before + {{(COUNT_W - 1) {1'b0}}, watch_hit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= '0;
      sweep_q <= 1'b0;
    end else if (out_live_q && out_new_q) begin
      seen_q <= seen_now;
      if (out_step_q == last_step) sweep_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && out_live_q && out_new_q) begin
      assert (seen_now <= 1);
      if (out_step_q == last_step) assert (seen_now == 1);
    end
  end

  // non-vacuity
  always_comb begin
    if (rst_n && out_live_q && out_new_q && out_step_q == last_step) begin
      cover (ord_m_i == M_LOW && watch_q_i == M_LOW - 1 && watch_p_i == 0);
      cover (ord_m_i == M_HIGH && watch_q_i == M_HIGH - 1 && watch_p_i == M_HIGH - 2);
      cover (ord_m_i == M_LOW + 1 && sweep_q);
    end
  end

endmodule
