module ej_rst_sync (
    input  wire clk,
    input  wire rst_n_i,
    output wire rst_n_o,
    output wire live_o
);

  reg [1:0] sync_q;
  reg live_q;

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // copy of the second stage for logic that must see the end of reset on the
  // same edge, so that the reset tree carries no data load. It holds itself
  // once set, which keeps synthesis from merging it into the stage it copies.
  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      live_q <= 1'b0;
    end else begin
      live_q <= live_q | sync_q[0];
    end
  end

  assign rst_n_o = sync_q[1];
  assign live_o  = live_q;

endmodule
