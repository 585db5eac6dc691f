// Single-port RAM wrapper with one-cycle read latency and no write mask.
module gfh_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem[i_addr] <= i_wdata;
      else rdata_r <= mem[i_addr];
    end
  end

  assign o_rdata = rdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The wrapper has no reset, so the checks start after the first edge, when the
  // caller's reset has cleared its random power-up state.
  logic armed;
  initial armed = 1'b0;
  always @(posedge i_clk) armed <= 1'b1;

  a_addr_range :
  assert property (@(posedge i_clk) armed && i_en |-> (int'(i_addr) < DEPTH))
  else $error("gfh_ram_sp: address %0d past depth %0d", i_addr, DEPTH);
`endif

endmodule
