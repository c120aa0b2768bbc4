// simulation model written from the liberty view of the register-file macro:
// synchronous read, per-bit write mask, separate read and write clocks
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wmask_in,
    input  wire [45:0] wdata_in
);

  localparam WORDS = 32;
  localparam BITS = 46;

  reg [BITS-1:0] mem[0:WORDS-1];

`ifdef VERILATOR
  // two-state simulation: unknown data is drawn at random so that a consumer
  // that relies on it fails its checks
  /* verilator lint_off UNUSEDSIGNAL */
  function [BITS-1:0] unknown_word;
    input integer unused;
    reg [63:0] noise;
    begin
      noise = {$urandom, $urandom};
      unknown_word = noise[BITS-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`else
  function [BITS-1:0] unknown_word;
    input integer unused;
    begin
      unknown_word = {BITS{1'bx}};
    end
  endfunction
`endif

  // testbench fault hook: inverts one stored bit at once; flip_count tells the
  // checkers that a parity error may follow
  integer flip_count = 0;

  task flip_bit;
    input [4:0] addr;
    input [5:0] bit_index;
    begin
      mem[addr][bit_index] = ~mem[addr][bit_index];
      flip_count = flip_count + 1;
    end
  endtask

  // testbench fault hook: the next read of addr returns the word at other,
  // once; arming counts as a flip so that the checkers allow a parity error
  reg misread_armed;
  reg [4:0] misread_addr;
  reg [4:0] misread_other;
  integer misread_count;

  initial begin
    misread_armed = 1'b0;
    misread_addr = 5'd0;
    misread_other = 5'd0;
    misread_count = 0;
  end

  task misread;
    input [4:0] addr;
    input [4:0] other;
    begin
      misread_armed = 1'b1;
      misread_addr = addr;
      misread_other = other;
      flip_count = flip_count + 1;
    end
  endtask

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // data is unknown after a cycle without a read, and for a read of the word
  // written in the same cycle
  always @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= unknown_word(0);
    end else if (wen_in && (waddr_in == raddr_in) && (|wmask_in)) begin
      rdata_out <= unknown_word(0);
    end else if (misread_armed && (raddr_in == misread_addr)) begin
      rdata_out <= mem[misread_other];
      misread_armed <= 1'b0;
      misread_count <= misread_count + 1;
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
