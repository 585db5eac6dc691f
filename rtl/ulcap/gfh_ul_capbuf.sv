// Two-symbol capture buffer, one single-port bank per UL stream and symbol parity.
module gfh_ul_capbuf
  import gfh_pkg::*;
#(
    localparam int unsigned WORDS_PER_PRB = 6,
    localparam int unsigned DEPTH = NPRB_MAX * WORDS_PER_PRB,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITE, ONE WORD PER LAYER OF ONE CARRIER
    input logic [NLAYER-1:0]            i_wr_en,
    input logic [ CAR_W-1:0]            i_wr_carrier,
    input logic                         i_wr_parity,
    input logic [ADDR_W-1:0]            i_wr_addr,
    input logic [NLAYER-1:0][MAC_W-1:0] i_wr_data,

    // READ
    input  logic                i_rd_req,
    input  logic [STREAM_W-1:0] i_rd_stream,
    input  logic                i_rd_parity,
    input  logic [   PRB_W-1:0] i_rd_prb,
    input  logic [         2:0] i_rd_word,
    output logic                o_rd_gnt,
    output logic [   MAC_W-1:0] o_rd_data
);

  localparam int unsigned NBANK = 2 * NSTREAM;
  localparam int unsigned BANK_W = $clog2(NBANK);

  // READ ADDRESS
  logic [BANK_W-1:0] rd_bank;
  logic [ADDR_W-1:0] rd_addr;

  assign rd_bank = {i_rd_stream, i_rd_parity};
  assign rd_addr = (ADDR_W'(i_rd_prb) << 2) + (ADDR_W'(i_rd_prb) << 1) + ADDR_W'(i_rd_word);

  // BANKS
  logic [NBANK-1:0]            bank_write;
  logic [NBANK-1:0][MAC_W-1:0] bank_rdata;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    localparam int unsigned STREAM = b / 2;
    localparam int unsigned LAYER = STREAM % NLAYER;
    localparam int unsigned CARRIER = STREAM / NLAYER;
    localparam int unsigned PARITY = b % 2;

    logic read;

    assign bank_write[b] = i_wr_en[LAYER] && (i_wr_carrier == CAR_W'(CARRIER)) &&
        (i_wr_parity == 1'(PARITY));
    assign read = i_rd_req && (rd_bank == BANK_W'(b)) && !bank_write[b];

    gfh_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(MAC_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_write[b] || read),
        .i_we   (bank_write[b]),
        .i_addr (bank_write[b] ? i_wr_addr : rd_addr),
        .i_wdata(i_wr_data[LAYER]),
        .o_rdata(bank_rdata[b])
    );
  end

  // GRANT AND READ DATA
  // A write owns its bank for the cycle, so the read waits and is granted later. The word is
  // registered beside its bank and the bank mux comes after the register, because the banks span
  // the whole unit. The macro read and the mux with its long wire then fall in different cycles,
  // and the latency stays CAPBUF_RD_LAT.
  logic                         rd_pending_r;
  logic [BANK_W-1:0]            rd_bank_r;
  logic [BANK_W-1:0]            data_bank_r;
  logic [ NBANK-1:0][MAC_W-1:0] bank_data_r;

  assign o_rd_gnt = i_rd_req && !bank_write[rd_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd_pending_r <= 1'b0;
    else rd_pending_r <= o_rd_gnt;
  end

  always_ff @(posedge i_clk) begin
    if (o_rd_gnt) rd_bank_r <= rd_bank;
    if (rd_pending_r) data_bank_r <= rd_bank_r;
    for (int b = 0; b < NBANK; b++) begin
      if (rd_pending_r && (rd_bank_r == BANK_W'(b))) bank_data_r[b] <= bank_rdata[b];
    end
  end

  assign o_rd_data = bank_data_r[data_bank_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_req |-> (i_rd_prb < PRB_W'(NPRB_MAX)) && (i_rd_word < 3'(WORDS_PER_PRB)))
  else $error("gfh_ul_capbuf: read of PRB %0d word %0d out of range", i_rd_prb, i_rd_word);

  a_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_wr_en |-> (i_wr_addr < ADDR_W'(DEPTH)))
  else $error("gfh_ul_capbuf: write address %0d out of range", i_wr_addr);
`endif

endmodule
