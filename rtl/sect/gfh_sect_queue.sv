// Record queue of one section table lane, with the head record on the RAM output.
module gfh_sect_queue
  import gfh_sect_pkg::*;
#(
    parameter  int unsigned DEPTH = QUEUE_DEPTH,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_push,
    input  sect_rec_t i_push_rec,
    output logic      o_full,
    output logic      o_valid,
    output sect_rec_t o_rec,
    input  logic      i_pop
);

  localparam int unsigned ADDR_W = PTR_W - 1;

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;  // next record to fetch from the RAM
  logic             head_valid_r;  // RAM output holds the head record
  logic [PTR_W-1:0] stored;
  logic             write;
  logic             fetch;

  // POINTERS
  // The head waits in the RAM output register, and it counts toward the DEPTH records the queue
  // holds.
  assign stored = wr_ptr_r - rd_ptr_r;
  assign o_full = ((stored + PTR_W'(head_valid_r)) == PTR_W'(DEPTH));
  assign write  = i_push && !o_full;
  assign fetch  = (stored != '0) && (!head_valid_r || i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      head_valid_r <= 1'b0;
    end else begin
      wr_ptr_r     <= wr_ptr_r + PTR_W'(write);
      rd_ptr_r     <= rd_ptr_r + PTR_W'(fetch);
      head_valid_r <= fetch || (head_valid_r && !i_pop);
    end
  end

  assign o_valid = head_valid_r;

  // STORAGE
  gfh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(sect_rec_t))
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (write),
      .i_waddr(wr_ptr_r[ADDR_W-1:0]),
      .i_wdata(i_push_rec),
      .i_re   (fetch),
      .i_raddr(rd_ptr_r[ADDR_W-1:0]),
      .o_rdata(o_rec)
  );

  // ASSERTIONS
  if (DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("gfh_sect_queue: DEPTH %0d is not a power of two", DEPTH);
  end

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r)
  else $error("gfh_sect_queue: pop of an empty queue");
  logic [PTR_W-1:0] held;

  assign held = stored + PTR_W'(head_valid_r);

  a_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= PTR_W'(DEPTH))
  else $error("gfh_sect_queue: %0d records held in %0d entries", held, DEPTH);
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r && !i_pop |=> $stable(
      o_rec
  ))
  else $error("gfh_sect_queue: head record changed before its pop");
`endif

endmodule
