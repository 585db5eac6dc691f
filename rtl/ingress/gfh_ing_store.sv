// Core-domain frame store: packs beats into 128-bit words, commits good frames, rolls back others.
module gfh_ing_store
  import gfh_pkg::*;
  import gfh_ing_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input time_t i_now,

    // CROSSING FIFO READ SIDE
    input  logic      i_beat_valid,
    input  ing_beat_t i_beat,
    output logic      o_beat_ready,
    input  logic      i_mac_rst,     // MAC side in reset, synchronized

    // COMMITTED FRAMES
    output logic      o_desc_valid,
    output ing_desc_t o_desc,
    input  logic      i_desc_ready,

    // WORD READS
    input  logic                    i_rd_req,
    input  logic [STORE_ADDR_W-1:0] i_rd_addr,
    output logic                    o_rd_gnt,
    output logic [STORE_WORD_W-1:0] o_rd_data,  // one cycle after the grant
    input  logic [  STORE_ADDR_W:0] i_release,  // first word the parser still needs

    // EVENTS
    output logic o_ev_commit,
    output logic o_ev_mac_error,
    output logic o_ev_drop,
    output logic o_ev_cut
);

  // Full beats before a frame passes MAX_FRAME_BYTES, and the bytes a last beat may add then
  localparam int unsigned BEATS_W = FRAME_LEN_W - 3;
  localparam int unsigned MAX_FULL_BEATS = MAX_FRAME_BYTES / 8;
  localparam int unsigned MAX_TAIL_BYTES = MAX_FRAME_BYTES % 8;

  // BEAT REGISTER
  logic      beat_valid_r;
  ing_beat_t beat_r;

  assign o_beat_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) beat_valid_r <= 1'b0;
    else beat_valid_r <= i_beat_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) beat_r <= i_beat;
  end

  // FRAME STATE
  logic                     in_frame_r;
  logic                     half_r;  // low half of the word is held
  logic [        MAC_W-1:0] low_r;
  logic [      BEATS_W-1:0] beats_r;
  logic [FRAME_WORDS_W-1:0] words_r;
  logic                     drop_r;  // store full or frame too long
  logic [   STORE_ADDR_W:0] wr_ptr_r;
  logic [   STORE_ADDR_W:0] commit_ptr_r;

  // WRITE AND COMMIT REGISTERS
  logic                     wreq_r;
  logic [ STORE_ADDR_W-1:0] waddr_r;
  logic [ STORE_WORD_W-1:0] wdata_r;
  logic                     commit_r;
  logic [FRAME_WORDS_W-1:0] commit_words_r;
  logic [  FRAME_LEN_W-1:0] commit_length_r;

  // SIDE FIFO STATE
  logic [    DESC_ADDR_W:0] side_wr_r;
  logic [    DESC_ADDR_W:0] side_rd_r;
  logic                     side_full;

  // BEAT DECODE
  logic [              3:0] beat_bytes;
  logic                     too_long;
  logic                     word_done;
  logic                     store_full;
  logic                     write_ok;
  logic                     drop_nxt;
  logic                     cut;
  logic [   STORE_ADDR_W:0] fill;

  always_comb begin
    beat_bytes = 4'd8;
    if (beat_r.last) begin
      beat_bytes = '0;
      for (int i = 0; i < MAC_KEEP_W; i++) beat_bytes = beat_bytes + 4'(beat_r.keep[i]);
    end
  end

  // Counting beats keeps the length check to a compare against constants.
  assign too_long = beat_r.last ? ((beats_r > BEATS_W'(MAX_FULL_BEATS)) ||
      ((beats_r == BEATS_W'(MAX_FULL_BEATS)) && (beat_bytes > 4'(MAX_TAIL_BYTES)))) :
      (beats_r >= BEATS_W'(MAX_FULL_BEATS));
  assign word_done = half_r || beat_r.last;
  assign fill = wr_ptr_r - i_release;
  assign store_full = fill[STORE_ADDR_W];
  assign side_full = (side_wr_r - side_rd_r) >= (DESC_ADDR_W + 1)'(DESC_DEPTH - 1);
  assign drop_nxt = drop_r || too_long || (word_done && store_full);
  assign write_ok = word_done && !drop_nxt;
  assign cut = i_mac_rst && (in_frame_r || beat_valid_r);

  // FRAME ASSEMBLY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r     <= 1'b0;
      half_r         <= 1'b0;
      beats_r        <= '0;
      words_r        <= '0;
      drop_r         <= 1'b0;
      wr_ptr_r       <= '0;
      commit_ptr_r   <= '0;
      wreq_r         <= 1'b0;
      commit_r       <= 1'b0;
      o_ev_mac_error <= 1'b0;
      o_ev_drop      <= 1'b0;
      o_ev_cut       <= 1'b0;
    end else begin
      wreq_r         <= 1'b0;
      commit_r       <= 1'b0;
      o_ev_mac_error <= 1'b0;
      o_ev_drop      <= 1'b0;
      o_ev_cut       <= cut;

      if (i_mac_rst) begin
        // The MAC side lost the rest of the frame with its reset.
        in_frame_r <= 1'b0;
        half_r     <= 1'b0;
        beats_r    <= '0;
        words_r    <= '0;
        drop_r     <= 1'b0;
        wr_ptr_r   <= commit_ptr_r;
      end else if (beat_valid_r) begin
        if (write_ok) begin
          wreq_r   <= 1'b1;
          wr_ptr_r <= wr_ptr_r + 1'b1;
          words_r  <= words_r + 1'b1;
        end

        if (beat_r.last) begin
          in_frame_r <= 1'b0;
          half_r     <= 1'b0;
          beats_r    <= '0;
          words_r    <= '0;
          drop_r     <= 1'b0;
          if (beat_r.err) begin
            o_ev_mac_error <= 1'b1;
            wr_ptr_r       <= commit_ptr_r;
          end else if (drop_nxt || side_full) begin
            o_ev_drop <= 1'b1;
            wr_ptr_r  <= commit_ptr_r;
          end else begin
            commit_r     <= 1'b1;
            commit_ptr_r <= wr_ptr_r + 1'b1;
          end
        end else begin
          in_frame_r <= 1'b1;
          half_r     <= !half_r;
          beats_r    <= too_long ? beats_r : beats_r + 1'b1;
          drop_r     <= drop_nxt;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r && !half_r) low_r <= beat_r.data;
    if (beat_valid_r && write_ok) begin
      waddr_r <= wr_ptr_r[STORE_ADDR_W-1:0];
      wdata_r <= half_r ? {beat_r.data, low_r} : {{MAC_W{1'b0}}, beat_r.data};
    end
    if (beat_valid_r && beat_r.last) begin
      commit_words_r  <= words_r + FRAME_WORDS_W'(write_ok);
      commit_length_r <= {beats_r, 3'b000} + FRAME_LEN_W'(beat_bytes);
    end
  end

  // FRAME RAM
  // Writes always win. At line rate they take about one cycle in three, and the parser reads
  // in the others.
  logic ram_en;
  logic [STORE_ADDR_W-1:0] ram_addr;

  assign o_rd_gnt = !wreq_r;
  assign ram_en   = wreq_r || i_rd_req;
  assign ram_addr = wreq_r ? waddr_r : i_rd_addr;

  gfh_ram_sp #(
      .DEPTH(STORE_WORDS),
      .WIDTH(STORE_WORD_W)
  ) u_frame_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (wreq_r),
      .i_addr (ram_addr),
      .i_wdata(wdata_r),
      .o_rdata(o_rd_data)
  );

  // SIDE FIFO OF COMMITTED FRAMES
  // The arrival time is taken in the cycle the frame's last word is written.
  ing_desc_t side_wdata;
  logic      side_re;
  logic      desc_valid_r;

  always_comb begin
    side_wdata.words   = commit_words_r;
    side_wdata.length  = commit_length_r;
    side_wdata.arrival = i_now;
  end

  // The RAM output register holds the head descriptor until the next read.
  assign side_re = (!desc_valid_r || i_desc_ready) && (side_wr_r != side_rd_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_wr_r    <= '0;
      side_rd_r    <= '0;
      desc_valid_r <= 1'b0;
    end else begin
      if (commit_r) side_wr_r <= side_wr_r + 1'b1;
      if (side_re) side_rd_r <= side_rd_r + 1'b1;
      desc_valid_r <= side_re || (desc_valid_r && !i_desc_ready);
    end
  end

  gfh_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(ing_desc_t))
  ) u_side_ram (
      .i_clk  (i_clk),
      .i_we   (commit_r),
      .i_waddr(side_wr_r[DESC_ADDR_W-1:0]),
      .i_wdata(side_wdata),
      .i_re   (side_re),
      .i_raddr(side_rd_r[DESC_ADDR_W-1:0]),
      .o_rdata(o_desc)
  );

  assign o_desc_valid = desc_valid_r;
  assign o_ev_commit  = commit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_store_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_ptr_r - i_release) <= (STORE_ADDR_W + 1)'(STORE_WORDS))
  else $error("gfh_ing_store: write pointer passed the parser");

  a_commit_behind_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_ptr_r - i_release) <= (wr_ptr_r - i_release));

  a_side_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (side_wr_r - side_rd_r) <= (DESC_ADDR_W + 1)'(DESC_DEPTH));

  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r && !beat_r.last |-> beat_r.keep == '1)
  else $error("gfh_ing_store: partial tkeep before tlast");
`endif

endmodule
