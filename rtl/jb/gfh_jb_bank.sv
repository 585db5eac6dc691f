// One layer bank of the jitter buffer: write FIFO in front of a single-port data RAM.
module gfh_jb_bank
  import gfh_pkg::*;
  import gfh_jb_pkg::*;
#(
    parameter  int unsigned DEPTH = WR_FIFO_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITES
    input  logic   i_push,
    input  jb_wr_t i_push_word,
    output logic   o_full,

    // DUPLICATE PROBE
    input  sym_idx_t             i_probe_sym,
    input  logic     [PRB_W-1:0] i_probe_prb,
    output logic                 o_probe_hit,

    // THIRD WORD OF A PRB WRITTEN
    output logic                  o_done,
    output logic     [RING_W-1:0] o_done_pos,
    output sym_idx_t              o_done_sym,
    output logic     [ PRB_W-1:0] o_done_prb,

    // PLAY-OUT READ
    input  logic                   i_rd,
    input  logic [BANK_ADDR_W-1:0] i_rd_addr,
    output logic [     BEAT_W-1:0] o_rd_data
);

  localparam int unsigned ADDR_W = PTR_W - 1;

  // WRITE FIFO
  jb_wr_t             fifo_r   [DEPTH];
  logic   [DEPTH-1:0] used_r;
  logic   [PTR_W-1:0] wr_ptr_r;
  logic   [PTR_W-1:0] rd_ptr_r;
  logic   [PTR_W-1:0] level;
  logic               pop;
  jb_wr_t             head;

  assign level  = wr_ptr_r - rd_ptr_r;
  assign o_full = (level == PTR_W'(DEPTH));
  assign head   = fifo_r[rd_ptr_r[ADDR_W-1:0]];

  // Play-out reads own the port in their cycle, so a write waits.
  assign pop    = (level != '0) && !i_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      used_r   <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(i_push);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      for (int e = 0; e < DEPTH; e++) begin
        if (i_push && (wr_ptr_r[ADDR_W-1:0] == ADDR_W'(e))) used_r[e] <= 1'b1;
        else if (pop && (rd_ptr_r[ADDR_W-1:0] == ADDR_W'(e))) used_r[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) fifo_r[wr_ptr_r[ADDR_W-1:0]] <= i_push_word;
  end

  // DUPLICATE PROBE
  always_comb begin
    o_probe_hit = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (used_r[e] && (fifo_r[e].sym == i_probe_sym) && (fifo_r[e].prb == i_probe_prb)) begin
        o_probe_hit = 1'b1;
      end
    end
  end

  // WRITE DONE
  assign o_done     = pop && head.last;
  assign o_done_pos = head.pos;
  assign o_done_sym = head.sym;
  assign o_done_prb = head.prb;

  // DATA RAM
  gfh_ram_sp #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_rd || pop),
      .i_we   (!i_rd),
      .i_addr (i_rd ? i_rd_addr : head.addr),
      .i_wdata(head.data),
      .o_rdata(o_rd_data)
  );

  // ASSERTIONS
  if (DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("gfh_jb_bank: DEPTH %0d is not a power of two", DEPTH);
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("gfh_jb_bank: push into a full FIFO");
  a_used_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(used_r) == int'(level))
  else $error("gfh_jb_bank: entry flags disagree with the FIFO level");
  a_head_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (head.addr >= ring_base(
      head.pos
  )) && (int'(head.addr) < int'(ring_base(
      head.pos
  )) + JB_WORDS_PER_SYM))
  else $error("gfh_jb_bank: word address out of its ring slot");
`endif

endmodule
