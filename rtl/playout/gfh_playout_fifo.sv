// Output FIFO of the play-out path, a RAM with a flop skid buffer in front of the radio port.
module gfh_playout_fifo #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 137,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITE
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,

    // READ
    output logic             o_rd_valid,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_rd_ready
);

  localparam int unsigned SKID_DEPTH = 3;
  localparam int unsigned SKID_W = 2;

  // RAM SIDE
  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [  ADDR_W:0] stored_r;  // words in the RAM
  logic              fetch;
  logic              fetch_r;  // RAM word arrives this cycle
  logic [ WIDTH-1:0] ram_rdata;

  // SKID SIDE
  logic [ WIDTH-1:0] skid_r                                  [SKID_DEPTH];
  logic [ WIDTH-1:0] skid_nxt                                [SKID_DEPTH];
  logic [SKID_W-1:0] skid_count_r;
  logic [SKID_W-1:0] skid_count_nxt;
  logic [SKID_W-1:0] skid_kept;
  logic              pop;

  // RAM FETCH
  // The fetch decision ignores i_rd_ready to keep the radio port off the RAM enable. A word is
  // fetched while at most two are held or on their way, so the third skid entry absorbs it.
  assign fetch = (stored_r != '0) && ((skid_count_r + SKID_W'(fetch_r)) < SKID_W'(SKID_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      fetch_r  <= 1'b0;
    end else begin
      if (i_wr_valid) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (fetch) rd_ptr_r <= rd_ptr_r + 1'b1;
      stored_r <= stored_r + (ADDR_W + 1)'(i_wr_valid) - (ADDR_W + 1)'(fetch);
      fetch_r  <= fetch;
    end
  end

  gfh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_wr_data),
      .i_re   (fetch),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata)
  );

  // SKID BUFFER
  // Entry 0 drives the port straight from a flop and the others shift down on a pop.
  assign pop = o_rd_valid && i_rd_ready;
  assign skid_kept = skid_count_r - SKID_W'(pop);
  assign skid_count_nxt = skid_kept + SKID_W'(fetch_r);

  always_comb begin
    for (int e = 0; e < SKID_DEPTH; e++) begin
      if (pop && (e < SKID_DEPTH - 1)) skid_nxt[e] = skid_r[e+1];
      else skid_nxt[e] = skid_r[e];
    end
    if (fetch_r) skid_nxt[skid_kept] = ram_rdata;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) skid_count_r <= '0;
    else skid_count_r <= skid_count_nxt;
  end

  // The skid entries are reset so that the port sidebands are known from reset on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < SKID_DEPTH; e++) skid_r[e] <= '0;
    end else begin
      for (int e = 0; e < SKID_DEPTH; e++) skid_r[e] <= skid_nxt[e];
    end
  end

  assign o_rd_valid = skid_count_r != '0;
  assign o_rd_data  = skid_r[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> stored_r < (ADDR_W + 1)'(DEPTH))
  else $error("gfh_playout_fifo: write into a full FIFO");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_r |-> skid_kept < SKID_W'(SKID_DEPTH))
  else $error("gfh_playout_fifo: RAM word arrived at a full skid buffer");

  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ))
  else $error("gfh_playout_fifo: read data changed before it was taken");
`endif

endmodule
