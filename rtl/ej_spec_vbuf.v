module ej_spec_vbuf (
    clk,
    rst_n,
    vbuf_clear_i,
    vbuf_load_i,
    vbuf_k_i,
    vbuf_m_i,
    vbuf_eigidx_i,
    vbuf_half_i,
    vbuf_odd_i,
    vbuf_elem_i,
    vbuf_rd_en_o,
    vbuf_rd_line_o,
    vbuf_rd_half_o,
    vbuf_rd_keep_o,
    ms_v_rd_data_i,
    vbuf_loaded_o,
    vbuf_cos_o,
    vbuf_sin_o,
    vbuf_mid_o
);

  `include "ej_defs.vh"

  localparam ELEM_W = 3;
  localparam LOAD_W = EJ_K_W + 1;
  localparam VBUF_W = EJ_K_MAX * EJ_M_MAX * EJ_LANE_B_W;

  input wire clk;
  input wire rst_n;
  input wire vbuf_clear_i;
  input wire vbuf_load_i;
  input wire [EJ_K_W-1:0] vbuf_k_i;
  input wire [EJ_M_W-1:0] vbuf_m_i;
  input wire [EJ_K_MAX*EJ_IDX_W-1:0] vbuf_eigidx_i;
  input wire [ELEM_W-1:0] vbuf_half_i;
  input wire vbuf_odd_i;
  input wire [ELEM_W-1:0] vbuf_elem_i;
  output wire vbuf_rd_en_o;
  output wire [EJ_IDX_W-1:0] vbuf_rd_line_o;
  output wire vbuf_rd_half_o;
  output wire [EJ_BANKS-1:0] vbuf_rd_keep_o;
  input wire [EJ_BANKS*EJ_V_W-1:0] ms_v_rd_data_i;
  output wire vbuf_loaded_o;
  output wire [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_cos_o;
  output wire [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_sin_o;
  output wire [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_mid_o;

  // loop indices
  integer column;
  integer column_2;
  integer column_3;
  integer half;
  integer word;
  integer pair;
  integer elem;

  // q1.20 to q1.17, rounded, with the top code kept in range
  function automatic [EJ_LANE_B_W-1:0] round_v;
    input [EJ_V_W-1:0] value;
    reg [EJ_V_W:0] sum;
    begin
      sum = {value[EJ_V_W-1], value} + {{(EJ_V_W - 2) {1'b0}}, 3'd4};
      if (!sum[EJ_V_W] && sum[EJ_V_W-1]) begin
        round_v = {1'b0, {(EJ_LANE_B_W - 1) {1'b1}}};
      end else begin
        round_v = sum[EJ_V_W-1:3];
      end
    end
  endfunction

  // one column half per read
  reg [LOAD_W-1:0] vbuf_load_q;
  reg [LOAD_W-1:0] vbuf_loaded_q;
  reg vbuf_rd_en_q;
  reg [EJ_IDX_W-1:0] vbuf_rd_line_q;
  reg vbuf_rd_half_q;
  reg [EJ_BANKS-1:0] vbuf_rd_keep_q;
  reg [EJ_BANKS-1:0] vbuf_load_keep;
  reg [EJ_MS_LAT:0] vbuf_rd_pipe_q;
  reg [(EJ_MS_LAT+1)*LOAD_W-1:0] vbuf_rd_slot_q;
  reg [EJ_IDX_W-1:0] vbuf_load_line;
  wire [LOAD_W-1:0] vbuf_load_total;
  wire [LOAD_W-1:0] vbuf_rd_slot;
  wire vbuf_rd_issue;
  wire vbuf_rd_back;

  assign vbuf_load_total = {vbuf_k_i, 1'b0};
  assign vbuf_rd_issue = vbuf_load_i && (vbuf_load_q != vbuf_load_total);
  assign vbuf_rd_back = vbuf_rd_pipe_q[EJ_MS_LAT];
  assign vbuf_rd_slot = vbuf_rd_slot_q[EJ_MS_LAT*LOAD_W+:LOAD_W];

  always @(*) begin
    vbuf_load_line = {EJ_IDX_W{1'b0}};
    for (column = 0; column < EJ_K_MAX; column = column + 1) begin
      if (vbuf_load_q[LOAD_W-1:1] == column[LOAD_W-2:0]) begin
        vbuf_load_line = vbuf_eigidx_i[column*EJ_IDX_W+:EJ_IDX_W];
      end
    end
  end

  // elements of the column half below M, the only ones the store checks
  always @(*) begin
    vbuf_load_keep = {EJ_BANKS{1'b0}};
    for (elem = 0; elem < EJ_BANKS; elem = elem + 1) begin
      vbuf_load_keep[elem] = {1'b0, vbuf_load_q[0], elem[ELEM_W-1:0]} < vbuf_m_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vbuf_load_q <= {LOAD_W{1'b0}};
      vbuf_loaded_q <= {LOAD_W{1'b0}};
      vbuf_rd_en_q <= 1'b0;
      vbuf_rd_line_q <= {EJ_IDX_W{1'b0}};
      vbuf_rd_half_q <= 1'b0;
      vbuf_rd_keep_q <= {EJ_BANKS{1'b0}};
      vbuf_rd_pipe_q <= {(EJ_MS_LAT + 1) {1'b0}};
      vbuf_rd_slot_q <= {((EJ_MS_LAT + 1) * LOAD_W) {1'b0}};
    end else begin
      if (vbuf_clear_i) begin
        vbuf_load_q   <= {LOAD_W{1'b0}};
        vbuf_loaded_q <= {LOAD_W{1'b0}};
      end else begin
        if (vbuf_rd_issue) begin
          vbuf_load_q <= vbuf_load_q + {{(LOAD_W - 1) {1'b0}}, 1'b1};
        end
        if (vbuf_rd_back) begin
          vbuf_loaded_q <= vbuf_loaded_q + {{(LOAD_W - 1) {1'b0}}, 1'b1};
        end
      end
      vbuf_rd_en_q   <= vbuf_rd_issue;
      vbuf_rd_line_q <= vbuf_load_line;
      vbuf_rd_half_q <= vbuf_load_q[0];
      vbuf_rd_keep_q <= {EJ_BANKS{vbuf_rd_issue}} & vbuf_load_keep;
      vbuf_rd_pipe_q <= {vbuf_rd_pipe_q[EJ_MS_LAT-1:0], vbuf_rd_issue};
      vbuf_rd_slot_q <= {vbuf_rd_slot_q[EJ_MS_LAT*LOAD_W-1:0], vbuf_load_q};
    end
  end

  // signal eigenvectors, 18 bits per element, only the loaded columns are read
  reg [VBUF_W-1:0] vbuf_q;

  always @(posedge clk) begin
    if (vbuf_rd_back) begin
      for (column_2 = 0; column_2 < EJ_K_MAX; column_2 = column_2 + 1) begin
        for (half = 0; half < 2; half = half + 1) begin
          for (word = 0; word < EJ_BANKS; word = word + 1) begin
            if ((vbuf_rd_slot[LOAD_W-1:1] == column_2[LOAD_W-2:0]) &&
                (vbuf_rd_slot[0] == half[0])) begin
              vbuf_q[(column_2*EJ_M_MAX+half*EJ_BANKS+word)*EJ_LANE_B_W+:EJ_LANE_B_W] <=
                  round_v(ms_v_rd_data_i[word*EJ_V_W+:EJ_V_W]);
            end
          end
        end
      end
    end
  end

  // element pair i: cosine at row 2i, sine at row 2i + 1, center of odd M at row 2n
  reg [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_cos;
  reg [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_sin;
  reg [EJ_K_MAX*EJ_LANE_B_W-1:0] vbuf_mid;

  always @(*) begin
    vbuf_cos = {(EJ_K_MAX * EJ_LANE_B_W) {1'b0}};
    vbuf_sin = {(EJ_K_MAX * EJ_LANE_B_W) {1'b0}};
    vbuf_mid = {(EJ_K_MAX * EJ_LANE_B_W) {1'b0}};
    for (column_3 = 0; column_3 < EJ_K_MAX; column_3 = column_3 + 1) begin
      for (pair = 0; pair < EJ_M_MAX / 2; pair = pair + 1) begin
        if (column_3 < vbuf_k_i) begin
          if (vbuf_elem_i == pair[ELEM_W-1:0]) begin
            vbuf_cos[column_3*EJ_LANE_B_W+:EJ_LANE_B_W] =
                vbuf_q[(column_3*EJ_M_MAX+2*pair)*EJ_LANE_B_W+:EJ_LANE_B_W];
            vbuf_sin[column_3*EJ_LANE_B_W+:EJ_LANE_B_W] =
                vbuf_q[(column_3*EJ_M_MAX+2*pair+1)*EJ_LANE_B_W+:EJ_LANE_B_W];
          end
          if (vbuf_odd_i && (vbuf_half_i == pair[ELEM_W-1:0])) begin
            vbuf_mid[column_3*EJ_LANE_B_W+:EJ_LANE_B_W] =
                vbuf_q[(column_3*EJ_M_MAX+2*pair)*EJ_LANE_B_W+:EJ_LANE_B_W];
          end
        end
      end
    end
  end

  assign vbuf_rd_en_o = vbuf_rd_en_q;
  assign vbuf_rd_line_o = vbuf_rd_line_q;
  assign vbuf_rd_half_o = vbuf_rd_half_q;
  assign vbuf_rd_keep_o = vbuf_rd_keep_q;
  assign vbuf_loaded_o = (vbuf_loaded_q == vbuf_load_total);
  assign vbuf_cos_o = vbuf_cos;
  assign vbuf_sin_o = vbuf_sin;
  assign vbuf_mid_o = vbuf_mid;

endmodule
