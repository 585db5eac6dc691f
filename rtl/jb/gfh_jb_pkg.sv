// Sizes and the queued word format inside the DL jitter buffer.
package gfh_jb_pkg;

  import gfh_pkg::*;

  localparam int unsigned RING_W = $clog2(JB_RING);
  localparam int unsigned BANK_DEPTH = JB_RING * JB_WORDS_PER_SYM;  // 4,914 words
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned WORD_OFS_W = $clog2(JB_WORDS_PER_SYM);
  localparam int unsigned WR_FIFO_DEPTH = 4;  // per bank

  // Accepted word on its way to its bank
  typedef struct packed {
    logic [RING_W-1:0] pos;  // ring slot
    logic [BANK_ADDR_W-1:0] addr;
    sym_idx_t sym;
    logic [PRB_W-1:0] prb;
    logic last;  // third word of its PRB
    logic [BEAT_W-1:0] data;
  } jb_wr_t;

  // First word of ring slot pos
  function automatic logic [BANK_ADDR_W-1:0] ring_base(input logic [RING_W-1:0] pos);
    ring_base = BANK_ADDR_W'(pos) * BANK_ADDR_W'(JB_WORDS_PER_SYM);
  endfunction

  // pos + step modulo the ring, step 0..5
  function automatic logic [RING_W-1:0] ring_add(input logic [RING_W-1:0] pos,
                                                 input logic [RING_W-1:0] step);
    logic [  RING_W:0] sum;
    logic [RING_W-1:0] wrapped;
    sum = {1'b0, pos} + {1'b0, step};
    wrapped = RING_W'(sum - (RING_W + 1)'(JB_RING));
    ring_add = (sum >= (RING_W + 1)'(JB_RING)) ? wrapped : RING_W'(sum);
  endfunction

endpackage
