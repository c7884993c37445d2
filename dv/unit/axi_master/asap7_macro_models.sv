// Simulation models of the ASAP7 fakeram7 and fakeregfile macros used by the RAM wrappers.
// Read data is defined only in the cycle after a read, and reads return the old word.

module asap7_fakeram_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) mem[addr_in] <= wd_in;
    end else begin
      rd_out <= 'x;
    end
  end
endmodule

module asap7_fakeregfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out
);
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end
endmodule

`define FST_FAKERAM(NAME, D, W) \
module NAME ( \
    input logic clk, input logic ce_in, input logic we_in, \
    input logic [$clog2(D)-1:0] addr_in, input logic [W-1:0] wd_in, \
    output logic [W-1:0] rd_out); \
  asap7_fakeram_model #(.DEPTH(D), .WIDTH(W)) u_model (.*); \
endmodule

`define FST_FAKEREGFILE(NAME, D, W) \
module NAME ( \
    input logic wclk, input logic wen_in, input logic [$clog2(D)-1:0] waddr_in, \
    input logic [W-1:0] wdata_in, input logic [W-1:0] wmask_in, input logic rclk, \
    input logic ren_in, input logic [$clog2(D)-1:0] raddr_in, output logic [W-1:0] rdata_out); \
  asap7_fakeregfile_model #(.DEPTH(D), .WIDTH(W)) u_model (.*); \
endmodule

`FST_FAKERAM(fakeram7_64x21, 64, 21)
`FST_FAKERAM(fakeram7_64x25, 64, 25)
`FST_FAKERAM(fakeram7_64x28, 64, 28)
`FST_FAKERAM(fakeram7_64x256, 64, 256)
`FST_FAKERAM(fakeram7_128x64, 128, 64)
`FST_FAKERAM(fakeram7_256x32, 256, 32)
`FST_FAKERAM(fakeram7_256x34, 256, 34)
`FST_FAKERAM(fakeram7_256x256, 256, 256)
`FST_FAKERAM(fakeram7_2048x39, 2048, 39)
`FST_FAKEREGFILE(fakeregfile_32x46, 32, 46)
`FST_FAKEREGFILE(fakeregfile_64x64, 64, 64)
`FST_FAKEREGFILE(fakeregfile_128x64, 128, 64)
