// Simulation models of the ASAP7 fakeram and fakeregfile macros used by the RAM wrappers.
`timescale 1ps / 1ps

// ONE-PORT RAM
// The read word is defined only in the cycle after a read, so every other cycle drives X.
module gfh_gate_ram_sp #(
    parameter WORDS  = 256,
    parameter ADDR_W = 8,
    parameter WIDTH  = 64
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);
  reg [WIDTH-1:0] mem[0:WORDS-1];

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    else if (ce_in !== 1'b0 && we_in !== 1'b0 && ^addr_in !== 1'bx) mem[addr_in] <= {WIDTH{1'bx}};

    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= {WIDTH{1'bx}};
  end
endmodule

// REGISTER FILE, ONE READ AND ONE WRITE PORT
// A read and a write of one address in the same cycle return the old word.
module gfh_gate_regfile #(
    parameter WORDS  = 128,
    parameter ADDR_W = 7,
    parameter WIDTH  = 64
) (
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in,
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out
);
  reg [WIDTH-1:0] mem[0:WORDS-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    else if (wen_in !== 1'b0 && ^waddr_in !== 1'bx) mem[waddr_in] <= {WIDTH{1'bx}};
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= {WIDTH{1'bx}};
  end
endmodule

// MACRO SHAPES
module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
  gfh_gate_ram_sp #(
      .WORDS (256),
      .ADDR_W(8),
      .WIDTH (256)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram_256x128 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [127:0] wd_in,
    output [127:0] rd_out
);
  gfh_gate_ram_sp #(
      .WORDS (256),
      .ADDR_W(8),
      .WIDTH (128)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram_256x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);
  gfh_gate_ram_sp #(
      .WORDS (256),
      .ADDR_W(8),
      .WIDTH (64)
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeregfile_128x64 (
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out
);
  gfh_gate_regfile #(
      .WORDS (128),
      .ADDR_W(7),
      .WIDTH (64)
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);
  gfh_gate_regfile #(
      .WORDS (64),
      .ADDR_W(6),
      .WIDTH (64)
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_32x46 (
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out
);
  gfh_gate_regfile #(
      .WORDS (32),
      .ADDR_W(5),
      .WIDTH (46)
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule
