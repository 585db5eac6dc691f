// Dual-port RAM wrapper, one write and one read port on one clock, one-cycle read latency.
module gfh_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) mem[i_waddr] <= i_wdata;
  end

  // A read of the address written in the same cycle returns the old word.
  always_ff @(posedge i_clk) begin
    if (i_re) rdata_r <= mem[i_raddr];
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The wrapper has no reset, so the checks start after the first edge, when the
  // caller's reset has cleared its random power-up state.
  logic armed;
  initial armed = 1'b0;
  always @(posedge i_clk) armed <= 1'b1;

  a_waddr_range :
  assert property (@(posedge i_clk) armed && i_we |-> (int'(i_waddr) < DEPTH))
  else $error("gfh_ram_1r1w: write address %0d past depth %0d", i_waddr, DEPTH);
  a_raddr_range :
  assert property (@(posedge i_clk) armed && i_re |-> (int'(i_raddr) < DEPTH))
  else $error("gfh_ram_1r1w: read address %0d past depth %0d", i_raddr, DEPTH);
`endif

endmodule
