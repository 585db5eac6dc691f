`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_cover;
  import gfh_pkg::*;
  import gfh_tb_pkg::*;

  logic clk;
  logic mac_clk;
  logic rst_n;
  logic mac_rst_n;

  assign clk = tb_top.clk;
  assign mac_clk = tb_top.mac_clk;
  assign rst_n = tb_top.rst_n;
  assign mac_rst_n = tb_top.mac_rst_n;

  // DESIGN STATE
  tb_state_t tb;
  cfg_t cfg;
  cnt_inc_t cnt;

  assign tb  = tb_top.u_dut.tb;
  assign cfg = tb_top.u_dut.cfg;
  assign cnt = tb_top.u_dut.cnt_all;

  // PRBs per packet at MTU 1,500 and 9,000, indexed by width - 8
  localparam int K_STD[9] = '{59, 53, 47, 43, 40, 37, 34, 32, 30};
  localparam int K_JUMBO[9] = '{273, 273, 273, 264, 242, 224, 208, 195, 187};

  function automatic longint fold(longint value);
    longint d;
    d = value % P;
    if (d < 0) d += P;
    if (d >= P / 2) d -= P;
    return d;
  endfunction

  longint cyc = 0;

  always_ff @(posedge clk) cyc <= cyc + 1;

  // APB WRITES THAT COMPLETE
  logic apb_write_ok;
  logic [12:0] apb_slot;

  assign apb_write_ok = tb_top.psel && tb_top.penable && tb_top.pready && tb_top.pwrite &&
      !tb_top.pslverr;
  assign apb_slot = tb_top.pwdata[12:0];

  // U-PLANE BEFORE ITS C-PLANE
  // Per stream and slot: a DL U-plane frame was parsed, and a DL C-plane record has arrived
  bit uplane_seen[NSTREAM][SLOT_PER_PERIOD];
  bit cplane_seen[NSTREAM][SLOT_PER_PERIOD];
  logic uplane_first_hit;

  always_ff @(posedge clk) begin
    uplane_first_hit <= 1'b0;
    if (!rst_n) begin
      foreach (uplane_seen[s, t]) begin
        uplane_seen[s][t] <= 1'b0;
        cplane_seen[s][t] <= 1'b0;
      end
    end else begin
      if (tb_top.u_dut.up_valid && tb_top.u_dut.up_first)
        uplane_seen[tb_top.u_dut.up_stream][int'(tb_top.u_dut.up_sym_idx)/14] <= 1'b1;
      if (tb_top.u_dut.cp_valid && !tb_top.u_dut.cp_ul) begin
        cplane_seen[tb_top.u_dut.cp_rec.stream][tb_top.u_dut.cp_rec.slot] <= 1'b1;
        if (uplane_seen[tb_top.u_dut.cp_rec.stream][tb_top.u_dut.cp_rec.slot] &&
            !cplane_seen[tb_top.u_dut.cp_rec.stream][tb_top.u_dut.cp_rec.slot])
          uplane_first_hit <= 1'b1;
      end
    end
  end

  c_uplane_before_cplane :
  cover property (@(posedge clk) uplane_first_hit);

  // FRAME-ID WRAP ON THE LONG-CP SYMBOL
  logic [SLOT_W-1:0] strobe_slot_r;
  logic [SYM_W-1:0] strobe_num_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_slot_r <= '0;
      strobe_num_r  <= '0;
    end else if (tb_top.sym_strobe) begin
      strobe_slot_r <= tb_top.sym_slot;
      strobe_num_r  <= tb_top.sym_num;
    end
  end

  c_frame_wrap_long_cp :
  cover property (@(posedge clk) tb_top.sym_strobe && tb_top.sym_slot == '0 &&
                  tb_top.sym_num == '0 && strobe_slot_r == SLOT_W'(SLOT_PER_PERIOD - 1) &&
                  strobe_num_r == SYM_W'(13));

  // TIME STEPS IN MID-SLOT
  longint step_delta;
  logic step_mid_slot;
  time_t now_r;

  always_ff @(posedge clk) now_r <= tb.now;

  assign step_delta = fold(longint'(tb.now) - longint'(now_r) - 1);
  assign step_mid_slot = (longint'(now_r) % SLOT_CYC) != 0;

  c_step_forward_mid_slot :
  cover property (@(posedge clk) rst_n && tb.step && step_mid_slot && step_delta > 0);

  c_step_backward_mid_slot :
  cover property (@(posedge clk) rst_n && tb.step && step_mid_slot && step_delta < 0);

  // BEAM COMMITS AGAINST THEIR BOUNDARY
  // The DL boundary into slot s is the cycle in which now equals the play-out start of its symbol
  // 0. The UL boundary is the first radio RX beat of symbol 0 of the slot.
  logic dl_commit;
  longint dl_commit_delta;

  assign dl_commit = rst_n && tb.locked && apb_write_ok && tb_top.paddr == A_BEAM_COMMIT;
  assign dl_commit_delta = fold(longint'(tb.now) -
                                (longint'(apb_slot) * SLOT_CYC - longint'(cfg.dl_playout)));

  c_dl_commit_before_boundary :
  cover property (@(posedge clk) dl_commit && dl_commit_delta >= -3 && dl_commit_delta < 0);

  c_dl_commit_in_boundary :
  cover property (@(posedge clk) dl_commit && dl_commit_delta == 0);

  c_dl_commit_after_boundary :
  cover property (@(posedge clk) dl_commit && dl_commit_delta > 0 && dl_commit_delta <= 3);

  logic rrx_in_packet;
  logic ul_bound;
  logic ul_commit;
  longint ul_bound_cyc;
  logic [SLOT_W-1:0] ul_bound_slot;
  logic ul_bound_seen;
  longint ul_commit_cyc;
  logic [12:0] ul_commit_slot;
  logic ul_commit_seen;

  assign ul_bound = rst_n && tb.locked && tb_top.rrx_tvalid && tb_top.rrx_tready &&
      !rrx_in_packet && tb_top.rrx_tuser[7:4] == 4'd0 &&
      (tb_top.rrx_tuser[0] == 1'b0 || cfg_car_off(0));
  assign ul_commit = rst_n && tb.locked && apb_write_ok && tb_top.paddr == A_UL_BEAM_COMMIT;

  function automatic bit cfg_car_off(int c);
    return tb_top.u_dut.car[c].new_cfg.prb == '0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrx_in_packet  <= 1'b0;
      ul_bound_seen  <= 1'b0;
      ul_commit_seen <= 1'b0;
    end else begin
      if (tb_top.rrx_tvalid && tb_top.rrx_tready) rrx_in_packet <= !tb_top.rrx_tlast;
      if (ul_bound) begin
        ul_bound_seen <= 1'b1;
        ul_bound_cyc  <= cyc;
        ul_bound_slot <= tb.slot;
      end
      if (ul_commit) begin
        ul_commit_seen <= 1'b1;
        ul_commit_cyc  <= cyc;
        ul_commit_slot <= apb_slot;
      end
    end
  end

  c_ul_commit_before_boundary :
  cover property (@(posedge clk) ul_bound && ul_commit_seen && ul_commit_slot == 13'(tb.slot) &&
                  cyc - ul_commit_cyc >= 1 && cyc - ul_commit_cyc <= 3);

  c_ul_commit_in_boundary :
  cover property (@(posedge clk) ul_bound && ul_commit && apb_slot == 13'(tb.slot));

  c_ul_commit_after_boundary :
  cover property (@(posedge clk) ul_commit && ul_bound_seen && apb_slot == 13'(ul_bound_slot) &&
                  cyc - ul_bound_cyc >= 1 && cyc - ul_bound_cyc <= 3);

  // MTU SPLITS
  // A packet of k PRBs followed by the next packet of the same section
  logic grant_take;
  ul_grant_t grant;
  ul_grant_t last_grant[NSTREAM];
  bit last_grant_valid[NSTREAM];
  logic split_std;
  logic split_jumbo;

  assign grant_take = tb_top.u_dut.grant_valid && tb_top.u_dut.grant_ready;
  assign grant = tb_top.u_dut.grant;

  function automatic bit continues(ul_grant_t prev, ul_grant_t next);
    return prev.sym_idx == next.sym_idx && prev.section_id == next.section_id &&
        int'(next.start_prb) == int'(prev.start_prb) + int'(prev.num_prb);
  endfunction

  function automatic int k_of(bit jumbo, int width);
    if (width < 8 || width > 16) return -1;
    return jumbo ? K_JUMBO[width-8] : K_STD[width-8];
  endfunction

  assign split_std = grant_take && last_grant_valid[grant.stream] && !cfg.jumbo &&
      continues(last_grant[grant.stream], grant) &&
      int'(last_grant[grant.stream].num_prb) == k_of(0, int'(grant.width));
  assign split_jumbo = grant_take && last_grant_valid[grant.stream] && cfg.jumbo &&
      continues(last_grant[grant.stream], grant) &&
      int'(last_grant[grant.stream].num_prb) == k_of(1, int'(grant.width));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (last_grant_valid[s]) last_grant_valid[s] <= 1'b0;
    end else if (grant_take) begin
      last_grant[grant.stream] <= grant;
      last_grant_valid[grant.stream] <= 1'b1;
    end
  end

  c_mtu_split_1500 :
  cover property (@(posedge clk) split_std);

  c_mtu_split_9000 :
  cover property (@(posedge clk) split_jumbo);

  // CONFIGURATION REJECT REASONS IN STATUS
  logic [7:0] reason;
  logic [7:0] reason_r;

  assign reason = tb_top.u_dut.u_csr.status_reason_r;

  always_ff @(posedge clk) reason_r <= reason;

  `define GFH_COVER_REASON(name, code) \
  c_status_``name : cover property (@(posedge clk) rst_n && reason == 8'(code) && reason_r != 8'(code));

  `GFH_COVER_REASON(range, RSN_RANGE)
  `GFH_COVER_REASON(antennas, RSN_ANTENNAS)
  `GFH_COVER_REASON(dl_load, RSN_DL_LOAD)
  `GFH_COVER_REASON(dl_open, RSN_DL_OPEN)
  `GFH_COVER_REASON(dl_latency, RSN_DL_LATENCY)
  `GFH_COVER_REASON(dl_playout, RSN_DL_PLAYOUT)
  `GFH_COVER_REASON(ul_txwin, RSN_UL_TXWIN)
  `GFH_COVER_REASON(bucket, RSN_BUCKET)
  `GFH_COVER_REASON(rate_low, RSN_RATE_LOW)
  `GFH_COVER_REASON(rate_high, RSN_RATE_HIGH)
  `GFH_COVER_REASON(ul_open, RSN_UL_OPEN)
  `GFH_COVER_REASON(commit_pending, RSN_COMMIT_PENDING)
  `GFH_COVER_REASON(car_pending, RSN_CAR_PENDING)
  `undef GFH_COVER_REASON

  // COUNTERS
  // One point per counter with a source, by its name in the register map
  `define GFH_COVER_COUNT(name, index) \
  c_count_``name : cover property (@(posedge clk) rst_n && cnt[index] != '0);

  `GFH_COVER_COUNT(ing_drop, C_ING_DROP)
  `GFH_COVER_COUNT(mac_error, C_MAC_ERROR)
  `GFH_COVER_COUNT(not_for_us, C_NOT_FOR_US)
  `GFH_COVER_COUNT(cplane_drop, C_CPLANE_DROP)
  `GFH_COVER_COUNT(underrun, C_UNDERRUN)
  `GFH_COVER_COUNT(time_step, C_TIME_STEP)
  `GFH_COVER_COUNT(step_discard, C_STEP_DISCARD)
  `GFH_COVER_COUNT(malformed, C_MALFORMED)
  `GFH_COVER_COUNT(dl_rej_slot, C_DL_REJ_SLOT)
  `GFH_COVER_COUNT(dl_rej_late, C_DL_REJ_LATE)
  `GFH_COVER_COUNT(dl_rej_overlap, C_DL_REJ_OVERLAP)
  `GFH_COVER_COUNT(dl_rej_full, C_DL_REJ_FULL)
  `GFH_COVER_COUNT(ul_rej_slot, C_UL_REJ_SLOT)
  `GFH_COVER_COUNT(ul_rej_late, C_UL_REJ_LATE)
  `GFH_COVER_COUNT(ul_rej_overlap, C_UL_REJ_OVERLAP)
  `GFH_COVER_COUNT(ul_rej_full, C_UL_REJ_FULL)
  `GFH_COVER_COUNT(rx_frames, C_RX_FRAMES)
  `GFH_COVER_COUNT(tx_frames, C_TX_FRAMES)
  `GFH_COVER_COUNT(rx_reset_loss, C_RX_RESET_LOSS)
  `GFH_COVER_COUNT(tx_reset_loss, C_TX_RESET_LOSS)
  `GFH_COVER_COUNT(dl_rej_range, C_DL_REJ_RANGE)
  `GFH_COVER_COUNT(ul_rej_range, C_UL_REJ_RANGE)
  `GFH_COVER_COUNT(ul_cplane_drop, C_UL_CPLANE_DROP)
  `GFH_COVER_COUNT(ul_sym_discard, C_UL_SYM_DISCARD)

  // Per stream, one line each, because Verilator merges the points of a generate loop
  `define GFH_COVER_STREAM(stream) \
  `GFH_COVER_COUNT(s``stream``_dl_malformed, C_DL_STREAM + 8 * stream + CD_MALFORMED) \
  `GFH_COVER_COUNT(s``stream``_dl_seq_gap_c, C_DL_STREAM + 8 * stream + CD_SEQ_GAP_C) \
  `GFH_COVER_COUNT(s``stream``_dl_seq_gap_u, C_DL_STREAM + 8 * stream + CD_SEQ_GAP_U) \
  `GFH_COVER_COUNT(s``stream``_dl_early, C_DL_STREAM + 8 * stream + CD_EARLY) \
  `GFH_COVER_COUNT(s``stream``_dl_late, C_DL_STREAM + 8 * stream + CD_LATE) \
  `GFH_COVER_COUNT(s``stream``_dl_duplicate, C_DL_STREAM + 8 * stream + CD_DUPLICATE) \
  `GFH_COVER_COUNT(s``stream``_dl_missing, C_DL_STREAM + 8 * stream + CD_MISSING) \
  `GFH_COVER_COUNT(s``stream``_dl_unscheduled, C_DL_STREAM + 8 * stream + CD_UNSCHEDULED) \
  `GFH_COVER_COUNT(s``stream``_ul_malformed, C_UL_STREAM + 4 * stream + CU_MALFORMED) \
  `GFH_COVER_COUNT(s``stream``_ul_seq_gap_c, C_UL_STREAM + 4 * stream + CU_SEQ_GAP_C) \
  `GFH_COVER_COUNT(s``stream``_ul_tx_drop_grant, C_UL_STREAM + 4 * stream + CU_TX_DROP_GRANT) \
  `GFH_COVER_COUNT(s``stream``_ul_tx_drop_release, C_UL_STREAM + 4 * stream + CU_TX_DROP_RELEASE)

  `GFH_COVER_STREAM(0)
  `GFH_COVER_STREAM(1)
  `GFH_COVER_STREAM(2)
  `GFH_COVER_STREAM(3)
  `GFH_COVER_STREAM(4)
  `GFH_COVER_STREAM(5)
  `GFH_COVER_STREAM(6)
  `GFH_COVER_STREAM(7)
  `undef GFH_COVER_STREAM
  `undef GFH_COVER_COUNT

  // FULL QUEUES
  c_dl_cplane_queue_full :
  cover property (@(posedge clk) rst_n && tb_top.u_dut.u_dl_sect_table.drop);

  c_ul_cplane_queue_full :
  cover property (@(posedge clk) rst_n && tb_top.u_dut.u_ul_sect_table.drop);

  c_tx_queue_full :
  cover property (@(posedge clk) rst_n && tb_top.u_dut.u_tx_sched.enq_drop != '0);

  // SHAPER
  // Zero tokens means that tokens less the bytes in flight are below one beat, so a waiting packet
  // is held. It counts only once a packet has been granted, because the bucket starts empty.
  logic granted_once;

  always_ff @(posedge clk) begin
    if (!rst_n) granted_once <= 1'b0;
    else if (grant_take) granted_once <= 1'b1;
  end

  c_shaper_zero_tokens :
  cover property (@(posedge clk) rst_n && granted_once &&
                  tb_top.u_dut.u_tx_sched.u_shaper.avail_r < 8);

  c_shaper_bucket_depth :
  cover property (@(posedge clk) rst_n && tb_top.u_dut.u_tx_sched.u_shaper.cap_r != 0 &&
                  tb_top.u_dut.u_tx_sched.u_shaper.tokens_r ==
                  tb_top.u_dut.u_tx_sched.u_shaper.cap_r);

  // EDF TIES
  // Two eligible queue heads with the same deadline
  function automatic bit edf_tie();
    for (int i = 0; i < NSTREAM; i++)
      for (int j = i + 1; j < NSTREAM; j++)
        if (tb_top.u_dut.u_tx_sched.eligible[i] && tb_top.u_dut.u_tx_sched.eligible[j] &&
            tb_top.u_dut.u_tx_sched.key[i] == tb_top.u_dut.u_tx_sched.key[j])
          return 1'b1;
    return 1'b0;
  endfunction

  c_edf_tie :
  cover property (@(posedge clk) rst_n && edf_tie());

  // DROPS AND CUTS ON THE TRANSMIT SIDE
  c_release_drop :
  cover property (@(posedge clk) rst_n && tb_top.u_dut.rel_drop);

  c_mac_side_cut :
  cover property (@(posedge mac_clk) mac_rst_n && tb_top.u_dut.u_egress.u_mac_side.o_cut);

  // RESETS IN MID-FRAME
  // Frames open at the MAC ports, tracked in the MAC domain from the port handshakes. A reset
  // counts only once both domains have been out of reset, so the power-up reset is left out.
  logic mac_rx_open;
  logic mac_tx_open;
  logic mac_up;
  logic core_up;

  always_ff @(posedge mac_clk) begin
    if (!mac_rst_n) begin
      mac_rx_open <= 1'b0;
      mac_tx_open <= 1'b0;
    end else begin
      if (tb_top.mac_rx_tvalid) mac_rx_open <= !tb_top.mac_rx_tlast;
      if (tb_top.mac_tx_tvalid && tb_top.mac_tx_tready) mac_tx_open <= !tb_top.mac_tx_tlast;
    end
  end

  initial begin
    mac_up  = 1'b0;
    core_up = 1'b0;
    wait (mac_rst_n === 1'b1 && rst_n === 1'b1);
    @(posedge mac_clk);
    mac_up  = 1'b1;
    core_up = 1'b1;
  end

  c_mac_reset_mid_rx_frame :
  cover property (@(posedge mac_clk) mac_up && !mac_rst_n && mac_rx_open);

  c_mac_reset_mid_tx_frame :
  cover property (@(posedge mac_clk) mac_up && !mac_rst_n && mac_tx_open);

  c_core_reset_mid_rx_frame :
  cover property (@(posedge mac_clk) core_up && mac_rst_n && !rst_n && mac_rx_open);

  c_core_reset_mid_tx_frame :
  cover property (@(posedge mac_clk) core_up && mac_rst_n && !rst_n && mac_tx_open);

  // DOWNLINK PRB ACCOUNTING OVER ALL STREAMS
  function automatic bit any_dl(int offset);
    for (int s = 0; s < NSTREAM; s++) if (cnt[C_DL_STREAM+8*s+offset] != '0) return 1'b1;
    return 1'b0;
  endfunction

  c_prb_early :
  cover property (@(posedge clk) rst_n && any_dl(CD_EARLY));

  c_prb_late :
  cover property (@(posedge clk) rst_n && any_dl(CD_LATE));

  c_prb_duplicate :
  cover property (@(posedge clk) rst_n && any_dl(CD_DUPLICATE));

  c_prb_missing :
  cover property (@(posedge clk) rst_n && any_dl(CD_MISSING));

endmodule
