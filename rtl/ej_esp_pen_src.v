module ej_esp_pen_src (
    src_group_i,
    src_pass_i,
    src_k_i,
    src_row_i,
    src_item_i,
    src_pair_i,
    src_fetch_i,
    src_slot_o,
    src_neg_o,
    src_dst_o
);

  `include "ej_defs.vh"
  `include "ej_esp_pen.vh"

  input wire [PEN_GROUP_W-1:0] src_group_i;
  input wire [PEN_PASS_W-1:0] src_pass_i;
  input wire [EJ_K_W-1:0] src_k_i;
  input wire [1:0] src_row_i;
  input wire [3:0] src_item_i;
  input wire [1:0] src_pair_i;
  input wire [1:0] src_fetch_i;
  output wire [SLOT_W-1:0] src_slot_o;
  output wire src_neg_o;
  output wire [SLOT_W-1:0] src_dst_o;

  wire k2 = (src_k_i == 3'd2);
  wire k3 = (src_k_i == 3'd3);
  wire k4 = (src_k_i == 3'd4);
  wire [1:0] item_row = src_item_i[3:2];
  wire [1:0] item_col = src_item_i[1:0];

  // other index n (0 .. 2) of 0 .. 3 with skip left out
  function automatic [1:0] other;
    input [1:0] skip;
    input [1:0] index;
    begin
      other = (index >= skip) ? index + 2'd1 : index;
    end
  endfunction

  // column pairs in the order 01, 02, 03, 12, 13, 23
  function automatic [2:0] pair_index;
    input [1:0] low;
    input [1:0] high;
    begin
      if (low == 2'd0) pair_index = {1'b0, high} - 3'd1;
      else if (low == 2'd1) pair_index = {1'b0, high} + 3'd1;
      else pair_index = 3'd5;
    end
  endfunction

  function automatic [1:0] pair_low;
    input [2:0] index;
    begin
      pair_low = (index < 3'd3) ? 2'd0 : (index < 3'd5) ? 2'd1 : 2'd2;
    end
  endfunction

  function automatic [1:0] pair_high;
    input [2:0] index;
    begin
      case (index)
        3'd0: pair_high = 2'd1;
        3'd1: pair_high = 2'd2;
        3'd3: pair_high = 2'd2;
        default: pair_high = 2'd3;
      endcase
    end
  endfunction

  // minors of rows 0 and 1 sit in B and at the top of X, those of rows 2 and 3 below them
  function automatic [SLOT_W-1:0] p_slot;
    input [2:0] index;
    begin
      p_slot = (index < 3'd4) ? SLOT_B + {3'd0, index} : 6'd10 + {3'd0, index};
    end
  endfunction

  function automatic [SLOT_W-1:0] q_slot;
    input [2:0] index;
    begin
      q_slot = 6'd8 + {3'd0, index};
    end
  endfunction

  function automatic [SLOT_W-1:0] x_slot;
    input [1:0] row;
    input [1:0] column;
    begin
      x_slot = {2'b00, row, column};
    end
  endfunction

  function automatic [SLOT_W-1:0] y_slot;
    input [1:0] row;
    input [1:0] column;
    begin
      y_slot = SLOT_Y + {2'b00, row, column};
    end
  endfunction

  wire nrow_second = ({1'b0, src_pair_i[0], 1'b1} < src_k_i);
  reg [SLOT_W-1:0] src_slot;
  reg src_neg;
  reg [SLOT_W-1:0] dst_slot;
  reg [1:0] row_a;
  reg [1:0] row_b;
  reg [1:0] col_a;
  reg [1:0] col_b;
  reg [1:0] col_c;
  reg [2:0] pair_k;
  reg [2:0] term;
  reg use_p;

  always @(*) begin
    src_slot = SLOT_ZERO;
    src_neg = 1'b0;
    dst_slot = SLOT_ZERO;
    row_a = 2'd0;
    row_b = 2'd1;
    col_a = 2'd0;
    col_b = 2'd1;
    col_c = 2'd2;
    pair_k = 3'd0;
    term = 3'd0;
    use_p = 1'b0;

    // rows and columns of a 2 x 2 item_col or of a three-term expansion
    case (src_group_i)
      G_MINOR: begin
        if (k3) begin
          row_a = 2'd1;
          row_b = 2'd2;
          col_a = other(src_item_i[1:0], 2'd0);
          col_b = other(src_item_i[1:0], 2'd1);
          dst_slot = q_slot(pair_index(col_a, col_b));
        end else begin
          pair_k = (src_item_i < 4'd6) ? src_item_i[2:0] : src_item_i[2:0] - 3'd6;
          row_a = (src_item_i < 4'd6) ? 2'd0 : 2'd2;
          row_b = row_a + 2'd1;
          col_a = pair_low(pair_k);
          col_b = pair_high(pair_k);
          dst_slot = (src_item_i < 4'd6) ? p_slot(pair_k) : q_slot(pair_k);
        end
      end
      G_DET: begin
        row_a = 2'd0;
        row_b = 2'd1;
        col_a = 2'd0;
        col_b = 2'd1;
        col_c = 2'd2;
      end
      // Cofactors are written in place of the minors while later ones still read
      // them. At K = 4 rows 0 and 1 read q and land in X 0 .. 7, rows 2 and 3 read
      // p, and (3, 2) and (3, 3) overwrite p4 and p5 only after their last reads.
      G_COF: begin
        row_a = k3 ? other(item_row, 2'd0) : item_row ^ 2'd1;
        row_b = other(item_row, 2'd1);
        col_a = other(item_col, 2'd0);
        col_b = other(item_col, 2'd1);
        col_c = other(item_col, 2'd2);
        use_p = item_row[1];
        dst_slot = x_slot(item_row, item_col);
      end
      default: ;
    endcase

    case (src_group_i)
      G_CMUL: begin
        src_slot = (src_fetch_i == 2'd0) ? y_slot(src_row_i, src_item_i[1:0]) :
            SLOT_B + {4'd0, src_item_i[1:0]};
        dst_slot = (src_pass_i == P_N) ? SLOT_B + {4'd0, src_item_i[1:0]} :
            y_slot(src_row_i, src_item_i[1:0]);
      end
      G_NROW: begin
        dst_slot = y_slot(src_row_i, src_item_i[1:0]);
        case (src_fetch_i)
          2'd0: begin
            src_slot = SLOT_B + {3'd0, src_pair_i, 1'b0};
            src_neg  = 1'b1;
          end
          2'd1: begin
            src_slot = nrow_second ? SLOT_B + {3'd0, src_pair_i, 1'b1} : SLOT_ZERO;
            src_neg  = 1'b1;
          end
          2'd2: begin
            src_slot = x_slot(src_item_i[1:0], {src_pair_i[0], 1'b0});
            src_neg  = src_item_i[0];
          end
          default: begin
            src_slot = nrow_second ? x_slot(src_item_i[1:0], {src_pair_i[0], 1'b1}) : SLOT_ZERO;
            src_neg  = !src_item_i[0];
          end
        endcase
      end
      G_DET, G_COF: begin
        if ((src_group_i == G_DET) && k4) begin
          // P(p01, q23; -p02, q13; p03, q12; p12, q03; -p13, q02; p23, q01)
          term = {src_pair_i, 1'b0} + {2'd0, src_fetch_i[0]};
          case (src_fetch_i)
            2'd0, 2'd1: begin
              src_slot = p_slot(term);
              src_neg  = (term == 3'd1) || (term == 3'd4);
            end
            default: src_slot = q_slot(3'd5 - term);
          endcase
        end else if (k2 || ((src_group_i == G_COF) && k3)) begin
          // P(x[ra][ca], x[rb][cb]; -x[ra][cb], x[rb][ca])
          case (src_fetch_i)
            2'd0: src_slot = y_slot(row_a, col_a);
            2'd1: begin
              src_slot = y_slot(row_a, col_b);
              src_neg  = 1'b1;
            end
            2'd2: src_slot = y_slot(row_b, col_b);
            default: src_slot = y_slot(row_b, col_a);
          endcase
        end else begin
          // P(u[ca], w[cb cc]; -u[cb], w[ca cc]; u[cc], w[ca cb])
          case ({
            src_pair_i[0], src_fetch_i
          })
            3'd0: src_slot = y_slot(row_a, col_a);
            3'd1: begin
              src_slot = y_slot(row_a, col_b);
              src_neg  = 1'b1;
            end
            3'd2: pair_k = pair_index(col_b, col_c);
            3'd3: pair_k = pair_index(col_a, col_c);
            3'd4: src_slot = y_slot(row_a, col_c);
            3'd6: pair_k = pair_index(col_a, col_b);
            default: ;
          endcase
          if ((src_fetch_i == 2'd2) || ({src_pair_i[0], src_fetch_i} == 3'd3)) begin
            src_slot = use_p ? p_slot(pair_k) : q_slot(pair_k);
          end
        end
      end
      G_MINOR: begin
        case (src_fetch_i)
          2'd0: src_slot = y_slot(row_a, col_a);
          2'd1: begin
            src_slot = y_slot(row_a, col_b);
            src_neg  = 1'b1;
          end
          2'd2: src_slot = y_slot(row_b, col_b);
          default: src_slot = y_slot(row_b, col_a);
        endcase
      end
      G_COPY: begin
        src_slot = y_slot(item_row ^ 2'd1, item_col ^ 2'd1);
        dst_slot = x_slot(item_row, item_col);
      end
      G_SCALE: begin
        src_slot = y_slot(item_row, item_col);
        dst_slot = src_slot;
      end
      default: ;
    endcase
  end

  assign src_slot_o = src_slot;
  assign src_neg_o  = src_neg;
  assign src_dst_o  = dst_slot;

endmodule
