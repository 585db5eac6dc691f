// Valid bitmap of the DL jitter buffer, followed for one stream, symbol and PRB.
module gfh_jb_bitmap_check
  import gfh_pkg::*;
  import gfh_jb_pkg::*;
#(
    parameter int unsigned NPRB_MAX = 2,
    parameter int unsigned TRACK_STREAM = 5,  // carrier 1, layer 1
    parameter int unsigned OTHER_STREAM = 4,  // shares the ring slot tags
    parameter int unsigned WRITE_BOUND = 6,  // cycles from the third word queued to its write
    localparam int unsigned FIFO_DEPTH = WR_FIFO_DEPTH,
    localparam int unsigned PTR_W = $clog2(FIFO_DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // HEAD AND READ PORTS
    input logic                  i_release,
    input logic                  i_rebase,
    input sym_idx_t              i_rebase_sym,
    input logic                  i_rd_req,
    input logic     [ CAR_W-1:0] i_rd_carrier,
    input logic     [ PRB_W-1:0] i_rd_prb,
    input logic     [       1:0] i_rd_word,
    input logic     [NLAYER-1:0] o_rd_vbit,

    // WINDOW OUTPUT AND DECISION STAGE
    input logic                                 win_valid,
    input dl_uword_t                            win_word,
    input logic      [NPRB_MAX-1:0]             win_prb_bit,
    input logic                                 stall,
    input logic                                 fire,
    input logic                                 first_word,
    input logic                                 accept,
    input logic                                 q_valid_r,
    input dl_uword_t                            q_word_r,
    input logic                                 q_early_r,
    input logic                                 q_late_r,
    input logic      [ JB_RING-1:0]             bits_now,
    input logic      [ NSTREAM-1:0]             prb_accept_r,
    input logic      [ NSTREAM-1:0][RING_W-1:0] prb_pos_r,

    // RING
    input logic                                              head_valid_r,
    input sym_idx_t                                          head_r,
    input logic     [ RING_W-1:0]                            head_pos_r,
    input sym_idx_t [JB_RING-1:0]                            ring_sym_r,
    input logic     [JB_RING-1:0]                            tag_valid_r,
    input sym_idx_t [JB_RING-1:0]                            tag_r,
    input logic     [NSTREAM-1:0][JB_RING-1:0][NPRB_MAX-1:0] vbit_r,

    // BANK OF THE TRACKED STREAM
    input logic     [   NSTREAM-1:0]             bank_push,
    input jb_wr_t                                bank_word,
    input logic     [   NSTREAM-1:0]             bank_done,
    input sym_idx_t [   NSTREAM-1:0]             bank_done_sym,
    input logic     [   NSTREAM-1:0][ PRB_W-1:0] bank_done_prb,
    input logic     [   NSTREAM-1:0]             done_r,
    input logic     [   NSTREAM-1:0][RING_W-1:0] done_pos_r,
    input sym_idx_t [   NSTREAM-1:0]             done_sym_r,
    input logic     [   NSTREAM-1:0][ PRB_W-1:0] done_prb_r,
    input jb_wr_t                                fifo_r       [FIFO_DEPTH],
    input logic     [FIFO_DEPTH-1:0]             used_r,
    input logic     [     PTR_W-1:0]             wr_ptr_r,
    input logic     [     PTR_W-1:0]             rd_ptr_r
);

  localparam int unsigned AGE_W = $clog2(WRITE_BOUND + 1);
  localparam int unsigned LAST_WORD = JB_WORDS_PER_PRB - 1;
  localparam int unsigned SYM_NEAR = 8;
  localparam int unsigned RETURN_GAP = 8;

  // TRACKED PRB
  // The symbol and PRB are registers that hold their value and have no reset, so the solver
  // picks them once. The stream is fixed, because the banks are identical and a free stream would
  // bring the queued words of all eight into the proof.
  logic     [STREAM_W-1:0] track_stream;
  sym_idx_t                track_sym;
  logic     [   PRB_W-1:0] track_prb;
  logic     [   CAR_W-1:0] track_carrier;
  logic     [         1:0] track_layer;

  assign track_stream  = STREAM_W'(TRACK_STREAM);
  assign track_carrier = CAR_W'(TRACK_STREAM / NLAYER);
  assign track_layer   = 2'(TRACK_STREAM % NLAYER);

  always_ff @(posedge i_clk) begin
    track_sym <= track_sym;
    track_prb <= track_prb;
  end

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // RESIDENCY
  // The tracked symbol is in the ring while a ring slot serves it. The ring layout check ties the
  // slots to the 6 symbols from the head on. Leaving the ring ends a residency, and a later
  // return starts a new one.
  logic              in_ring;
  logic [RING_W-1:0] track_slot;
  logic              at_head;
  logic              in_ring_r;
  logic [       3:0] out_age_r;  // cycles out of the ring, saturating
  logic              stale_word;  // a word of the tracked PRB queued

  always_comb begin
    in_ring    = 1'b0;
    track_slot = '0;
    for (int r = 0; r < JB_RING; r++) begin
      if (head_valid_r && (ring_sym_r[r] == track_sym)) begin
        in_ring    = 1'b1;
        track_slot = RING_W'(r);
      end
    end
  end

  assign at_head = head_valid_r && (head_r == track_sym);
  assign stale_word = bank_push[track_stream] && (bank_word.sym == track_sym) &&
      (bank_word.prb == track_prb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_ring_r <= 1'b0;
      out_age_r <= '1;
    end else begin
      in_ring_r <= in_ring;
      if (in_ring || stale_word) out_age_r <= '0;
      else if (out_age_r != '1) out_age_r <= out_age_r + 1'b1;
    end
  end

  // INPUT RULES
  // The window pipeline is left out and its output is free. Words come for the tracked stream
  // and one other of its carrier, and the banks of the other six are cut. Words of a PRB reach
  // the decision stage in order 0, 1, 2 with nothing between them, as the decompressor sends
  // them and the pipeline keeps them. A read of a carrier follows the last one by at least 8
  // cycles. Symbol indices stay within 8 of the period wrap, which keeps the modular sums in the
  // proof and the search small.
  //
  // A symbol that leaves the ring does not come back within 8 cycles, nor within 8 cycles of a
  // word of the tracked PRB being queued while it is out, nor while that PRB is half way
  // through the decision stage. Play-out never moves the head back onto one of the 6 symbols
  // behind it, releases a symbol at most every 6 cycles and rebases at most every 9. A symbol
  // passed over by a release or a forward rebase therefore needs a later rebase to return, and
  // one left ahead by a backward rebase needs two releases. The words of one PRB arrive within a
  // few cycles of each other.
  logic                          load;
  logic                          last_valid_r;
  dl_uword_t                     last_r;
  logic      [NCARRIER-1:0][3:0] rd_gap_r;

  // The tracked PRB has words still to pass the decision stage after its first.
  logic                          prb_open;

  assign prb_open = last_valid_r && (last_r.stream == track_stream) &&
      (last_r.sym_idx == track_sym) && (last_r.prb == track_prb) &&
      !(q_valid_r && (last_r.word == 2'd0)) && ((last_r.word != 2'(LAST_WORD)) || q_valid_r);

  // The ring task takes every symbol index.
  function automatic logic near_wrap(input sym_idx_t sym);
`ifdef GFH_RING_TASK
    near_wrap = (int'(sym) < SYM_PER_PERIOD);
`else
    near_wrap = (int'(sym) < SYM_NEAR) ||
        ((int'(sym) >= SYM_PER_PERIOD - SYM_NEAR) && (int'(sym) < SYM_PER_PERIOD));
`endif
  endfunction

  assign load = win_valid && !stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_valid_r <= 1'b0;
    else if (load) last_valid_r <= 1'b1;
    if (load) last_r <= win_word;
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NCARRIER; c++) begin
      if (!i_rst_n) rd_gap_r[c] <= 4'd8;
      else if (i_rd_req && (i_rd_carrier == CAR_W'(c))) rd_gap_r[c] <= '0;
      else if (rd_gap_r[c] != 4'd8) rd_gap_r[c] <= rd_gap_r[c] + 4'd1;
    end
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
    assume (near_wrap(track_sym));
    assume (int'(track_prb) < NPRB_MAX);
    assume (near_wrap(i_rebase_sym));
    if (win_valid) begin
      assume ((win_word.stream == track_stream) || (win_word.stream == STREAM_W'(OTHER_STREAM)));
      assume (near_wrap(win_word.sym_idx));
      assume (int'(win_word.prb) < NPRB_MAX);
      assume (int'(win_word.word) < JB_WORDS_PER_PRB);
      assume (win_prb_bit == (NPRB_MAX'(1) << win_word.prb));
    end
    if (load) begin
      if (!last_valid_r || (last_r.word == 2'(LAST_WORD)))
        assume (win_word.word == 2'd0);
        else begin
          assume (win_word.word == last_r.word + 2'd1);
          assume (win_word.stream == last_r.stream);
          assume (win_word.sym_idx == last_r.sym_idx);
          assume (win_word.prb == last_r.prb);
        end
    end
    if (i_rd_req) begin
      assume (int'(i_rd_prb) < NPRB_MAX);
      assume (int'(i_rd_word) < JB_WORDS_PER_PRB);
      assume (rd_gap_r[i_rd_carrier] == 4'd8);
    end
    if (i_rst_n && in_ring && !in_ring_r) assume ((out_age_r >= 4'(RETURN_GAP)) && !prb_open);
  end

  // SHADOW OF THE TRACKED PRB
  logic             decided;  // its first word judged
  logic             queued;  // its third word queued in the bank
  logic             written;  // its third word written to the RAM
  logic             kept;
  logic             kept_r;  // accepted in this residency
  logic             open_r;  // accepted, third word not yet queued
  logic             written_r;  // third word written in this residency
  logic             visible_r;  // and its valid bit set since
  logic             queued_r;
  logic [AGE_W-1:0] age_r;  // cycles since the third word was queued
  logic             accepted_r;  // result of the last first word of the stream
  logic             mine_r;  // and that word was the tracked PRB's

  assign decided = fire && first_word && (q_word_r.stream == track_stream) &&
      (q_word_r.sym_idx == track_sym) && (q_word_r.prb == track_prb);
  assign queued = bank_push[track_stream] && bank_word.last && (bank_word.sym == track_sym) &&
      (bank_word.prb == track_prb);
  assign written = bank_done[track_stream] && (bank_done_sym[track_stream] == track_sym) &&
      (bank_done_prb[track_stream] == track_prb);
  assign kept = kept_r && in_ring;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !in_ring) begin
      kept_r    <= 1'b0;
      open_r    <= 1'b0;
      written_r <= 1'b0;
      visible_r <= 1'b0;
      queued_r  <= 1'b0;
      age_r     <= '0;
    end else begin
      if (decided && accept) kept_r <= 1'b1;
      if (decided && accept) open_r <= 1'b1;
      else if (queued) open_r <= 1'b0;
      if (written && kept) written_r <= 1'b1;
      visible_r <= written_r;
      if (queued && kept) queued_r <= 1'b1;
      if (queued_r && (age_r != AGE_W'(WRITE_BOUND))) age_r <= age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= 1'b0;
      mine_r     <= 1'b0;
    end else if (fire && first_word && (q_word_r.stream == track_stream)) begin
      accepted_r <= accept;
      mine_r     <= decided;
    end
  end

  // READS
  // A read samples the valid bits one cycle after the request and returns them two cycles later.
  logic rd1_r;
  logic rd2_r;
  logic rd3_r;
  logic rd2_match_r;
  logic rd3_match_r;
  logic rd2_kept_r;
  logic rd3_kept_r;
  logic rd2_visible_r;
  logic rd3_visible_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd1_r <= 1'b0;
      rd2_r <= 1'b0;
      rd3_r <= 1'b0;
    end else begin
      rd1_r <= i_rd_req && (i_rd_carrier == track_carrier) && (i_rd_prb == track_prb);
      rd2_r <= rd1_r;
      rd3_r <= rd2_r;
    end
    rd2_match_r   <= at_head;
    rd2_kept_r    <= kept;
    rd2_visible_r <= visible_r && in_ring;
    rd3_match_r   <= rd2_match_r;
    rd3_kept_r    <= rd2_kept_r;
    rd3_visible_r <= rd2_visible_r;
  end

`ifndef GFH_RING_TASK
  // PROPERTIES
  // A PRB inside its window and ring is kept exactly when it was not kept already in this
  // residency, so none is lost at the decision and none is kept twice. A read of the head shows
  // the PRB valid only when it was kept in this residency, and always once its third word is
  // written, which happens within WRITE_BOUND cycles of being queued.
  always_comb begin
    if (i_rst_n && !init_r) begin
      if (decided) a_decision : assert (accept == (!q_early_r && !q_late_r && in_ring && !kept));
      if (rd3_r && rd3_match_r) begin
        a_read_only_kept : assert (!o_rd_vbit[track_layer] || rd3_kept_r);
        a_read_written : assert (o_rd_vbit[track_layer] || !rd3_visible_r);
      end
      a_write_bound : assert (!in_ring || (age_r != AGE_W'(WRITE_BOUND)) || written_r);
    end
  end
`endif

  // RING LAYOUT
  // The head is a symbol index, and slot head_pos + k serves symbol head + k. The ring task
  // proves this, and the bitmap task takes it as given, because the modular sums slow every step
  // of the bitmap proof.
  logic layout_ok;

  always_comb begin
    layout_ok = (int'(head_pos_r) < JB_RING) && (int'(head_r) < SYM_PER_PERIOD);
    for (int k = 0; k < JB_RING; k++) begin
      if (ring_sym_r[ring_add(head_pos_r, RING_W'(k))] != sym_add(head_r, sym_idx_t'(k))) begin
        layout_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (i_rst_n && !init_r) begin
`ifdef GFH_RING_TASK
      a_ring_layout : assert (layout_ok);
`else
      m_ring_layout : assume (layout_ok);
`endif
    end
  end

`ifndef GFH_RING_TASK
  // SUPPORTING INVARIANTS
  logic                  bit_now;  // valid bit of the tracked PRB in its slot
  logic                  pending;  // third word written, valid bit not yet set
  logic [FIFO_DEPTH-1:0] in_fifo;  // entries that hold a word of the tracked PRB

  assign bit_now = in_ring && vbit_r[track_stream][track_slot][track_prb];
  assign pending = done_r[track_stream] && (done_sym_r[track_stream] == track_sym) &&
      (done_prb_r[track_stream] == track_prb);

  logic tags_ok;  // tagged slots hold their own symbol, untagged ones no bit
  logic bits_ok;  // the decision sees the current valid bits
  logic fifo_slot_ok;  // queued words of the tracked PRB go to its slot

  logic used_ok;  // entries from the read to the write pointer are in use

  always_comb begin
    used_ok = ((wr_ptr_r - rd_ptr_r) <= PTR_W'(FIFO_DEPTH));
    for (int e = 0; e < FIFO_DEPTH; e++) begin
      if (used_r[e] != ((PTR_W'(e - int'(rd_ptr_r)) & PTR_W'(FIFO_DEPTH - 1)) <
          (wr_ptr_r - rd_ptr_r))) begin
        used_ok = 1'b0;
      end
    end
  end

  always_comb begin
    fifo_slot_ok = 1'b1;
    for (int e = 0; e < FIFO_DEPTH; e++) begin
      in_fifo[e] = used_r[e] && (fifo_r[e].sym == track_sym) && (fifo_r[e].prb == track_prb);
      if (in_fifo[e] && (fifo_r[e].pos != track_slot)) fifo_slot_ok = 1'b0;
    end
    tags_ok = 1'b1;
    bits_ok = 1'b1;
    for (int r = 0; r < JB_RING; r++) begin
      if (tag_valid_r[r] && !(head_valid_r && (tag_r[r] == ring_sym_r[r]))) tags_ok = 1'b0;
      if (!tag_valid_r[r] && (vbit_r[track_stream][r] != '0)) tags_ok = 1'b0;
      if (bits_now[r] != vbit_r[q_word_r.stream][r][q_word_r.prb]) bits_ok = 1'b0;
    end
  end

  always_comb begin
    if (i_rst_n && !init_r) begin
      a_tags : assert (tags_ok);
      a_used : assert (used_ok);
      if (q_valid_r) begin
        a_bits_now : assert (bits_ok);
        a_q_last :
        assert (last_valid_r && (q_word_r.stream == last_r.stream) &&
            (q_word_r.sym_idx == last_r.sym_idx) && (q_word_r.prb == last_r.prb) &&
            (q_word_r.word == last_r.word));
      end
      if (last_valid_r) begin
        a_last_range :
        assert (((last_r.stream == track_stream) ||
            (last_r.stream == STREAM_W'(OTHER_STREAM))) && near_wrap(
            last_r.sym_idx
        ) && (int'(last_r.prb) < NPRB_MAX) && (int'(last_r.word) < JB_WORDS_PER_PRB));
      end
      a_accepted : assert (prb_accept_r[track_stream] == accepted_r);
      if (last_valid_r && (last_r.stream == track_stream) && !(q_valid_r && (last_r.word == '0)))
      begin
        a_mine : assert (mine_r == ((last_r.sym_idx == track_sym) && (last_r.prb == track_prb)));
      end
      if (bit_now) a_bit_kept : assert (kept);
      if (kept) a_kept_tagged : assert (tag_valid_r[track_slot]);
      if (in_ring && visible_r) a_visible : assert (bit_now);
      if (in_ring && written_r) a_written : assert (bit_now || pending);
      if (in_ring && pending) a_pending : assert (kept && (done_pos_r[track_stream] == track_slot));
      if (in_ring && (in_fifo != '0)) a_fifo_kept : assert (kept && fifo_slot_ok);
      if (!in_ring && (in_fifo != '0)) a_fifo_stale : assert (out_age_r < 4'(RETURN_GAP - 2));
      if (in_ring) a_open : assert (open_r == (prb_open && mine_r && accepted_r));
      if (in_ring && open_r) a_open_slot : assert (prb_pos_r[track_stream] == track_slot);
      if (kept && !open_r) a_held : assert (bit_now || pending || (in_fifo != '0));
      if (in_ring && queued_r && !written_r) a_queued : assert (in_fifo != '0);
      if (!queued_r) a_age_idle : assert (age_r == '0);
      if (open_r || queued_r || written_r || visible_r) a_shadow : assert (kept_r);
      if (visible_r) a_shadow_written : assert (written_r);
    end
  end
`endif

endmodule

// Jitter buffer at two PRBs per symbol
module gfh_jb_formal
  import gfh_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input tb_state_t             i_tb,
    input cfg_t                  i_cfg,
    input logic                  i_wr_valid,
    input dl_uword_t             i_wr,
    input logic                  i_release,
    input logic                  i_rebase,
    input sym_idx_t              i_rebase_sym,
    input logic                  i_rd_req,
    input logic      [CAR_W-1:0] i_rd_carrier,
    input logic      [PRB_W-1:0] i_rd_prb,
    input logic      [      1:0] i_rd_word
);

  logic                              wr_ready;
  logic                              head_valid;
  sym_idx_t                          head_sym;
  logic     [NLAYER-1:0][BEAT_W-1:0] rd_data;
  logic     [NLAYER-1:0]             rd_vbit;
  cnt_inc_t                          cnt_inc;

  gfh_dl_jb #(
      .NPRB_MAX(2)
  ) u_jb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tb        (i_tb),
      .i_cfg       (i_cfg),
      .i_wr_valid  (i_wr_valid),
      .i_wr        (i_wr),
      .o_wr_ready  (wr_ready),
      .o_head_valid(head_valid),
      .o_head_sym  (head_sym),
      .i_release   (i_release),
      .i_rebase    (i_rebase),
      .i_rebase_sym(i_rebase_sym),
      .i_rd_req    (i_rd_req),
      .i_rd_carrier(i_rd_carrier),
      .i_rd_prb    (i_rd_prb),
      .i_rd_word   (i_rd_word),
      .o_rd_data   (rd_data),
      .o_rd_vbit   (rd_vbit),
      .o_cnt_inc   (cnt_inc)
  );

endmodule

// The bank index is the checker's TRACK_STREAM.
bind gfh_dl_jb gfh_jb_bitmap_check #(
    .NPRB_MAX(NPRB_MAX)
) u_bitmap_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_release    (i_release),
    .i_rebase     (i_rebase),
    .i_rebase_sym (i_rebase_sym),
    .i_rd_req     (i_rd_req),
    .i_rd_carrier (i_rd_carrier),
    .i_rd_prb     (i_rd_prb),
    .i_rd_word    (i_rd_word),
    .o_rd_vbit    (o_rd_vbit),
    .win_valid    (win_valid),
    .win_word     (win_word),
    .win_prb_bit  (win_prb_bit),
    .stall        (stall),
    .fire         (fire),
    .first_word   (first_word),
    .accept       (accept),
    .q_valid_r    (q_valid_r),
    .q_word_r     (q_word_r),
    .q_early_r    (q_early_r),
    .q_late_r     (q_late_r),
    .bits_now     (bits_now),
    .prb_accept_r (prb_accept_r),
    .prb_pos_r    (prb_pos_r),
    .head_valid_r (head_valid_r),
    .head_r       (head_r),
    .head_pos_r   (head_pos_r),
    .ring_sym_r   (ring_sym_r),
    .tag_valid_r  (tag_valid_r),
    .tag_r        (tag_r),
    .vbit_r       (vbit_r),
    .bank_push    (bank_push),
    .bank_word    (bank_word),
    .bank_done    (bank_done),
    .bank_done_sym(bank_done_sym),
    .bank_done_prb(bank_done_prb),
    .done_r       (done_r),
    .done_pos_r   (done_pos_r),
    .done_sym_r   (done_sym_r),
    .done_prb_r   (done_prb_r),
    .fifo_r       (g_bank[5].u_bank.fifo_r),
    .used_r       (g_bank[5].u_bank.used_r),
    .wr_ptr_r     (g_bank[5].u_bank.wr_ptr_r),
    .rd_ptr_r     (g_bank[5].u_bank.rd_ptr_r)
);
