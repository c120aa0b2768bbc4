module ej_rst_sync (
    input  wire clk,
    input  wire rst_n_i,
    output wire rst_n_o
);

  reg [1:0] sync_q;

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_o = sync_q[1];

endmodule
