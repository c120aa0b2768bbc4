module ej_spec_pair_chk (
    input logic clk,
    input logic rst_n,
    input logic own,
    input logic stop,
    input logic stopped,
    input logic cor_valid,
    input logic rot_valid,
    input logic beam_request,
    input logic next,
    input logic window_valid,
    input logic busy,
    input logic done,
    input logic map_start,
    input logic [1:0] captured,
    input logic [4:0] products_back
);

  // ownership
  assert property (@(posedge clk) disable iff (!rst_n) !own |-> !cor_valid && !rot_valid && !next)
  else $error("pairing requests a shared resource or a window without owning the chain");

  // one window request at a time, only for a filled window, read only while filled
  logic window_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_pending <= 1'b0;
    end else if (next) begin
      window_pending <= 1'b1;
    end else if (window_valid && !$past(window_valid)) begin
      window_pending <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) next |-> window_valid && !window_pending)
  else $error("pairing asks for a window while another fill is pending");

  assert property (@(posedge clk) disable iff (!rst_n) next |=> !next)
  else $error("pairing window request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   beam_request |-> window_valid && !window_pending)
  else $error("pairing reads the window during a fill");

  // step boundary: no window is asked for after a stop, and a stopped pairing makes no request
  assert property (@(posedge clk) disable iff (!rst_n) next |-> !$past(stop))
  else $error("pairing asks for a window after a stop");

  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !cor_valid && !rot_valid && !next)
  else $error("stopped pairing still makes requests");

  // outstanding results return before the pairing ends
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
  else $error("pairing ends with results outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) map_start |-> products_back == 5'd22)
  else $error("map search starts before the last products are back");

  assert property (@(posedge clk) disable iff (!rst_n) captured <= 2'd2)
  else $error("more beam groups captured than arms");

endmodule

bind ej_spec_pair ej_spec_pair_chk u_spec_pair_chk (
    .clk(clk),
    .rst_n(rst_n),
    .own(pair_own_i),
    .stop(pair_stop_i),
    .stopped(spec_stopped_q && (spec_state_q != PAIR_IDLE)),
    .cor_valid(pair_cor_valid_o),
    .rot_valid(pair_rot_valid_o),
    .beam_request(spec_fire_q),
    .next(pair_next_o),
    .window_valid(prep_snap_valid_i),
    .busy(issue_busy_i),
    .done(pair_done_o),
    .map_start(spec_map_start),
    .captured(spec_captured_q),
    .products_back(spec_prod_back_q)
);
