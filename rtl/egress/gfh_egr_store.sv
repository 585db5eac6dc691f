// UL frame store in the core domain with reservation, release check and release to the MAC side.
module gfh_egr_store
  import gfh_pkg::*;
  import gfh_egr_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input time_t              i_now,
    input logic  [CYCW_W-1:0] i_guard,

    // RESERVATION
    input  logic                    i_alloc_valid,
    input  logic  [STORE_CNT_W-1:0] i_alloc_words,
    input  logic  [FRAME_LEN_W-1:0] i_alloc_length,
    input  time_t                   i_alloc_deadline,
    input  logic  [   STREAM_W-1:0] i_alloc_stream,
    input  logic                    i_alloc_vlan,
    output logic                    o_alloc_ready,
    output logic  [STORE_CNT_W-1:0] o_free_words,

    // WRITE
    input logic               i_wr_valid,
    input logic [STORE_W-1:0] i_wr_data,
    input logic               i_wr_end,

    // CROSSING FIFO WRITE SIDE
    output logic                       o_xf_valid,
    output egr_beat_t                  o_xf_beat,
    input  logic                       i_xf_ready,
    input  logic      [XF_LEVEL_W-1:0] i_xf_level,
    input  logic      [           1:0] i_xf_read_inc,
    input  logic                       i_xf_peer_rst,
    input  logic                       i_xf_cut,       // MAC side ended a frame, synchronized
    input  logic      [    DONE_W-1:0] i_xf_done,      // frames completed at the MAC, synchronized

    // EVENTS
    output logic                   o_late_drop,         // frame dropped by the release check
    output logic [   STREAM_W-1:0] o_late_stream,
    output logic                   o_beats_drop,        // beats that will never depart
    output logic [FRAME_LEN_W-1:0] o_beats_drop_count,
    output logic                   o_frame_sent,
    output logic                   o_frame_cut,         // frame ended by the MAC side has left
    output logic [   STREAM_W-1:0] o_cut_stream,
    output logic [            1:0] o_frames_lost
);

  localparam int unsigned SLOT_IDX_W = $clog2(FRAME_SLOTS);
  localparam int unsigned SLOT_PTR_W = SLOT_IDX_W + 1;
  localparam int unsigned QUEUE_DEPTH = 2;  // store words read ahead of the crossing FIFO
  localparam int unsigned POS_W = 6;  // beat positions, well past the FIFO depth
  // Frames written whole into the crossing FIFO and not yet completed at the port. A frame is
  // released once the MAC has taken the first beat of the frame in front, after the one before
  // that has completed, so two are tracked at most besides the one being released.
  localparam int unsigned SENT_DEPTH = 4;
  localparam int unsigned SENT_IDX_W = $clog2(SENT_DEPTH);
  localparam int unsigned BEAT_BYTES = MAC_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned CHK_W = 25;
  localparam int unsigned NOW_LAG = 2;  // cycles between the sample of now and the release
  localparam logic signed [TIME_W:0] HALF_PERIOD = (TIME_W + 1)'(PERIOD_CYC / 2);

  typedef struct packed {
    logic [FRAME_LEN_W-1:0] length;
    logic [STORE_CNT_W-1:0] words;
    time_t                  deadline;
    logic [STREAM_W-1:0]    stream;
    logic                   vlan;
  } frame_t;

  // FRAME QUEUE
  // Slots are taken at reservation, complete when the builder ends the frame, and leave at release.
  frame_t                   frames_r       [FRAME_SLOTS];
  logic   [ SLOT_PTR_W-1:0] fq_wr_r;
  logic   [ SLOT_PTR_W-1:0] fq_built_r;
  logic   [ SLOT_PTR_W-1:0] fq_rd_r;
  frame_t                   head;
  logic   [STORE_CNT_W-1:0] building_words;
  logic                     head_valid;
  logic                     head_built;
  logic                     alloc_fire;
  logic                     rel_go;

  assign head           = frames_r[fq_rd_r[SLOT_IDX_W-1:0]];
  assign building_words = frames_r[fq_built_r[SLOT_IDX_W-1:0]].words;
  assign head_valid     = fq_rd_r != fq_wr_r;
  assign head_built     = fq_rd_r != fq_built_r;

  // RESERVATION
  logic [STORE_CNT_W-1:0] free_r;
  logic [STORE_CNT_W-1:0] released;

  assign o_alloc_ready = ((fq_wr_r - fq_rd_r) != SLOT_PTR_W'(FRAME_SLOTS)) &&
      (free_r >= i_alloc_words);
  assign alloc_fire = i_alloc_valid && o_alloc_ready;
  assign o_free_words = free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_r <= STORE_CNT_W'(STORE_WORDS);
    else free_r <= free_r - (alloc_fire ? i_alloc_words : '0) + released;
  end

  always_ff @(posedge i_clk) begin
    if (alloc_fire) begin
      frames_r[fq_wr_r[SLOT_IDX_W-1:0]] <= '{
          length: i_alloc_length,
          words: i_alloc_words,
          deadline: i_alloc_deadline,
          stream: i_alloc_stream,
          vlan: i_alloc_vlan
      };
    end
  end

  // WRITE SIDE
  // A frame owns exactly its reserved words. Writes past them are dropped and a short frame
  // still moves the base by its reservation, so a length mismatch cannot corrupt other frames.
  logic [STORE_ADDR_W-1:0] wr_addr_r;
  logic [STORE_ADDR_W-1:0] wr_base_r;
  logic [ STORE_CNT_W-1:0] wr_idx_r;
  logic [STORE_ADDR_W-1:0] next_base;
  logic                    wr_fire;

  assign wr_fire   = i_wr_valid && (wr_idx_r < building_words);
  assign next_base = wr_base_r + STORE_ADDR_W'(building_words);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r  <= '0;
      wr_base_r  <= '0;
      wr_idx_r   <= '0;
      fq_wr_r    <= '0;
      fq_built_r <= '0;
    end else begin
      if (alloc_fire) fq_wr_r <= fq_wr_r + 1'b1;
      if (i_wr_end) begin
        wr_addr_r  <= next_base;
        wr_base_r  <= next_base;
        wr_idx_r   <= '0;
        fq_built_r <= fq_built_r + 1'b1;
      end else if (wr_fire) begin
        wr_addr_r <= wr_addr_r + 1'b1;
        wr_idx_r  <= wr_idx_r + 1'b1;
      end
    end
  end

  // STORE RAM
  // Builder writes win the port. They come at most every other cycle, plus one at the end of a
  // frame, so the release can still read about every other cycle, enough for a beat a cycle.
  logic [STORE_ADDR_W-1:0] rd_addr_r;
  logic                    rd_fire;
  logic [     STORE_W-1:0] ram_rdata;

  gfh_ram_sp #(
      .DEPTH(STORE_WORDS),
      .WIDTH(STORE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (wr_fire || rd_fire),
      .i_we   (wr_fire),
      .i_addr (wr_fire ? wr_addr_r : rd_addr_r),
      .i_wdata(i_wr_data),
      .o_rdata(ram_rdata)
  );

  // RELEASE WINDOW CHECK
  // The head frame's latest release time, deadline - cycles(L + 24) - guard, is worked out over
  // five stages and compared with now in two more. The guard terms carry the two cycles by which
  // the sampled now trails the release decision.
  logic        [FRAME_LEN_W-1:0] chk_length_r;
  time_t                         chk_deadline_r;
  logic        [      CHK_W-1:0] guard_ahead_r;  // guard + lag
  time_t                         guard_back_r;  // P - guard - lag
  logic        [      CHK_W-1:0] chk_high_r;
  logic        [      CHK_W-1:0] chk_low_r;
  logic        [      CYC_W-1:0] chk_cyc_r;
  logic        [      CHK_W-1:0] chk_ahead_r;
  time_t                         chk_back_r;
  time_t                         chk_latest_r;
  logic signed [       TIME_W:0] chk_raw_r;
  logic                          chk_late_r;
  logic        [            2:0] chk_age_r;
  logic signed [       TIME_W:0] latest_raw;

  assign latest_raw = $signed({1'b0, chk_deadline_r}) - $signed((TIME_W + 1)'(chk_ahead_r));

  always_ff @(posedge i_clk) begin
    chk_length_r   <= head.length;
    chk_deadline_r <= head.deadline;
    guard_ahead_r  <= CHK_W'(i_guard) + CHK_W'(NOW_LAG);
    guard_back_r   <= time_t'(PERIOD_CYC - NOW_LAG) - time_t'(i_guard);
    chk_high_r     <= CHK_W'(chk_length_r * CYC_MUL_HIGH) + CHK_W'(CYC_ADD_HIGH);
    chk_low_r      <= CHK_W'(chk_length_r * CYC_MUL_LOW) + CHK_W'(CYC_ADD_LOW);
    chk_cyc_r      <= CYC_W'((chk_high_r + (chk_low_r >> CYC_SHIFT_LOW)) >> CYC_SHIFT_HIGH);
    chk_ahead_r    <= guard_ahead_r + CHK_W'(chk_cyc_r);
    chk_back_r     <= guard_back_r - time_t'(chk_cyc_r);
    chk_latest_r   <= latest_raw[TIME_W] ? chk_deadline_r + chk_back_r : time_t'(latest_raw);
    chk_raw_r      <= $signed({1'b0, i_now}) - $signed({1'b0, chk_latest_r});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_late_r <= 1'b0;
      chk_age_r  <= '0;
    end else begin
      chk_late_r <= ((chk_raw_r > 0) && (chk_raw_r < HALF_PERIOD)) || (chk_raw_r < -HALF_PERIOD);
      if (!head_valid || rel_go) chk_age_r <= '0;
      else if (chk_age_r != 3'(CHECK_LAT)) chk_age_r <= chk_age_r + 1'b1;
    end
  end

  // RELEASE DECISION
  logic                   xf_open_r;
  logic                   xf_fire;
  logic [   XF_LEVEL_W:0] open_level;  // level after this cycle's beat
  logic                   late_drop;
  logic                   rel_start;
  logic [  FRAME_LEN_W:0] head_len_up;
  logic [    BEATS_W-1:0] head_beats;

  logic                   rel_busy_r;
  logic                   rel_primed_r;
  logic [STORE_CNT_W-1:0] rel_words_r;  // words still to read
  logic [    BEATS_W-1:0] rel_beats_r;  // beats still to write
  logic [            1:0] rel_beat_num_r;  // beat number, held at 3
  logic [            2:0] rel_tail_r;
  logic [   STREAM_W-1:0] rel_stream_r;
  logic                   rel_vlan_r;
  logic                   rel_abort;
  logic                   ahead_wait_r;  // first beat of the last released frame not yet taken

  // A frame is released only once the MAC has taken the first beat of the frame in front, so a
  // frame never queues behind a first beat that may wait without limit or be cut. At most the
  // rest of one frame is then ahead of it, with no more than its in-frame stall allowance.
  assign rel_go = !rel_busy_r && head_built && (chk_age_r == 3'(CHECK_LAT)) && xf_open_r &&
      !ahead_wait_r && !i_xf_peer_rst;
  assign late_drop = rel_go && chk_late_r;
  assign rel_start = rel_go && !chk_late_r;
  assign head_len_up = (FRAME_LEN_W + 1)'(head.length) + (FRAME_LEN_W + 1)'(BEAT_BYTES - 1);
  assign head_beats = BEATS_W'(head_len_up >> BEAT_SHIFT);
  assign rel_abort = rel_busy_r && i_xf_peer_rst;

  assign open_level = (XF_LEVEL_W + 1)'(i_xf_level) + (XF_LEVEL_W + 1)'(xf_fire);

  // The FIFO state is taken a cycle late, counting the beat written in that cycle, to keep the
  // pointer synchronizers off the release path. The level can only have fallen since, and a
  // MAC-side reset in between is caught by the peer flag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fq_rd_r   <= '0;
      xf_open_r <= 1'b0;
    end else begin
      if (rel_go) fq_rd_r <= fq_rd_r + 1'b1;
      xf_open_r <= i_xf_ready && (open_level <= (XF_LEVEL_W + 1)'(XF_NEAR_EMPTY));
    end
  end

  // READ AHEAD QUEUE
  // Beats go to the FIFO only once two words are queued (or the frame's last word is), so the
  // first beats of a frame leave without a gap even if a builder write delays a read.
  logic [STORE_W-1:0] queue_r                                                  [QUEUE_DEPTH];
  logic               q_wr_r;
  logic               q_rd_r;
  logic [        1:0] q_count_r;
  logic               q_high_r;  // next beat is the high half of the head word
  logic               rd_pending_r;
  logic               q_push;
  logic               q_pop;
  logic               q_room;
  logic               primed;
  logic               beat_last;
  logic [STORE_W-1:0] q_head;

  assign q_head = queue_r[q_rd_r];
  assign beat_last = rel_beats_r == BEATS_W'(1);
  assign primed = rel_primed_r || (q_count_r == 2'(QUEUE_DEPTH)) ||
      ((rel_words_r == '0) && !rd_pending_r);
  assign o_xf_valid = rel_busy_r && primed && (q_count_r != '0) && !i_xf_peer_rst;
  assign xf_fire = o_xf_valid && i_xf_ready;
  assign q_push = rd_pending_r && !rel_abort;
  assign q_pop = xf_fire && (q_high_r || beat_last);
  assign q_room = (3'(q_count_r) + 3'(rd_pending_r)) < (3'(QUEUE_DEPTH) + 3'(q_pop));
  assign rd_fire = rel_busy_r && (rel_words_r != '0) && q_room && !i_xf_peer_rst && !wr_fire;

  always_comb begin
    o_xf_beat            = '0;
    o_xf_beat.data       = q_high_r ? q_head[STORE_W-1:MAC_W] : q_head[MAC_W-1:0];
    o_xf_beat.last       = beat_last;
    o_xf_beat.tail_bytes = rel_tail_r;
    o_xf_beat.stamp      = rel_beat_num_r == 2'(STAMP_BEAT);
    o_xf_beat.stamp_high = rel_vlan_r;
    o_xf_beat.stream     = rel_stream_r;
  end

  // A drop, an abort and a read each give words back, and never two of them in one cycle.
  always_comb begin
    if (rd_fire) released = STORE_CNT_W'(1);
    else if (late_drop) released = head.words;
    else if (rel_abort) released = rel_words_r;
    else released = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_addr_r      <= '0;
      rel_busy_r     <= 1'b0;
      rel_primed_r   <= 1'b0;
      rel_words_r    <= '0;
      rel_beats_r    <= '0;
      rel_beat_num_r <= '0;
      rd_pending_r   <= 1'b0;
      q_wr_r         <= 1'b0;
      q_rd_r         <= 1'b0;
      q_count_r      <= '0;
      q_high_r       <= 1'b0;
    end else begin
      rd_addr_r    <= rd_addr_r + STORE_ADDR_W'(released);
      rd_pending_r <= rd_fire;

      if (rel_start) begin
        rel_busy_r     <= 1'b1;
        rel_primed_r   <= 1'b0;
        rel_words_r    <= head.words;
        rel_beats_r    <= head_beats;
        rel_beat_num_r <= '0;
      end else if (rel_abort) begin
        rel_busy_r   <= 1'b0;
        rel_primed_r <= 1'b0;
        rel_words_r  <= '0;
        rel_beats_r  <= '0;
      end else begin
        if (rd_fire) rel_words_r <= rel_words_r - 1'b1;
        if (xf_fire) begin
          rel_primed_r <= !beat_last;
          rel_busy_r   <= !beat_last;
          rel_beats_r  <= rel_beats_r - 1'b1;
          if (rel_beat_num_r != 2'd3) rel_beat_num_r <= rel_beat_num_r + 1'b1;
        end
      end

      if (rel_abort) begin
        q_wr_r    <= 1'b0;
        q_rd_r    <= 1'b0;
        q_count_r <= '0;
        q_high_r  <= 1'b0;
      end else begin
        if (q_push) q_wr_r <= q_wr_r + 1'b1;
        if (q_pop) q_rd_r <= q_rd_r + 1'b1;
        q_count_r <= q_count_r + 2'(q_push) - 2'(q_pop);
        if (xf_fire) q_high_r <= !q_high_r && !beat_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_push) queue_r[q_wr_r] <= ram_rdata;
    if (rel_start) begin
      rel_tail_r   <= head.length[2:0];
      rel_stream_r <= head.stream;
      rel_vlan_r   <= head.vlan;
    end
  end

  // DEPARTURE TRACKING
  // Each frame written whole into the FIFO stays tracked until the MAC side reports it complete at
  // the port, or until the synchronized read pointer passes its end if the MAC side cut it. When
  // the MAC side enters reset, the frame being written and the beats not yet departed are lost at
  // once. The tracked frames are counted lost only when the reset flag falls, because a frame that
  // the MAC took just before the reset is reported through a synchronizer of its own and may arrive
  // after the flag.
  logic [     POS_W-1:0] wpos_r;
  logic [     POS_W-1:0] dpos_r;
  logic [     POS_W-1:0] dpos_nxt;
  logic [     POS_W-1:0] sent_end_r                                       [SENT_DEPTH];
  logic [  STREAM_W-1:0] sent_stream_r                                    [SENT_DEPTH];
  logic [SENT_IDX_W-1:0] sent_wr_r;
  logic [SENT_IDX_W-1:0] sent_rd_r;
  logic [  SENT_IDX_W:0] sent_count_r;
  logic [     POS_W-1:0] sent_gap;
  logic                  sent_done;  // read pointer past the oldest frame
  logic                  sent_push;
  logic                  sent_retire;
  logic                  peer_seen_r;
  logic                  mac_lost;
  logic                  mac_back;
  logic [     POS_W-1:0] held_beats;  // written, not yet departed
  logic [           1:0] lost_tracked;
  logic [   BEATS_W-1:0] lost_beats;
  logic [    DONE_W-1:0] done_seen_r;
  logic                  frame_done;
  logic                  cut_done;

  assign dpos_nxt     = dpos_r + POS_W'(i_xf_read_inc);
  assign sent_gap     = dpos_nxt - sent_end_r[sent_rd_r];
  assign sent_done    = (sent_count_r != '0) && !sent_gap[POS_W-1];
  assign sent_push    = xf_fire && beat_last;
  assign sent_retire  = frame_done || cut_done;
  assign mac_lost     = i_xf_peer_rst && !peer_seen_r;
  assign mac_back     = peer_seen_r && !i_xf_peer_rst;
  assign lost_tracked = 2'(sent_count_r - (SENT_IDX_W + 1)'(sent_retire));
  assign held_beats   = wpos_r - dpos_r;
  assign lost_beats   = BEATS_W'(held_beats) + (rel_busy_r ? rel_beats_r : '0);

  // A step of the completion count belongs to the oldest tracked frame. Steps seen with nothing
  // tracked come from the MAC side's count being cleared after a core reset, and are dropped.
  assign frame_done   = (i_xf_done != done_seen_r) && (sent_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_seen_r <= '0;
    else done_seen_r <= i_xf_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wpos_r       <= '0;
      dpos_r       <= '0;
      sent_wr_r    <= '0;
      sent_rd_r    <= '0;
      sent_count_r <= '0;
      peer_seen_r  <= 1'b0;
    end else begin
      peer_seen_r <= i_xf_peer_rst;
      if (mac_lost) begin
        wpos_r <= '0;
        dpos_r <= '0;
      end else begin
        wpos_r <= wpos_r + POS_W'(xf_fire);
        dpos_r <= dpos_nxt;
      end

      if (mac_back) begin
        sent_wr_r    <= '0;
        sent_rd_r    <= '0;
        sent_count_r <= '0;
      end else begin
        if (sent_push) sent_wr_r <= sent_wr_r + 1'b1;
        if (sent_retire) sent_rd_r <= sent_rd_r + 1'b1;
        sent_count_r <= sent_count_r + (SENT_IDX_W + 1)'(sent_push) -
            (SENT_IDX_W + 1)'(sent_retire);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sent_push) begin
      sent_end_r[sent_wr_r]    <= wpos_r + 1'b1;
      sent_stream_r[sent_wr_r] <= rel_stream_r;
    end
  end

  // FIRST BEAT TAKEN
  // The MAC side reads the second beat of a frame only after the MAC has taken the first, so a
  // read position two past the start of the frame shows that its first beat has left.
  logic [POS_W-1:0] ahead_pos_r;
  logic [POS_W-1:0] ahead_gap;

  assign ahead_gap = dpos_nxt - ahead_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || mac_lost) ahead_wait_r <= 1'b0;
    else if (rel_start) ahead_wait_r <= 1'b1;
    else if (!ahead_gap[POS_W-1]) ahead_wait_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (rel_start) ahead_pos_r <= wpos_r + POS_W'(2);
  end

  // CUT FRAMES
  // The MAC side cuts a frame when the MAC takes its first beat, at least 7 beats before the read
  // pointer can pass the end of the frame, and more than 128 MAC cycles after the frame in front
  // completed. A cut is therefore seen here after the frame in front has left the tracker and
  // before its own frame leaves, so it belongs to the next frame to leave. Cuts count only while a
  // released frame is in flight and the MAC side is out of reset, which ignores the stray pulse
  // that a reset of either side can leave behind. The pulse is registered once so that the reset
  // flag, which comes through its own synchronizer, is always seen first.
  logic cut_seen_r;
  logic cut_pend_r;  // the next frame to leave was cut
  logic cut_take;

  assign cut_take = cut_seen_r && !i_xf_peer_rst && ((sent_count_r != '0) || rel_busy_r);
  assign cut_done = sent_done && cut_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_seen_r <= 1'b0;
      cut_pend_r <= 1'b0;
    end else begin
      cut_seen_r <= i_xf_cut;
      if (mac_lost) cut_pend_r <= 1'b0;
      else if (cut_take) cut_pend_r <= 1'b1;
      else if (cut_done) cut_pend_r <= 1'b0;
    end
  end

  // EVENT OUTPUTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_late_drop   <= 1'b0;
      o_beats_drop  <= 1'b0;
      o_frame_sent  <= 1'b0;
      o_frame_cut   <= 1'b0;
      o_frames_lost <= '0;
    end else begin
      o_late_drop  <= late_drop;
      o_beats_drop <= late_drop || (mac_lost && (lost_beats != '0));
      o_frame_sent <= frame_done;
      o_frame_cut  <= cut_done && !mac_lost;
      if (mac_lost) o_frames_lost <= 2'(rel_busy_r);
      else if (mac_back) o_frames_lost <= lost_tracked;
      else o_frames_lost <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_late_stream      <= head.stream;
    o_cut_stream       <= sent_stream_r[sent_rd_r];
    o_beats_drop_count <= FRAME_LEN_W'(late_drop ? head_beats : lost_beats);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_alloc_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_fire |-> (i_alloc_words != '0) && (i_alloc_words <= STORE_CNT_W'(STORE_WORDS)));

  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r <= STORE_CNT_W'(STORE_WORDS))
  else $error("gfh_egr_store: free words past the store size");

  a_frame_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> wr_idx_r < building_words)
  else $error("gfh_egr_store: frame longer than its reservation");

  a_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_end |-> (wr_idx_r + STORE_CNT_W'(wr_fire)) == building_words)
  else $error("gfh_egr_store: frame shorter than its reservation");

  a_build_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid || i_wr_end) |-> fq_built_r != fq_wr_r)
  else $error("gfh_egr_store: data for a frame with no reservation");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (3'(q_count_r) + 3'(rd_pending_r)) <= 3'(QUEUE_DEPTH));

  a_queue_empty_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    xf_fire && beat_last |-> (q_count_r == 2'd1) && !rd_pending_r && (rel_words_r == '0))
  else $error("gfh_egr_store: frame words and beats disagree");

  a_sent_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sent_push |-> (sent_count_r < (SENT_IDX_W + 1)'(SENT_DEPTH - 1)) || sent_retire)
  else $error("gfh_egr_store: more frames in the crossing FIFO than tracked");

  // After a core reset the completion count may step while nothing is tracked, as it is cleared
  // on the MAC side. From the first frame written on, every step is one frame that completed.
  logic done_settled_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_settled_r <= 1'b0;
    else if (sent_push) done_settled_r <= 1'b1;
  end

  a_done_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_settled_r |-> $onehot0(
      i_xf_done ^ done_seen_r
  ))
  else $error("gfh_egr_store: completion count moved by more than one frame");

  a_done_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_settled_r && (i_xf_done != done_seen_r) |-> frame_done && !cut_pend_r)
  else $error("gfh_egr_store: frame completed at the MAC with no normal frame tracked");

  a_retire_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(frame_done && cut_done))
  else $error("gfh_egr_store: a frame completed and a cut frame left in one cycle");

  a_cut_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_take |-> !cut_pend_r && !sent_done)
  else $error("gfh_egr_store: frame cut while another cut or a departure is pending");

  a_xf_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_xf_ready |-> (XF_LEVEL_W'(wpos_r - dpos_nxt) == i_xf_level))
  else $error("gfh_egr_store: beat positions disagree with the FIFO level");
`endif

endmodule
