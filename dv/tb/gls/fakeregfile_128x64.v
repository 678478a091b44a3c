// Simulation model of the fakeregfile_128x64 macro at the pins of its Liberty view.
`timescale 1ns / 10ps
module fakeregfile_128x64 (
    input             rclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] mem[0:127];
  integer word;

  // An unknown write enable or address corrupts every word, because any of them may be written.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && (wen_in !== 1'b1 || ^waddr_in === 1'bx)) begin
      for (word = 0; word < 128; word = word + 1) mem[word] <= 64'bx;
    end else if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output is unknown after a cycle without a read.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= mem[raddr_in];
    else rdata_out <= 64'bx;
  end

endmodule
