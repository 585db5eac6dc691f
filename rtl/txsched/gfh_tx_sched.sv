// Transmit scheduler: per-stream descriptor queues, earliest-deadline-first grants and pacing.
module gfh_tx_sched
  import gfh_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input tb_state_t i_tb,
    input cfg_t      i_cfg,

    // CAPTURE
    input logic                      i_cap_start,
    input logic       [   CAR_W-1:0] i_cap_start_carrier,
    input sym_idx_t                  i_cap_start_sym,
    input cap_cfg_t                  i_cap_start_cfg,
    input half_prbs_t [NCARRIER-1:0] i_progress,
    input half_syms_t [NCARRIER-1:0] i_progress_sym,
    input logic                      i_flush,

    // UL SECTION LISTS
    output logic                     o_list_req,
    output logic      [STREAM_W-1:0] o_list_stream,
    output slot_idx_t                o_list_slot,
    output logic      [   SYM_W-1:0] o_list_sym,
    output logic      [         5:0] o_list_idx,
    input  ul_sect_t                 i_list_sect,
    input  logic      [         6:0] i_list_count,
    output logic                     o_list_hold,

    // EGRESS
    output logic                        o_grant_valid,
    output ul_grant_t                   o_grant,
    input  logic                        i_grant_ready,
    input  logic      [            1:0] i_departed_beats,
    input  logic                        i_rel_drop,
    input  logic      [FRAME_LEN_W-1:0] i_rel_drop_beats,
    input  logic      [  FRAME_LEN_W:0] i_store_free,

    output cnt_inc_t             o_cnt_inc,
    output logic     [IRQ_W-1:0] o_irq_evt
);

  localparam int unsigned QUEUE_DEPTH = 128;
  localparam int unsigned PKTS_W = $clog2(QUEUE_DEPTH) + 1 + SECT_PKTS_W;
  localparam int unsigned GEN_W = 3;
  localparam int unsigned KEY_W = TIME_W + STREAM_W;
  localparam int unsigned INFLIGHT_W = FRAME_LEN_W + 1;
  localparam int unsigned AVAIL_W = 20;
  localparam int unsigned BYTES_W = 17;
  localparam int unsigned CYCLES_W = 16;
  localparam int unsigned PROD_W = BYTES_W + 32;
  localparam int unsigned PENDING_W = 16;
  localparam time_t HALF_PERIOD = time_t'(PERIOD_CYC / 2);

  // Line rate in cycles per byte, 0.196608 as floor(0.196608 * 2^32). Rounded down, then the
  // product rounded up, it gives the exact ceiling for every byte count below 2^17.
  localparam logic [31:0] LINE_MULT = 32'd844424930;

  // Cycles from the now sample behind a queue key to the grant decision that uses it, one per level
  // of the EDF tree
  localparam int unsigned KEY_AGE = 8 + STREAM_W;

  // Grants pause this long after a grant or a handshake, so that the in-flight count, the
  // available bytes and the store space seen by the next decision include it.
  localparam int unsigned HOLDOFF = 4;
  localparam int unsigned HOLDOFF_W = $clog2(HOLDOFF + 1);

  // Only the cycle counter and the window and shaper settings are used here. The MTU and the tag
  // setting come with each capture start instead, so that packets keep the length they were made
  // with.
  logic unused_inputs;
  assign unused_inputs = ^{i_tb.locked, i_tb.slot, i_tb.sym, i_tb.sym_start, i_tb.step,
      i_cfg.dl_open, i_cfg.dl_close, i_cfg.dl_playout, i_cfg.ul_open, i_cfg.ul_close,
      i_cfg.ethertype, i_cfg.vlan_en, i_cfg.vlan_tci, i_cfg.jumbo, i_cfg.dst_mac, i_cfg.src_mac};

  // LIST COPY
  logic                       desc_valid;
  logic                       desc_unfit;
  logic     [   STREAM_W-1:0] desc_stream;
  ul_desc_t                   desc;
  logic     [SECT_PKTS_W-1:0] desc_pkts;
  logic     [SECT_PKTS_W-1:0] copy_discard;

  gfh_tx_copy u_copy (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_txwin            (i_cfg.ul_txwin),
      .i_cap_start        (i_cap_start),
      .i_cap_start_carrier(i_cap_start_carrier),
      .i_cap_start_sym    (i_cap_start_sym),
      .i_cap_start_cfg    (i_cap_start_cfg),
      .i_flush            (i_flush),
      .o_list_req         (o_list_req),
      .o_list_stream      (o_list_stream),
      .o_list_slot        (o_list_slot),
      .o_list_sym         (o_list_sym),
      .o_list_idx         (o_list_idx),
      .i_list_sect        (i_list_sect),
      .i_list_count       (i_list_count),
      .o_list_hold        (o_list_hold),
      .o_desc_valid       (desc_valid),
      .o_desc_unfit       (desc_unfit),
      .o_desc_stream      (desc_stream),
      .o_desc             (desc),
      .o_desc_pkts        (desc_pkts),
      .o_discard_pkts     (copy_discard)
  );

  // QUEUES
  time_t                                   base_r;
  logic     [NSTREAM-1:0]                  queue_full;
  logic     [NSTREAM-1:0]                  enq_drop;
  logic     [NSTREAM-1:0][     PKTS_W-1:0] flush_pkts;
  logic     [NSTREAM-1:0]                  eligible;
  logic     [NSTREAM-1:0][      GEN_W-1:0] gen;
  time_t    [NSTREAM-1:0]                  key;
  ul_desc_t [NSTREAM-1:0]                  head;
  logic     [NSTREAM-1:0][      PRB_W-1:0] pkt_start;
  logic     [NSTREAM-1:0][     NPRB_W-1:0] pkt_num;
  logic     [NSTREAM-1:0][FRAME_LEN_W-1:0] pkt_len;
  logic     [NSTREAM-1:0][FRAME_LEN_W-1:0] pkt_beats;
  logic     [NSTREAM-1:0]                  advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) base_r <= '0;
    else base_r <= time_sub(i_tb.now, HALF_PERIOD);
  end

  for (genvar s = 0; s < NSTREAM; s++) begin : g_queue
    localparam int unsigned CARRIER = s / NLAYER;

    logic enq;

    logic to_stream;

    assign to_stream = desc_valid && (desc_stream == STREAM_W'(s));
    assign enq = to_stream && !queue_full[s] && !desc_unfit;
    assign enq_drop[s] = to_stream && (queue_full[s] || desc_unfit);

    gfh_tx_queue #(
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_base        (base_r),
        .i_progress    (i_progress[CARRIER]),
        .i_progress_sym(i_progress_sym[CARRIER]),
        .i_enq         (enq),
        .i_enq_desc    (desc),
        .i_enq_pkts    (desc_pkts),
        .o_full        (queue_full[s]),
        .i_flush       (i_flush),
        .o_flush_pkts  (flush_pkts[s]),
        .o_eligible    (eligible[s]),
        .o_gen         (gen[s]),
        .o_key         (key[s]),
        .o_head        (head[s]),
        .o_pkt_start   (pkt_start[s]),
        .o_pkt_num     (pkt_num[s]),
        .o_pkt_len     (pkt_len[s]),
        .o_pkt_beats   (pkt_beats[s]),
        .i_advance     (advance[s])
    );
  end

  // EARLIEST DEADLINE FIRST
  // Ties on the deadline go to the stream nearest after the last one served.
  logic [STREAM_W-1:0]            rr_next_r;
  logic [ NSTREAM-1:0][KEY_W-1:0] tree_key;
  logic                           win_valid;
  logic [STREAM_W-1:0]            win_stream;
  logic [   KEY_W-1:0]            win_key;
  logic [   GEN_W-1:0]            win_gen;
  logic [STREAM_W-1:0]            unused_win_rank;

  for (genvar s = 0; s < NSTREAM; s++) begin : g_key
    assign tree_key[s] = {key[s], STREAM_W'(s) - rr_next_r};
  end

  gfh_edf_min #(
      .N     (NSTREAM),
      .KEY_W (KEY_W),
      .DATA_W(GEN_W)
  ) u_edf_min (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(eligible),
      .i_key  (tree_key),
      .i_data (gen),
      .o_valid(win_valid),
      .o_index(win_stream),
      .o_key  (win_key),
      .o_data (win_gen)
  );

  assign unused_win_rank = win_key[STREAM_W-1:0];

  // GRANT PIPELINE, STAGE 1: WINNER'S PACKET
  logic                        c1_valid_r;
  logic      [   STREAM_W-1:0] c1_stream_r;
  logic      [      GEN_W-1:0] c1_gen_r;
  time_t                       c1_key_r;
  ul_grant_t                   c1_grant_r;
  logic      [FRAME_LEN_W-1:0] c1_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c1_valid_r <= 1'b0;
    else c1_valid_r <= win_valid;
  end

  always_ff @(posedge i_clk) begin
    c1_stream_r <= win_stream;
    c1_gen_r <= win_gen;
    c1_key_r <= win_key[KEY_W-1-:TIME_W];
    c1_grant_r <= '{
        stream: win_stream,
        sym_idx: head[win_stream].sym_idx,
        section_id: head[win_stream].section_id,
        start_prb: pkt_start[win_stream],
        num_prb: pkt_num[win_stream],
        width: head[win_stream].width,
        deadline: head[win_stream].deadline,
        length: pkt_len[win_stream],
        vlan: head[win_stream].vlan
    };
    c1_beats_r <= pkt_beats[win_stream];
  end

  // STAGE 2: BYTES AHEAD OF THE LAST BYTE, AND SLACK
  logic        [ INFLIGHT_W-1:0] inflight;
  logic signed [    AVAIL_W-1:0] avail;
  logic                          c2_valid_r;
  logic        [   STREAM_W-1:0] c2_stream_r;
  logic        [      GEN_W-1:0] c2_gen_r;
  ul_grant_t                     c2_grant_r;
  logic        [FRAME_LEN_W-1:0] c2_beats_r;
  logic        [    BYTES_W-1:0] c2_bytes_r;
  dtime_t                        c2_slack_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c2_valid_r <= 1'b0;
    else c2_valid_r <= c1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    c2_stream_r <= c1_stream_r;
    c2_gen_r <= c1_gen_r;
    c2_grant_r <= c1_grant_r;
    c2_beats_r <= c1_beats_r;
    c2_bytes_r <= BYTES_W'({inflight, 3'b000}) + BYTES_W'(c1_grant_r.length) +
        BYTES_W'(WIRE_EXTRA_BYTES);
    c2_slack_r <= dtime_t'({1'b0, c1_key_r}) - dtime_t'(HALF_PERIOD) - dtime_t'(i_cfg.ul_guard) -
        dtime_t'(KEY_AGE);
  end

  // STAGES 3 TO 5: LINE-RATE CYCLES, ceil(bytes * 0.196608)
  logic                        c3_valid_r;
  logic      [   STREAM_W-1:0] c3_stream_r;
  logic      [      GEN_W-1:0] c3_gen_r;
  ul_grant_t                   c3_grant_r;
  logic      [FRAME_LEN_W-1:0] c3_beats_r;
  dtime_t                      c3_slack_r;
  logic      [     PROD_W-1:0] c3_part_r   [4];
  logic                        c4_valid_r;
  logic      [   STREAM_W-1:0] c4_stream_r;
  logic      [      GEN_W-1:0] c4_gen_r;
  ul_grant_t                   c4_grant_r;
  logic      [FRAME_LEN_W-1:0] c4_beats_r;
  dtime_t                      c4_slack_r;
  logic      [     PROD_W-1:0] c4_low_r;
  logic      [     PROD_W-1:0] c4_high_r;
  logic                        c5_valid_r;
  logic      [   STREAM_W-1:0] c5_stream_r;
  logic      [      GEN_W-1:0] c5_gen_r;
  ul_grant_t                   c5_grant_r;
  logic      [FRAME_LEN_W-1:0] c5_beats_r;
  dtime_t                      c5_slack_r;
  logic      [   CYCLES_W-1:0] c5_cycles_r;
  logic      [     PROD_W-1:0] c5_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid_r <= 1'b0;
      c4_valid_r <= 1'b0;
      c5_valid_r <= 1'b0;
    end else begin
      c3_valid_r <= c2_valid_r;
      c4_valid_r <= c3_valid_r;
      c5_valid_r <= c4_valid_r;
    end
  end

  assign c5_sum = c4_low_r + (c4_high_r << 8) + PROD_W'(32'hFFFF_FFFF);

  always_ff @(posedge i_clk) begin
    c3_stream_r <= c2_stream_r;
    c3_gen_r <= c2_gen_r;
    c3_grant_r <= c2_grant_r;
    c3_beats_r <= c2_beats_r;
    c3_slack_r <= c2_slack_r;
    c3_part_r[0] <= PROD_W'(c2_bytes_r[3:0]) * PROD_W'(LINE_MULT);
    c3_part_r[1] <= PROD_W'(c2_bytes_r[7:4]) * PROD_W'(LINE_MULT);
    c3_part_r[2] <= PROD_W'(c2_bytes_r[11:8]) * PROD_W'(LINE_MULT);
    c3_part_r[3] <= PROD_W'(c2_bytes_r[16:12]) * PROD_W'(LINE_MULT);

    c4_stream_r <= c3_stream_r;
    c4_gen_r <= c3_gen_r;
    c4_grant_r <= c3_grant_r;
    c4_beats_r <= c3_beats_r;
    c4_slack_r <= c3_slack_r;
    c4_low_r <= c3_part_r[0] + (c3_part_r[1] << 4);
    c4_high_r <= c3_part_r[2] + (c3_part_r[3] << 4);

    c5_stream_r <= c4_stream_r;
    c5_gen_r <= c4_gen_r;
    c5_grant_r <= c4_grant_r;
    c5_beats_r <= c4_beats_r;
    c5_slack_r <= c4_slack_r;
    c5_cycles_r <= CYCLES_W'(c5_sum >> 32);
  end

  // STAGE 6: CHECKS
  logic                        c6_valid_r;
  logic      [   STREAM_W-1:0] c6_stream_r;
  ul_grant_t                   c6_grant_r;
  logic      [FRAME_LEN_W-1:0] c6_beats_r;
  dtime_t                      c6_slack_r;
  logic                        c6_head_same_r;
  logic                        c6_late_r;
  logic                        c6_oversize_r;  // never covered by a full bucket
  logic                        c6_room_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) c6_valid_r <= 1'b0;
    else c6_valid_r <= c5_valid_r;
  end

  always_ff @(posedge i_clk) begin
    c6_stream_r <= c5_stream_r;
    c6_grant_r <= c5_grant_r;
    c6_beats_r <= c5_beats_r;
    c6_slack_r <= c5_slack_r;
    c6_head_same_r <= (gen[c5_stream_r] == c5_gen_r);
    c6_late_r <= dtime_t'({1'b0, c5_cycles_r}) > c5_slack_r;
    c6_oversize_r <= BYTES_W'({c5_beats_r, 3'b000}) > BYTES_W'(i_cfg.bucket_bytes);
    // Compare signed, because a bucket write below the bytes in flight leaves avail negative
    c6_room_r <= (avail >= $signed(
        AVAIL_W'({c5_beats_r, 3'b000})
    )) && (i_store_free >= (FRAME_LEN_W + 1)'(c5_grant_r.length));
  end

  // DECISION
  // A candidate whose head moved on since it was picked is ignored and picked again later. The
  // head check above is a cycle old, so an action on the same stream in the last cycle, or a
  // flush, also voids it. A frame larger than the bucket, made before a change of the MTU, the tag
  // or the bucket, is dropped at once rather than left to hold the head until it is late.
  logic                      current;
  logic                      grant;
  logic                      drop;
  logic                      acted_r;
  logic      [ STREAM_W-1:0] acted_stream_r;
  logic                      flush_r;
  logic                      grant_valid_r;
  ul_grant_t                 grant_r;
  logic      [HOLDOFF_W-1:0] holdoff_r;

  assign current = c6_valid_r && c6_head_same_r && !(acted_r && acted_stream_r == c6_stream_r) &&
      !i_flush && !flush_r;
  assign drop = current && (c6_late_r || c6_oversize_r);
  assign grant = current && !c6_late_r && !c6_oversize_r && c6_room_r && !grant_valid_r &&
      (holdoff_r == '0);

  always_comb begin
    advance = '0;
    advance[c6_stream_r] = drop || grant;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acted_r <= 1'b0;
      acted_stream_r <= '0;
      flush_r <= 1'b0;
      grant_valid_r <= 1'b0;
      holdoff_r <= '0;
      rr_next_r <= '0;
    end else begin
      acted_r <= grant || drop;
      acted_stream_r <= c6_stream_r;
      flush_r <= i_flush;
      if (grant) grant_valid_r <= 1'b1;
      else if (i_grant_ready) grant_valid_r <= 1'b0;
      if (grant || (grant_valid_r && i_grant_ready)) holdoff_r <= HOLDOFF_W'(HOLDOFF);
      else if (holdoff_r != '0) holdoff_r <= holdoff_r - 1'b1;
      if (grant || drop) rr_next_r <= c6_stream_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant) grant_r <= c6_grant_r;
  end

  assign o_grant_valid = grant_valid_r;
  assign o_grant       = grant_r;

  // SHAPER
  gfh_shaper u_shaper (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_inc           (i_cfg.shaper_inc),
      .i_bucket_bytes  (i_cfg.bucket_bytes),
      .i_grant         (grant),
      .i_grant_beats   (c6_beats_r),
      .i_departed_beats(i_departed_beats),
      .i_rel_drop      (i_rel_drop),
      .i_rel_drop_beats(i_rel_drop_beats),
      .o_inflight_beats(inflight),
      .o_avail_bytes   (avail)
  );

  // COUNTERS AND INTERRUPT
  // A flush can discard thousands of packets in one cycle, past the counter increment, so they
  // are paid out over the following cycles.
  logic [  PENDING_W-1:0] discard_pending_r;
  logic [  PENDING_W-1:0] discard_total;
  logic [  PENDING_W-1:0] discard_paid;
  logic [    NSTREAM-1:0] drop_r;
  logic [    NSTREAM-1:0] enq_drop_r;
  logic                   irq_drop_r;

  logic [  PENDING_W-1:0] flush_sum;
  logic [  PENDING_W-1:0] flush_sum_r;
  logic [SECT_PKTS_W-1:0] copy_discard_r;

  always_comb begin
    flush_sum = '0;
    for (int s = 0; s < NSTREAM; s++) flush_sum = flush_sum + PENDING_W'(flush_pkts[s]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_sum_r <= '0;
      copy_discard_r <= '0;
    end else begin
      flush_sum_r <= flush_sum;
      copy_discard_r <= copy_discard;
    end
  end

  assign discard_total = discard_pending_r + flush_sum_r + PENDING_W'(copy_discard_r);

  assign discard_paid = (discard_pending_r > PENDING_W'({CNT_INC_W{1'b1}})) ?
      PENDING_W'({CNT_INC_W{1'b1}}) : discard_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_pending_r <= '0;
      drop_r <= '0;
      enq_drop_r <= '0;
      irq_drop_r <= 1'b0;
    end else begin
      discard_pending_r <= discard_total - discard_paid;
      drop_r <= advance & {NSTREAM{drop}};
      enq_drop_r <= enq_drop;
      irq_drop_r <= drop || (enq_drop != '0);
    end
  end

  always_comb begin
    o_cnt_inc = '0;
    o_cnt_inc[C_STEP_DISCARD] = CNT_INC_W'(discard_paid);
    for (int s = 0; s < NSTREAM; s++) begin
      o_cnt_inc[C_UL_STREAM+4*s+CU_TX_DROP_GRANT] = CNT_INC_W'(drop_r[s]) +
          CNT_INC_W'(enq_drop_r[s]);
    end
    o_irq_evt = '0;
    o_irq_evt[IRQ_TX_DROP] = irq_drop_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The time base moves one cycle per cycle between steps, which the slack relies on.
  logic   [KEY_AGE:0] step_seen_r;
  dtime_t             slack_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) step_seen_r <= '1;
    else step_seen_r <= {step_seen_r[KEY_AGE-1:0], i_tb.step || !i_tb.locked};
  end

  assign slack_now = time_diff(c6_grant_r.deadline, i_tb.now) - dtime_t'(i_cfg.ul_guard);

  a_slack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    current && !i_tb.step && (step_seen_r == '0) |-> c6_slack_r == slack_now)
  else $error("gfh_tx_sched: slack %0d, expected %0d", c6_slack_r, slack_now);

  ul_grant_t grant_held_r;

  always_ff @(posedge i_clk) grant_held_r <= grant_r;

  a_grant_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid && !i_grant_ready |=> o_grant_valid && (o_grant == grant_held_r))
  else $error("gfh_tx_sched: grant changed before it was taken");

  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant && drop))
  else $error("gfh_tx_sched: grant and drop together");

  // Departures of every interval of n cycles stay within rate x (n - 1) + bucket. A bucket of
  // the set rate and depth, full after reset and after a change of the setting, pays for each
  // departed beat and never runs dry.
  localparam int unsigned BURST_BUCKET_W = $bits(i_cfg.bucket_bytes);
  localparam int unsigned BURST_INC_W = $bits(i_cfg.shaper_inc);
  localparam int unsigned BURST_W = BURST_BUCKET_W + SHAPER_FRAC_W + 2;
  localparam int unsigned BURST_SHIFT = SHAPER_FRAC_W + 3;  // 8 bytes per beat

  typedef logic signed [BURST_W-1:0] burst_t;
  typedef logic signed [BURST_W+7:0] margin_t;

  burst_t                           burst_depth;
  burst_t                           burst_fill;
  burst_t                           burst_room_r;
  logic        [   BURST_INC_W-1:0] burst_inc_r;
  logic        [BURST_BUCKET_W-1:0] burst_bucket_r;
  logic        [               1:0] burst_departed_r;
  logic        [               2:0] burst_settle_r;  // cycles since the setting changed, saturating
  margin_t                          margin;
  margin_t                          margin_need;
  logic signed [       AVAIL_W-1:0] avail_seen_r;

  assign burst_depth = burst_t'({i_cfg.bucket_bytes, SHAPER_FRAC_W'(0)});
  assign burst_fill  = burst_room_r + burst_t'(i_cfg.shaper_inc);

  always_ff @(posedge i_clk) begin
    burst_inc_r      <= i_cfg.shaper_inc;
    burst_bucket_r   <= i_cfg.bucket_bytes;
    burst_departed_r <= i_departed_beats;
    if (!i_rst_n || (i_cfg.shaper_inc != burst_inc_r) || (i_cfg.bucket_bytes != burst_bucket_r))
    begin
      burst_room_r   <= burst_depth;
      burst_settle_r <= '0;
    end else begin
      burst_room_r <= ((burst_fill >= burst_depth) ? burst_depth : burst_fill) -
          (burst_t'(burst_departed_r) <<< BURST_SHIFT);
      if (burst_settle_r != '1) burst_settle_r <= burst_settle_r + 3'd1;
    end
  end

  a_burst_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_room_r >= 0)
  else $error("gfh_tx_sched: departures past rate x interval + bucket");

  // A grant needs tokens for its beats on top of those in flight. The decision sees the shaper
  // two cycles late, which only errs on the safe side while the setting holds.
  assign margin = margin_t'(u_shaper.tokens_r) - (margin_t'(u_shaper.inflight_r) <<< BURST_SHIFT);
  assign margin_need = margin_t'(c6_beats_r) <<< BURST_SHIFT;

  a_grant_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant && (burst_settle_r >= 3'd4) |-> margin >= margin_need)
  else $error("gfh_tx_sched: grant without tokens for its beats");

  always_ff @(posedge i_clk) avail_seen_r <= avail;

  // The bucket compare of stage 6 saw the bucket of the cycle before the decision
  a_grant_fits_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> BYTES_W'({c6_beats_r, 3'b000}) <= BYTES_W'(burst_bucket_r))
  else $error("gfh_tx_sched: grant of %0d beats above the bucket", c6_beats_r);

  a_oversize_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    current && (BYTES_W'({c6_beats_r, 3'b000}) > BYTES_W'(burst_bucket_r)) |-> drop)
  else $error("gfh_tx_sched: frame above the bucket kept at the head");

  a_grant_not_in_debt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> avail_seen_r >= 0)
  else $error("gfh_tx_sched: grant while the tokens were below the bytes in flight");
`endif

endmodule
