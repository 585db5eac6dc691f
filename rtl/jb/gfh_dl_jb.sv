// DL jitter buffer, a six-symbol ring per layer stream with per-PRB valid bitmaps.
module gfh_dl_jb
  import gfh_pkg::*;
  import gfh_jb_pkg::*;
#(
    parameter int unsigned NPRB_MAX = gfh_pkg::NPRB_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // TIME AND CONFIGURATION
    input tb_state_t i_tb,
    input cfg_t      i_cfg,

    // WRITES FROM THE DECOMPRESSOR
    input  logic      i_wr_valid,
    input  dl_uword_t i_wr,
    output logic      o_wr_ready,

    // HEAD
    output logic     o_head_valid,
    output sym_idx_t o_head_sym,
    input  logic     i_release,
    input  logic     i_rebase,
    input  sym_idx_t i_rebase_sym,

    // PLAY-OUT READ
    input  logic                          i_rd_req,
    input  logic [ CAR_W-1:0]             i_rd_carrier,
    input  logic [ PRB_W-1:0]             i_rd_prb,
    input  logic [       1:0]             i_rd_word,
    output logic [NLAYER-1:0][BEAT_W-1:0] o_rd_data,
    output logic [NLAYER-1:0]             o_rd_vbit,

    // EVENTS
    output cnt_inc_t o_cnt_inc
);

  localparam int unsigned DIST_W = SYMIDX_W + 1;
  localparam int unsigned CNT_PER_STREAM = 8;  // DL stream counter stride
  localparam int unsigned LAST_WORD = JB_WORDS_PER_PRB - 1;
  localparam int unsigned PRB_IDX_W = $clog2(NPRB_MAX);  // bit of a valid bitmap

  // RING STATE
  // ring_sym_r holds the symbol that each ring slot serves, head + (slot - head_pos) mod 6, so a
  // word finds its slot by comparing symbol indices and never reduces one modulo 6.
  logic                                                   run_r;
  logic                                                   head_valid_r;
  sym_idx_t                                               head_r;
  logic      [     RING_W-1:0]                            head_pos_r;
  sym_idx_t  [    JB_RING-1:0]                            ring_sym_r;
  logic      [    JB_RING-1:0]                            tag_valid_r;
  sym_idx_t  [    JB_RING-1:0]                            tag_r;
  logic      [    NSTREAM-1:0][JB_RING-1:0][NPRB_MAX-1:0] vbit_r;

  // REBASE PIPELINE
  logic                                                   rb1_valid_r;
  sym_idx_t                                               rb1_sym_r;
  logic                                                   rb2_valid_r;
  sym_idx_t                                               rb2_sym_r;
  logic                                                   rb2_forward_r;
  logic                                                   rb2_backward_r;
  logic      [     RING_W-1:0]                            rb2_step_r;
  sym_idx_t  [    JB_RING-1:0]                            rb2_cand_r;
  logic                                                   rebase_apply;

  // RING UPDATES
  logic                                                   release_do;
  logic      [    JB_RING-1:0]                            slot_clear;
  logic      [    JB_RING-1:0]                            kept;
  logic      [     RING_W-1:0]                            rebase_pos;
  sym_idx_t  [    JB_RING-1:0]                            rebase_ring;

  // WRITE PATH
  logic                                                   stall;
  logic                                                   take;
  logic                                                   win_valid;
  dl_uword_t                                              win_word;
  logic                                                   win_late;
  logic                                                   win_early;
  logic      [   NPRB_MAX-1:0]                            win_prb_bit;
  logic                                                   q_valid_r;
  dl_uword_t                                              q_word_r;
  logic                                                   q_late_r;
  logic                                                   q_early_r;
  logic      [    JB_RING-1:0]                            q_bits_r;
  logic                                                   fire;

  // BANKS
  logic      [    NSTREAM-1:0]                            bank_push;
  jb_wr_t                                                 bank_word;
  logic      [    NSTREAM-1:0]                            bank_full;
  logic      [    NSTREAM-1:0]                            bank_probe_hit;
  logic      [    NSTREAM-1:0]                            bank_done;
  logic      [    NSTREAM-1:0][ RING_W-1:0]               bank_done_pos;
  sym_idx_t  [    NSTREAM-1:0]                            bank_done_sym;
  logic      [    NSTREAM-1:0][  PRB_W-1:0]               bank_done_prb;
  logic      [    NSTREAM-1:0]                            bank_rd;
  logic      [BANK_ADDR_W-1:0]                            bank_rd_addr;
  logic      [    NSTREAM-1:0][ BEAT_W-1:0]               bank_rd_data;

  // PRB whose third word was written in the last cycle
  logic      [    NSTREAM-1:0]                            done_r;
  logic      [    NSTREAM-1:0][ RING_W-1:0]               done_pos_r;
  sym_idx_t  [    NSTREAM-1:0]                            done_sym_r;
  logic      [    NSTREAM-1:0][  PRB_W-1:0]               done_prb_r;

  // Valid bit sets and slot clears of the last edge, forwarded to the decision stage
  logic      [    NSTREAM-1:0]                            set_ok;
  logic      [    NSTREAM-1:0]                            fwd_set_r;
  logic      [    NSTREAM-1:0][ RING_W-1:0]               fwd_set_pos_r;
  logic      [    NSTREAM-1:0][  PRB_W-1:0]               fwd_set_prb_r;
  logic      [    JB_RING-1:0]                            fwd_clear_r;

  // Per stream decision of the PRB whose first word was judged last
  logic      [    NSTREAM-1:0]                            prb_accept_r;
  logic      [    NSTREAM-1:0][ RING_W-1:0]               prb_pos_r;

  // OUT OF RESET
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) run_r <= 1'b0;
    else run_r <= 1'b1;
  end

  // WINDOW PIPELINE
  // The whole write pipeline holds while the word at the decision stage waits for room in its
  // bank FIFO, and in the cycle a rebase is applied.
  assign stall = q_valid_r && (bank_full[q_word_r.stream] || rb2_valid_r);
  assign o_wr_ready = run_r && !stall;
  assign take = i_wr_valid && o_wr_ready;

  gfh_jb_window #(
      .NPRB_MAX(NPRB_MAX)
  ) u_window (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_advance(!stall),
      .i_locked (i_tb.locked),
      .i_open   (i_cfg.dl_open),
      .i_close  (i_cfg.dl_close),
      .i_valid  (take),
      .i_word   (i_wr),
      .o_valid  (win_valid),
      .o_word   (win_word),
      .o_late   (win_late),
      .o_early  (win_early),
      .o_prb_bit(win_prb_bit)
  );

  // DECISION STAGE REGISTERS
  // The valid bits of all six slots are read a cycle ahead for the word about to enter the stage,
  // through a one-hot PRB select that keeps the fanout of the select small. While the stage holds
  // its word, the register keeps the forwarded bits instead, so the select never waits for the
  // stall.
  logic [NSTREAM-1:0][JB_RING-1:0] next_bits_all;
  logic [JB_RING-1:0]              next_bits;
  logic [JB_RING-1:0]              bits_now;

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      for (int r = 0; r < JB_RING; r++) next_bits_all[s][r] = |(vbit_r[s][r] & win_prb_bit);
    end
    next_bits = next_bits_all[win_word.stream];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) q_valid_r <= 1'b0;
    else if (!stall) q_valid_r <= win_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!stall && win_valid) begin
      q_word_r  <= win_word;
      q_late_r  <= win_late;
      q_early_r <= win_early;
    end
    q_bits_r <= stall ? bits_now : next_bits;
  end

  // DECISION
  // A slot is tagged only by its own symbol and loses the tag whenever the symbol it serves
  // changes, so a symbol in the ring never finds its slot held by another. A late symbol keeps
  // the head, and the symbol six ahead fails the ring test instead.
  logic [JB_RING-1:0] slot_hit;
  logic               in_ring;
  logic [ RING_W-1:0] hit_pos;
  logic               pending;
  logic               duplicate;
  logic               first_word;
  logic               rej_late;
  logic               rej_early;
  logic               rej_duplicate;
  logic               accept;
  logic [ RING_W-1:0] word_pos;

  always_comb begin
    hit_pos = '0;
    for (int r = 0; r < JB_RING; r++) begin
      slot_hit[r] = head_valid_r && (ring_sym_r[r] == q_word_r.sym_idx);
      bits_now[r] = (q_bits_r[r] && !fwd_clear_r[r]) || (fwd_set_r[q_word_r.stream] &&
          (fwd_set_pos_r[q_word_r.stream] == RING_W'(r)) &&
          (fwd_set_prb_r[q_word_r.stream] == q_word_r.prb));
      if (slot_hit[r]) hit_pos = RING_W'(r);
    end
  end

  assign in_ring = |slot_hit;
  assign pending = done_r[q_word_r.stream] && (done_sym_r[q_word_r.stream] == q_word_r.sym_idx) &&
      (done_prb_r[q_word_r.stream] == q_word_r.prb);
  assign duplicate = (|(slot_hit & bits_now)) || bank_probe_hit[q_word_r.stream] || pending;
  assign first_word = (q_word_r.word == 2'd0);
  assign fire = q_valid_r && !stall;

  always_comb begin
    rej_late      = 1'b0;
    rej_early     = 1'b0;
    rej_duplicate = 1'b0;
    if (q_early_r) rej_early = 1'b1;
    else if (q_late_r) rej_late = 1'b1;
    else if (!in_ring) rej_early = 1'b1;
    else if (duplicate) rej_duplicate = 1'b1;
  end

  assign accept   = first_word ? !(rej_late || rej_early || rej_duplicate) :
      prb_accept_r[q_word_r.stream];
  assign word_pos = first_word ? hit_pos : prb_pos_r[q_word_r.stream];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prb_accept_r <= '0;
    end else if (fire && first_word) begin
      prb_accept_r[q_word_r.stream] <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && first_word) prb_pos_r[q_word_r.stream] <= hit_pos;
  end

  // BANK WRITE
  // The address is formed for all six slots while the decision settles, and the slot only picks
  // one of them.
  logic [WORD_OFS_W-1:0]                  word_offset;
  logic [   JB_RING-1:0][BANK_ADDR_W-1:0] slot_addr;

  always_comb begin
    word_offset = WORD_OFS_W'(q_word_r.prb) * WORD_OFS_W'(JB_WORDS_PER_PRB) +
        WORD_OFS_W'(q_word_r.word);
    for (int r = 0; r < JB_RING; r++) begin
      slot_addr[r] = ring_base(RING_W'(r)) + BANK_ADDR_W'(word_offset);
    end
  end

  always_comb begin
    bank_word = '0;
    bank_word.pos = word_pos;
    bank_word.addr = slot_addr[word_pos];
    bank_word.sym = q_word_r.sym_idx;
    bank_word.prb = q_word_r.prb;
    bank_word.last = (q_word_r.word == 2'(LAST_WORD));
    bank_word.data = q_word_r.data;
    for (int s = 0; s < NSTREAM; s++) begin
      bank_push[s] = fire && accept && (q_word_r.stream == STREAM_W'(s));
    end
  end

  // BANKS
  for (genvar s = 0; s < NSTREAM; s++) begin : g_bank
    gfh_jb_bank u_bank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (bank_push[s]),
        .i_push_word(bank_word),
        .o_full     (bank_full[s]),
        .i_probe_sym(q_word_r.sym_idx),
        .i_probe_prb(q_word_r.prb),
        .o_probe_hit(bank_probe_hit[s]),
        .o_done     (bank_done[s]),
        .o_done_pos (bank_done_pos[s]),
        .o_done_sym (bank_done_sym[s]),
        .o_done_prb (bank_done_prb[s]),
        .i_rd       (bank_rd[s]),
        .i_rd_addr  (bank_rd_addr),
        .o_rd_data  (bank_rd_data[s])
    );
  end

  // VALID BITS
  // A PRB turns valid in the cycle after its third word is written, and only if its slot still
  // carries the PRB's symbol. A release or rebase may have freed the slot while the words waited
  // in the FIFO. The written PRB is held in a register for that cycle, away from the FIFO read
  // mux, and the duplicate test looks at it too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_r <= '0;
    else done_r <= bank_done;
  end

  always_ff @(posedge i_clk) begin
    done_pos_r <= bank_done_pos;
    done_sym_r <= bank_done_sym;
    done_prb_r <= bank_done_prb;
  end

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      set_ok[s] = done_r[s] && tag_valid_r[done_pos_r[s]] &&
          (tag_r[done_pos_r[s]] == done_sym_r[s]) && !slot_clear[done_pos_r[s]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NSTREAM; s++) begin
        for (int r = 0; r < JB_RING; r++) vbit_r[s][r] <= '0;
      end
    end else begin
      for (int s = 0; s < NSTREAM; s++) begin
        for (int r = 0; r < JB_RING; r++) begin
          if (slot_clear[r]) vbit_r[s][r] <= '0;
        end
        // The bound keeps a PRB past the bitmap from landing on another bit after the cast.
        if (set_ok[s] && (int'(done_prb_r[s]) < NPRB_MAX))
          vbit_r[s][done_pos_r[s]][PRB_IDX_W'(done_prb_r[s])] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_set_r   <= '0;
      fwd_clear_r <= '0;
    end else begin
      fwd_set_r   <= set_ok;
      fwd_clear_r <= slot_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_set_pos_r <= done_pos_r;
    fwd_set_prb_r <= done_prb_r;
  end

  // HEAD RELEASE
  // A release in the cycle of a rebase or in the two cycles after it is ignored.
  logic [RING_W-1:0] pos_after;
  logic [RING_W-1:0] pos_last;

  assign release_do = i_release && head_valid_r && !(i_rebase || rb1_valid_r || rb2_valid_r);
  assign pos_after  = ring_add(head_pos_r, RING_W'(1));
  assign pos_last   = ring_add(head_pos_r, RING_W'(JB_RING - 1));

  // REBASE
  // Stage 1 measures the new head against the old one. Slots keep their place when the move is
  // at most five symbols either way, and stage 2 keeps a slot only if its tag is the symbol it
  // serves under the new head. A newer rebase cancels one that is still in stage 2.
  logic signed [DIST_W-1:0] rb_dist;
  logic                     rb_forward;
  logic                     rb_backward;

  assign rb_dist = $signed({1'b0, rb1_sym_r}) - $signed({1'b0, head_r});
  localparam logic signed [DIST_W-1:0] RING_LAST = DIST_W'(JB_RING - 1);
  localparam logic signed [DIST_W-1:0] PERIOD = DIST_W'(SYM_PER_PERIOD);

  assign rb_forward = ((rb_dist >= 0) && (rb_dist <= RING_LAST)) ||
      ((rb_dist >= -PERIOD) && (rb_dist <= RING_LAST - PERIOD));
  assign rb_backward = ((rb_dist >= -RING_LAST) && (rb_dist <= -1)) ||
      ((rb_dist >= PERIOD - RING_LAST) && (rb_dist <= PERIOD - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb1_valid_r <= 1'b0;
      rb2_valid_r <= 1'b0;
    end else begin
      rb1_valid_r <= i_rebase;
      rb2_valid_r <= rb1_valid_r;
    end
  end

  // The period is a multiple of 8, so the low bits of the distance are those of the reduced one.
  always_ff @(posedge i_clk) begin
    if (i_rebase) rb1_sym_r <= i_rebase_sym;
    if (rb1_valid_r) begin
      rb2_sym_r      <= rb1_sym_r;
      rb2_forward_r  <= rb_forward;
      rb2_backward_r <= rb_backward;
      rb2_step_r     <= rb_dist[RING_W-1:0];
      for (int k = 0; k < JB_RING; k++) rb2_cand_r[k] <= sym_add(rb1_sym_r, sym_idx_t'(k));
    end
  end

  // A backward move by d puts the head d slots back, which is step - 2 slots forward when the low
  // three bits of -d are the step.
  always_comb begin
    if (rb2_forward_r) rebase_pos = ring_add(head_pos_r, rb2_step_r);
    else if (rb2_backward_r) rebase_pos = ring_add(head_pos_r, rb2_step_r - RING_W'(2));
    else rebase_pos = head_pos_r;
    for (int r = 0; r < JB_RING; r++) begin
      rebase_ring[r] = rb2_cand_r[ring_add(RING_W'(r), RING_W'(JB_RING)-rebase_pos)];
      kept[r] = tag_valid_r[r] && (tag_r[r] == rebase_ring[r]);
    end
  end

  assign rebase_apply = rb2_valid_r && !rb1_valid_r;

  // RING STATE UPDATE
  logic tag_set;

  assign tag_set = fire && first_word && accept && !tag_valid_r[hit_pos];

  always_comb begin
    slot_clear = '0;
    if (rebase_apply) slot_clear = ~kept;
    else if (release_do) slot_clear[head_pos_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      head_r       <= '0;
      head_pos_r   <= '0;
      tag_valid_r  <= '0;
      for (int r = 0; r < JB_RING; r++) ring_sym_r[r] <= sym_idx_t'(r);
    end else begin
      if (tag_set) tag_valid_r[hit_pos] <= 1'b1;
      if (rebase_apply) begin
        head_valid_r <= 1'b1;
        head_r       <= rb2_sym_r;
        head_pos_r   <= rebase_pos;
        ring_sym_r   <= rebase_ring;
        tag_valid_r  <= tag_valid_r & kept;
      end else if (release_do) begin
        head_r                  <= ring_sym_r[pos_after];
        head_pos_r              <= pos_after;
        ring_sym_r[head_pos_r]  <= sym_add(ring_sym_r[pos_last], sym_idx_t'(1));
        tag_valid_r[head_pos_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_set) tag_r[hit_pos] <= q_word_r.sym_idx;
  end

  assign o_head_valid = head_valid_r;
  assign o_head_sym   = head_r;

  // PLAY-OUT READ
  // A read reaches the four banks of its carrier in the cycle after the request and has the
  // port to itself, and its valid bits are sampled in that same cycle.
  logic                  rd1_valid_r;
  logic [     CAR_W-1:0] rd1_carrier_r;
  logic [  NPRB_MAX-1:0] rd1_prb_bit_r;
  logic [WORD_OFS_W-1:0] rd1_offset_r;
  logic [     CAR_W-1:0] rd2_carrier_r;
  logic [    NLAYER-1:0] rd2_vbit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd1_valid_r <= 1'b0;
    else rd1_valid_r <= i_rd_req && run_r;
  end

  always_ff @(posedge i_clk) begin
    rd1_carrier_r <= i_rd_carrier;
    rd1_prb_bit_r <= NPRB_MAX'(1) << i_rd_prb;
    rd1_offset_r  <= WORD_OFS_W'(i_rd_prb) * WORD_OFS_W'(JB_WORDS_PER_PRB) + WORD_OFS_W'(i_rd_word);
    rd2_carrier_r <= rd1_carrier_r;
  end

  logic [NSTREAM-1:0][JB_RING-1:0] slot_bits;
  logic [NSTREAM-1:0]              head_bits;

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      for (int r = 0; r < JB_RING; r++) slot_bits[s][r] = |(vbit_r[s][r] & rd1_prb_bit_r);
      head_bits[s] = slot_bits[s][head_pos_r];
    end
  end

  assign bank_rd_addr = ring_base(head_pos_r) + BANK_ADDR_W'(rd1_offset_r);

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      bank_rd[s] = rd1_valid_r && (rd1_carrier_r == CAR_W'(s / NLAYER));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd2_vbit_r <= '0;
      o_rd_vbit  <= '0;
    end else begin
      for (int l = 0; l < NLAYER; l++) begin
        rd2_vbit_r[l] <= rd1_valid_r && head_bits[int'(rd1_carrier_r)*NLAYER+l];
      end
      o_rd_vbit <= rd2_vbit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NLAYER; l++) o_rd_data[l] <= bank_rd_data[int'(rd2_carrier_r)*NLAYER+l];
  end

  // COUNTERS
  int unsigned cnt_base;

  assign cnt_base = C_DL_STREAM + CNT_PER_STREAM * int'(q_word_r.stream);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= '0;
      if (fire && first_word) begin
        o_cnt_inc[cnt_base+CD_EARLY]     <= CNT_INC_W'(rej_early);
        o_cnt_inc[cnt_base+CD_LATE]      <= CNT_INC_W'(rej_late);
        o_cnt_inc[cnt_base+CD_DUPLICATE] <= CNT_INC_W'(rej_duplicate);
      end
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;

  assign unused_inputs = ^{i_tb.now, i_tb.slot, i_tb.sym, i_tb.sym_start, i_tb.step, i_cfg,
                           q_word_r.arrival};

  // ASSERTIONS
  if (JB_RD_LAT != 3) begin : g_latency_check
    $error("gfh_dl_jb: read pipeline built for JB_RD_LAT 3");
  end

`ifndef SYNTHESIS
  logic [NCARRIER-1:0][2:0] rd_gap_r;  // cycles since the last read, saturating at 7

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_gap_r <= '1;
    end else begin
      for (int c = 0; c < NCARRIER; c++) begin
        if (i_rd_req && (i_rd_carrier == CAR_W'(c))) rd_gap_r[c] <= '0;
        else if (rd_gap_r[c] != '1) rd_gap_r[c] <= rd_gap_r[c] + 3'd1;
      end
    end
  end

  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_req |-> (rd_gap_r[i_rd_carrier] ==
      '1))
  else $error("gfh_dl_jb: carrier %0d read again within 8 cycles", i_rd_carrier);
  a_write_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> (int'(i_wr.prb) <
      NPRB_MAX) && (int'(i_wr.word) < JB_WORDS_PER_PRB))
  else $error("gfh_dl_jb: word with PRB %0d word %0d", i_wr.prb, i_wr.word);
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid && !o_wr_ready |=> i_wr_valid
      && $stable(
      i_wr
  ))
  else $error("gfh_dl_jb: write withdrawn before it was taken");
  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_hit))
  else $error("gfh_dl_jb: symbol maps to two ring slots");
  a_tags_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tag_valid_r & ~(
      {JB_RING{head_valid_r}} & ring_matches_tag())) == '0)
  else $error("gfh_dl_jb: a tagged slot serves another symbol");
  a_no_valid_untagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (untagged_bits() == '0))
  else $error("gfh_dl_jb: valid bits in a slot without a tag");
  a_slot_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_valid_r |-> ((slot_hit & tag_valid_r &
      ~tags_of_word()) == '0))
  else $error("gfh_dl_jb: symbol %0d finds its ring slot held by another", q_word_r.sym_idx);

  function automatic logic [JB_RING-1:0] ring_matches_tag();
    for (int r = 0; r < JB_RING; r++) ring_matches_tag[r] = (ring_sym_r[r] == tag_r[r]);
  endfunction

  function automatic logic [JB_RING-1:0] tags_of_word();
    for (int r = 0; r < JB_RING; r++) tags_of_word[r] = (tag_r[r] == q_word_r.sym_idx);
  endfunction

  function automatic logic [JB_RING-1:0] untagged_bits();
    for (int r = 0; r < JB_RING; r++) begin
      untagged_bits[r] = 1'b0;
      for (int s = 0; s < NSTREAM; s++) begin
        if (!tag_valid_r[r] && (vbit_r[s][r] != '0)) untagged_bits[r] = 1'b1;
      end
    end
  endfunction

  // RING LAYOUT
  function automatic logic ring_layout_ok();
    ring_layout_ok = (int'(head_pos_r) < JB_RING) && (int'(head_r) < SYM_PER_PERIOD);
    for (int k = 0; k < JB_RING; k++) begin
      if (ring_sym_r[ring_add(head_pos_r, RING_W'(k))] != sym_add(head_r, sym_idx_t'(k))) begin
        ring_layout_ok = 1'b0;
      end
    end
  endfunction

  a_ring_layout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_layout_ok())
  else $error("gfh_dl_jb: ring slots do not serve the 6 symbols from head %0d", head_r);

  // BITMAP
  // Accepted PRBs of the symbol that each ring slot serves, kept apart from the valid bits. A
  // slot's record empties when the slot starts to serve another symbol.
  localparam int unsigned WRITE_BOUND = 6;  // cycles from a third word queued to its write
  localparam int unsigned AGE_W = 3;

  logic     [NSTREAM-1:0][JB_RING-1:0][NPRB_MAX-1:0] kept_ref_r;
  logic     [NSTREAM-1:0][JB_RING-1:0][NPRB_MAX-1:0] kept_now;
  sym_idx_t [JB_RING-1:0]                            kept_sym_r;

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      for (int r = 0; r < JB_RING; r++) begin
        kept_now[s][r] = (head_valid_r && (kept_sym_r[r] == ring_sym_r[r])) ? kept_ref_r[s][r] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    kept_sym_r <= ring_sym_r;
    if (!i_rst_n) begin
      for (int s = 0; s < NSTREAM; s++) kept_ref_r[s] <= '0;
    end else begin
      kept_ref_r <= kept_now;
      if (fire && first_word && accept)
        kept_ref_r[q_word_r.stream][hit_pos][PRB_IDX_W'(q_word_r.prb)] <= 1'b1;
    end
  end

  // A PRB in its window and ring is kept exactly when it was not kept already for its symbol.
  a_keep_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire && first_word |-> accept == (
      !q_early_r && !q_late_r && (slot_hit != '0) &&
      !kept_now[q_word_r.stream][hit_pos][PRB_IDX_W'(q_word_r.prb)]))
  else $error("gfh_dl_jb: PRB %0d of symbol %0d stream %0d judged wrong", q_word_r.prb,
              q_word_r.sym_idx, q_word_r.stream);

  // Valid bits belong to PRBs kept for the symbol that their slot serves.
  function automatic logic valid_kept_ok();
    valid_kept_ok = 1'b1;
    for (int s = 0; s < NSTREAM; s++) begin
      if ((vbit_r[s] & ~kept_now[s]) != '0) valid_kept_ok = 1'b0;
    end
  endfunction

  a_valid_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_kept_ok())
  else $error("gfh_dl_jb: valid bit of a PRB not kept for its symbol");

  // The third word of a kept PRB is written within WRITE_BOUND cycles of being queued, and its
  // valid bit is set in the next cycle while its slot still serves its symbol.
  logic [NSTREAM-1:0]                                   expect_set_r;
  logic [NSTREAM-1:0][ RING_W-1:0]                      expect_pos_r;
  logic [NSTREAM-1:0][  PRB_W-1:0]                      expect_prb_r;
  logic [NSTREAM-1:0]                                   expect_seen;
  logic [NSTREAM-1:0][        2:0]                      wait_count_r;
  logic [NSTREAM-1:0][WR_FIFO_DEPTH-1:0][AGE_W-1:0]     wait_age_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NSTREAM; s++) begin
      expect_set_r[s] <= i_rst_n && done_r[s] && (ring_sym_r[done_pos_r[s]] == done_sym_r[s]) &&
          kept_now[s][done_pos_r[s]][PRB_IDX_W'(done_prb_r[s])] && !slot_clear[done_pos_r[s]];
      expect_pos_r[s] <= done_pos_r[s];
      expect_prb_r[s] <= done_prb_r[s];
    end
  end

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      expect_seen[s] = vbit_r[s][expect_pos_r[s]][PRB_IDX_W'(expect_prb_r[s])];
    end
  end

  a_written_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (expect_set_r & ~expect_seen) == '0)
  else $error("gfh_dl_jb: written PRB not valid");

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NSTREAM; s++) begin
      logic [WR_FIFO_DEPTH-1:0][AGE_W-1:0] ages;
      logic [2:0] count;
      ages  = wait_age_r[s];
      count = wait_count_r[s];
      for (int e = 0; e < WR_FIFO_DEPTH; e++) begin
        if (ages[e] != '1) ages[e] = ages[e] + 1'b1;
      end
      if (bank_done[s] && (count != '0)) begin
        for (int e = 0; e < WR_FIFO_DEPTH - 1; e++) ages[e] = ages[e+1];
        count = count - 1'b1;
      end
      if (bank_push[s] && bank_word.last) begin
        ages[count[1:0]] = '0;
        count = count + 1'b1;
      end
      if (!i_rst_n) wait_count_r[s] <= '0;
      else wait_count_r[s] <= count;
      wait_age_r[s] <= ages;
    end
  end

  a_write_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_bound_ok())
  else $error("gfh_dl_jb: third word of a PRB not written within %0d cycles", WRITE_BOUND);

  function automatic logic wait_bound_ok();
    wait_bound_ok = 1'b1;
    for (int s = 0; s < NSTREAM; s++) begin
      if ((wait_count_r[s] != '0) && (int'(wait_age_r[s][0]) >= WRITE_BOUND)) wait_bound_ok = 1'b0;
    end
  endfunction
`endif

endmodule
