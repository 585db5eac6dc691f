// Reads committed frames from the store, word by word, into a small queue for the parser.
module gfh_ing_fetch
  import gfh_pkg::*;
  import gfh_ing_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // COMMITTED FRAMES
    input  logic      i_desc_valid,
    input  ing_desc_t i_desc,
    output logic      o_desc_ready,

    // STORE READS
    output logic                    o_rd_req,
    output logic [STORE_ADDR_W-1:0] o_rd_addr,
    input  logic                    i_rd_gnt,
    input  logic [STORE_WORD_W-1:0] i_rd_data,
    output logic [  STORE_ADDR_W:0] o_release,

    // WORD QUEUE HEAD
    output logic      o_word_valid,
    output ing_word_t o_word,
    input  logic      i_word_pop
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PTR_W = 2;

  // FRAME WALK
  logic                          active_r;
  logic      [FRAME_WORDS_W-1:0] left_r;
  logic                          first_r;
  logic      [  FRAME_LEN_W-1:0] length_r;
  time_t                         arrival_r;
  logic      [   STORE_ADDR_W:0] addr_r;

  // QUEUE
  ing_word_t                     queue_r       [QUEUE_DEPTH];
  logic      [  QUEUE_PTR_W-1:0] queue_wr_r;
  logic      [  QUEUE_PTR_W-1:0] queue_rd_r;
  logic      [    QUEUE_PTR_W:0] queue_count_r;
  logic                          inflight_r;
  logic                          tag_first_r;
  logic                          tag_last_r;
  logic      [  FRAME_LEN_W-1:0] tag_length_r;
  time_t                         tag_arrival_r;

  logic                          credit;
  logic                          issue;
  logic                          frame_end;
  logic                          load;
  logic                          pop;

  // Queued words plus the read in flight never pass the queue depth.
  assign credit = (queue_count_r + (QUEUE_PTR_W + 1)'(inflight_r)) <
      (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);
  assign o_rd_req = active_r && credit;
  assign o_rd_addr = addr_r[STORE_ADDR_W-1:0];
  assign issue = o_rd_req && i_rd_gnt;
  assign frame_end = issue && (left_r == FRAME_WORDS_W'(1));
  assign o_desc_ready = !active_r || frame_end;
  assign load = o_desc_ready && i_desc_valid;
  assign o_release = addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      addr_r   <= '0;
    end else begin
      if (issue) addr_r <= addr_r + 1'b1;
      if (load) active_r <= 1'b1;
      else if (frame_end) active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      left_r    <= i_desc.words;
      first_r   <= 1'b1;
      length_r  <= i_desc.length;
      arrival_r <= i_desc.arrival;
    end else if (issue) begin
      left_r  <= left_r - 1'b1;
      first_r <= 1'b0;
    end
  end

  // READ TAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inflight_r <= 1'b0;
    else inflight_r <= issue;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      tag_first_r   <= first_r;
      tag_last_r    <= left_r == FRAME_WORDS_W'(1);
      tag_length_r  <= length_r;
      tag_arrival_r <= arrival_r;
    end
  end

  // QUEUE
  ing_word_t push_word;

  always_comb begin
    push_word.data    = i_rd_data;
    push_word.first   = tag_first_r;
    push_word.last    = tag_last_r;
    push_word.length  = tag_length_r;
    push_word.arrival = tag_arrival_r;
  end

  assign pop = i_word_pop && o_word_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else begin
      if (inflight_r) queue_wr_r <= queue_wr_r + 1'b1;
      if (pop) queue_rd_r <= queue_rd_r + 1'b1;
      queue_count_r <= queue_count_r + (QUEUE_PTR_W + 1)'(inflight_r) - (QUEUE_PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_r) queue_r[queue_wr_r] <= push_word;
  end

  assign o_word_valid = queue_count_r != '0;
  assign o_word = queue_r[queue_rd_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_count_r <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));

  a_desc_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_desc.words != '0);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_pop |-> o_word_valid);
`endif

endmodule
