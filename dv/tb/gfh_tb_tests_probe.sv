`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_probe;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LOCK_LEAD = 21504;  // 35 us, so the first boundary comes right after lock
  localparam int MARGIN = 1229;  // 2 us inside a window edge
  localparam int JITTER = 614;  // 1 us
  localparam int CHUNK_MAX = 80;  // PRBs of the largest DL U-plane frame
  localparam int COUNTER_SETTLE = 256;  // core cycles from a frame at a MAC port to its counter
  localparam int RX_SETTLE = 4500;  // received frames through the store and the section writes

  int dl_beam[NSTREAM][2];
  int ul_beam[NSTREAM][2];
  int section_next[NSTREAM];
  int prb_of[NCARRIER];
  int layers_of[NCARRIER];

  // TRAFFIC COUNTS
  int pairs_sent;
  int pairs_skipped;
  int uplane_first_streams;
  int duplicate_frames;
  int missing_chunks;
  int unallocated_chunks;
  int quiet_checks;

  // COUNTER READS UNDER TRAFFIC
  bit csr_run;
  bit csr_hold;  // another access needs the APB in a given cycle
  bit csr_rx_bound;
  bit csr_tx_bound;
  int csr_reads;
  longint csr_seen[NCNT];

  // Frames the MAC RX model finished and the block must have committed to its store
  function automatic int rx_committed();
    /*verilator no_inline_task*/
    return tb_top.u_mac.rx_sent - tb_top.u_mac.rx_bad_sent - tb_top.u_mac.rx_core_reset_frames;
  endfunction

  function automatic int pick_counter();
    /*verilator no_inline_task*/
    case ($urandom_range(
        4, 0
    ))
      0: return C_RX_FRAMES;
      1: return C_TX_FRAMES;
      2: return int'(C_DL_STREAM) + int'($urandom_range(63, 0));
      3: return int'(C_UL_STREAM) + int'($urandom_range(31, 0));
      default: return int'($urandom_range(23, 0));
    endcase
  endfunction

  // Reads counters at random while traffic runs. Counters never go back, and the frame counters lie
  // between the frames completed at the port a settling time before the read and those after it.
  task automatic csr_reader();
    int index;
    int count_before;
    int count_after;
    longint value;
    /*verilator no_inline_task*/
    while (csr_run) begin
      tb_top.u_env.wait_cycles($urandom_range(1500, 300));
      if (!csr_run || csr_hold) continue;
      index = pick_counter();
      count_before = index == C_RX_FRAMES ? rx_committed() : tb_top.u_mac.tx_frames;
      tb_top.u_env.wait_cycles(COUNTER_SETTLE);
      if (!csr_run || csr_hold) continue;
      tb_top.u_env.counter(index, value);
      count_after = index == C_RX_FRAMES ? rx_committed() : tb_top.u_mac.tx_frames;
      csr_reads++;
      if (value < csr_seen[index])
        tb_fail($sformatf(
                "counter %0d read %0d under traffic after %0d", index, value, csr_seen[index]));
      csr_seen[index] = value;
      if ((index == C_RX_FRAMES && csr_rx_bound) || (index == C_TX_FRAMES && csr_tx_bound)) begin
        if (value < longint'(count_before) || value > longint'(count_after))
          tb_fail($sformatf(
                  "counter %0d read %0d under traffic, port count %0d before and %0d after",
                  index,
                  value,
                  count_before,
                  count_after
                  ));
      end
    end
  endtask

  task automatic csr_start(bit rx_bound, bit tx_bound);
    /*verilator no_inline_task*/
    for (int i = 0; i < NCNT; i++) csr_seen[i] = 0;
    csr_rx_bound = rx_bound;
    csr_tx_bound = tx_bound;
    csr_hold = 0;
    csr_run = 1;
    fork
      csr_reader();
    join_none
  endtask

  // Stops the reader's accesses and returns once the APB is free
  task automatic csr_pause();
    /*verilator no_inline_task*/
    csr_hold = 1;
    // The reader may start an access up to one edge after it last saw the hold clear
    repeat (3) begin
      @(posedge tb_top.clk);
      while (tb_top.u_apb.busy) @(posedge tb_top.clk);
    end
  endtask

  // SET-UP
  task automatic carriers(int prb0, int layers0, int width0, int prb1, int layers1, int width1);
    /*verilator no_inline_task*/
    tb_top.u_env.cfg_carrier(0, prb0, layers0, width0);
    tb_top.u_env.cfg_carrier(1, prb1, layers1, width1);
    prb_of[0] = prb0;
    prb_of[1] = prb1;
    layers_of[0] = layers0;
    layers_of[1] = layers1;
  endtask

  // Two beams per stream and direction, with random rows
  task automatic beams(int dir);
    /*verilator no_inline_task*/
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < layers_of[c]; l++) begin
        int s;
        s = c * NLAYER + l;
        for (int k = 0; k < 2; k++) begin
          if (dir == M_DL) dl_beam[s][k] = 100 + 8 * s + k;
          else ul_beam[s][k] = 600 + 8 * s + k;
          tb_top.u_env.weight_row_random(dir, c, dir == M_DL ? dl_beam[s][k] : ul_beam[s][k]);
        end
      end
    end
  endtask

  function automatic int take_section(int s);
    /*verilator no_inline_task*/
    section_next[s] = (section_next[s] + 1) % 4096;
    return section_next[s];
  endfunction

  // Random cut points of a band into one to four pieces, as a list of boundaries
  function automatic void cut_band(input int prb, output int edge_list[$]);
    int pieces;
    int point;
    /*verilator no_inline_task*/
    edge_list = {0, prb};
    pieces = prb > 3 ? int'($urandom_range(4, 1)) : 1;
    for (int i = 1; i < pieces; i++) begin
      bit known;
      point = int'($urandom_range(prb - 1, 1));
      known = 0;
      foreach (edge_list[j]) if (edge_list[j] == point) known = 1;
      if (!known) edge_list.push_back(point);
    end
    edge_list.sort();
  endfunction

  // DOWNLINK PAIR
  // Frames of a symbol pair (first_sym and the next) of every enabled stream: random sections
  // over pieces of the band, U-plane in random chunks shuffled over both symbols and carriers,
  // some chunks never sent, some sent twice, some of unallocated PRBs, and the C-plane of a random
  // half of the streams after their U-plane.
  int burst_bytes;

  task automatic dl_pair_frames(int first_sym, output rx_frame early[$], output rx_frame late[$],
                                output int uplane[$]);
    int slot;
    int edge_list[$];
    bit alloc[2][NPRB_MAX];
    /*verilator no_inline_task*/
    slot = slot_of_sym(first_sym);
    burst_bytes = 0;
    early = {};
    late = {};
    uplane = {};
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < layers_of[c]; l++) begin
        int s;
        bit cplane_late;
        s = c * NLAYER + l;
        cplane_late = $urandom_range(1, 0) == 1;
        if (cplane_late) uplane_first_streams++;
        for (int k = 0; k < 2; k++) for (int p = 0; p < NPRB_MAX; p++) alloc[k][p] = 0;

        // Sections
        cut_band(prb_of[c], edge_list);
        for (int i = 0; i + 1 < edge_list.size(); i++) begin
          int which;
          int start_sym;
          int num_sym;
          rx_frame frame;
          if ($urandom_range(99, 0) < 15) continue;
          which = int'($urandom_range(4, 0));
          start_sym = which == 1 ? 1 : 0;
          num_sym = which >= 2 ? 2 : 1;
          for (int k = start_sym; k < start_sym + num_sym; k++)
          for (int p = edge_list[i]; p < edge_list[i+1]; p++) alloc[k][p] = 1;
          frame = tb_top.u_env.cplane_frame(
              M_DL,
              c,
              l,
              slot,
              (first_sym + start_sym) % 14,
              num_sym,
              take_section(
                  s
              ),
              edge_list[i],
              edge_list[i+1] - edge_list[i],
              dl_beam[s][$urandom_range(
                  1, 0)]
          );
          if (cplane_late) late.push_back(frame);
          else early.push_back(frame);
          burst_bytes += 84;
        end

        // U-plane chunks, coded as symbol, carrier, layer, start and count
        for (int k = 0; k < 2; k++) begin
          int p;
          p = 0;
          while (p < prb_of[c]) begin
            int n;
            bit any;
            n = int'($urandom_range(CHUNK_MAX, 1));
            if (n > prb_of[c] - p) n = prb_of[c] - p;
            any = 0;
            for (int q = p; q < p + n; q++) any |= alloc[k][q];
            if (!any && $urandom_range(99, 0) >= 25) begin
              p += n;
              continue;
            end
            if (!any) unallocated_chunks++;
            if (any && $urandom_range(99, 0) < 4) begin
              missing_chunks++;
              p += n;
              continue;
            end
            uplane.push_back((k << 28) | (c << 24) | (l << 20) | (p << 9) | n);
            burst_bytes += 58 + n * gfh_dpi_prb_bytes(car_at(c, slot).width);
            if ($urandom_range(99, 0) < 4) begin
              int d;
              d = int'($urandom_range(n, 1));
              uplane.push_back((k << 28) | (c << 24) | (l << 20) | ((p + n - d) << 9) | d);
              burst_bytes += 58 + d * gfh_dpi_prb_bytes(car_at(c, slot).width);
              duplicate_frames++;
            end
            p += n;
          end
        end
      end
    end
    uplane.shuffle();
  endtask

  // Sends a pair's burst 2 to 3 us after the second symbol's window opens, or at once if a step
  // has passed that time. A burst that can no longer end 2 us before the first symbol's window
  // closes is not sent, and then the pair has no sections either.
  task automatic send_burst(int first_sym, rx_frame early[$], rx_frame late[$], int uplane[$]);
    /*verilator no_inline_task*/
    foreach (early[i]) tb_top.u_mac.send(early[i]);
    foreach (uplane[i]) begin
      int code;
      code = uplane[i];
      tb_top.u_env.send_uplane((code >> 24) & 1, (code >> 20) & 3, sym_wrap(first_sym + (code >> 28)
                               ), (code >> 9) & 511, code & 511);
    end
    foreach (late[i]) tb_top.u_mac.send(late[i]);
  endtask

  task automatic dl_pair(int first_sym, output bit sent, input longint start_pos = -1);
    rx_frame early[$];
    rx_frame late[$];
    int uplane[$];
    longint start;
    longint close_pos;
    longint slack;
    /*verilator no_inline_task*/
    start = tadd(air_of(sym_wrap(first_sym + 1)),
                 P - dl_open_cyc() + MARGIN + $urandom_range(JITTER, 0));
    if (start_pos >= 0) start = start_pos;
    close_pos = tadd(air_of(first_sym), P - dl_close_cyc());
    if (tdiff(start, now_tb()) > 0) tb_top.u_env.wait_now(start);
    dl_pair_frames(first_sym, early, late, uplane);
    sent = tdiff(close_pos, now_tb()) > longint'(real'(burst_bytes) * 0.2) + 2 * MARGIN;
    if (!sent) begin
      pairs_skipped++;
      tb_info($sformatf(
              "pair of symbol %0d skipped, %0d cycles before its close",
              first_sym,
              tdiff(
                  close_pos, now_tb()
              )
              ));
      return;
    end
    send_burst(first_sym, early, late, uplane);
    tb_top.u_mac.wait_rx_idle();
    slack = tdiff(close_pos, now_tb());
    if (slack < MARGIN)
      tb_fail($sformatf(
              "burst of symbol %0d ended %0d cycles before its window closed", first_sym, slack));
    pairs_sent++;
  endtask

  // UPLINK SECTIONS
  // Random sections of every enabled stream over symbols of one slot, each sent once the window of
  // its first symbol is open. A carrier named by full_carrier gets one full-band section per stream
  // instead.
  typedef struct packed {
    int start_sym;
    int stream;
    int count;
    int first_prb;
    int num_prb;
    int beam;
  } ul_section_t;

  // Waits for the window of a UL symbol to be open
  task automatic wait_ul_window(int sym_idx);
    longint open_pos;
    /*verilator no_inline_task*/
    open_pos = tadd(air_of(sym_idx), P - int'(ns2cyc(ul_open_ns)) + MARGIN);
    if (tdiff(open_pos, now_tb()) > 0) tb_top.u_env.wait_now(open_pos);
    if (tdiff(tadd(air_of(sym_idx), P - int'(ns2cyc(ul_close_ns))), now_tb()) < 2 * MARGIN)
      tb_fail($sformatf("UL sections of symbol %0d due after their window", sym_idx));
  endtask

  task automatic ul_group(int first_sym, int num_sym, int full_carrier = -1);
    int slot;
    int edge_list[$];
    ul_section_t later[$];
    /*verilator no_inline_task*/
    slot = slot_of_sym(first_sym);
    wait_ul_window(first_sym);
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < layers_of[c]; l++) begin
        int s;
        s = c * NLAYER + l;
        if (c == full_carrier) begin
          tb_top.u_env.send_cplane(M_UL, c, l, slot, first_sym % 14, num_sym, take_section(s), 0,
                                   prb_of[c], ul_beam[s][0]);
          continue;
        end
        cut_band(prb_of[c], edge_list);
        for (int i = 0; i + 1 < edge_list.size(); i++) begin
          ul_section_t section;
          if ($urandom_range(99, 0) < 15) continue;
          section.start_sym = int'($urandom_range(num_sym - 1, 0));
          section.stream = s;
          section.count = int'($urandom_range(num_sym - section.start_sym, 1));
          section.first_prb = edge_list[i];
          section.num_prb = edge_list[i+1] - edge_list[i];
          section.beam = ul_beam[s][$urandom_range(1, 0)];
          if (section.start_sym > 0) begin
            later.push_back(section);
            continue;
          end
          tb_top.u_env.send_cplane(M_UL, c, l, slot, first_sym % 14, section.count, take_section(s),
                                   section.first_prb, section.num_prb, section.beam);
        end
      end
    end

    // Sections that start on a later symbol, which the block rejects before its window opens
    for (int k = 1; k < num_sym; k++) begin
      bit waited;
      waited = 0;
      foreach (later[i]) begin
        if (later[i].start_sym != k) continue;
        if (!waited) wait_ul_window(sym_wrap(first_sym + k));
        waited = 1;
        tb_top.u_env.send_cplane(M_UL, later[i].stream / NLAYER, later[i].stream % NLAYER, slot,
                                 (first_sym + k) % 14, later[i].count, take_section(later[i].stream
                                 ), later[i].first_prb, later[i].num_prb, later[i].beam);
      end
    end
  endtask

  // CHECKS
  // Cycles until the next play-out start
  function automatic longint play_gap();
    int m;
    longint d;
    /*verilator no_inline_task*/
    m = sym_at(now_tb());
    for (int k = 0; k < 4; k++) begin
      d = tdiff(tadd(air_of(sym_wrap(m + k)), P - dl_playout_cyc()), now_tb());
      if (d > 0) return d;
    end
    return 0;
  endfunction

  // Every counter the model predicts, compared once received frames have settled and no symbol
  // plays, if that comes before limit_pos
  task automatic quiet_check(string where, longint limit_pos);
    bit found;
    /*verilator no_inline_task*/
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_env.wait_cycles(RX_SETTLE);
    found = 0;
    for (int i = 0; i < 60 && !found; i++) begin
      if (play_list.size() == 0 && play_gap() > 1500) found = 1;
      else tb_top.u_env.wait_cycles(200);
    end
    if (!found || tdiff(limit_pos, now_tb()) < 1500) begin
      tb_info({"no quiet point for the counter check ", where});
      return;
    end
    tb_top.u_env.wait_cycles(50);
    csr_pause();
    tb_top.u_env.check_model_counters(where);
    csr_hold = 0;
    quiet_checks++;
  endtask

  // Packets of the model with a given PRB count and width
  function automatic int model_packets(int num_prb, int width);
    int total;
    int sym;
    int section;
    int start;
    int num;
    int w;
    int dl;
    /*verilator no_inline_task*/
    total = 0;
    for (int s = 0; s < NSTREAM; s++)
    for (int k = 0; k < gfh_dpi_ul_packets(s); k++) begin
      void'(gfh_dpi_ul_packet_info(s, k, sym, section, start, num, w, dl));
      if (num == num_prb && w == width) total++;
    end
    return total;
  endfunction

  // Packets of the model that have neither left nor been passed over at the MAC port
  function automatic int queued_packets();
    int total;
    /*verilator no_inline_task*/
    total = 0;
    for (int s = 0; s < NSTREAM; s++)
    total += gfh_dpi_ul_packets(s) - tb_top.u_mac.tx_next_index[s];
    return total;
  endfunction

  task automatic expect_frames_counter(string what);
    longint value;
    /*verilator no_inline_task*/
    tb_top.u_env.counter(C_TX_FRAMES, value);
    if (value != longint'(tb_top.u_mac.tx_frames))
      tb_fail(
          $sformatf(
          "%s: TX_FRAMES %0d, the MAC took %0d frames whole", what, value, tb_top.u_mac.tx_frames));
    tb_top.u_env.counter(C_RX_FRAMES, value);
    if (value != longint'(rx_committed()))
      tb_fail($sformatf(
              "%s: RX_FRAMES %0d, the MAC sent %0d good frames", what, value, rx_committed()));
  endtask

  function automatic void traffic_info();
    /*verilator no_inline_task*/
    tb_info($sformatf(
            {
              "%0d pairs sent, %0d skipped, %0d streams with U-plane first, %0d duplicate frames, ",
              "%0d missing and %0d unallocated chunks, %0d counter reads under traffic, ",
              "%0d quiet counter checks"
            },
            pairs_sent,
            pairs_skipped,
            uplane_first_streams,
            duplicate_frames,
            missing_chunks,
            unallocated_chunks,
            csr_reads,
            quiet_checks
            ));
  endfunction

  // Time step by jump cycles, forward or back, with its edge 65 cycles from now
  task automatic step_mid_play(longint jump);
    bit step;
    /*verilator no_inline_task*/
    tb_top.u_timing.pps_at(tadd(now_tb(), P + jump + 65), 0, step);
    if (!step) tb_fail("time step not seen by the testbench");
  endtask

  // DOWNLINK: BOTH CARRIERS, RANDOM SECTIONS, COMMIT RACE AND STEPS BOTH WAYS
  // Both carriers at 273 PRBs, 4 layers and 9 bits with radio TX backpressure. Pairs of symbols
  // 4 to 13 of slot x and 0 to 7 of slot x + 1 come as random sections and shuffled U-plane at
  // line rate. New rows for every beam are written during play-out, and their commit completes a
  // random 3 cycles around the boundary into x + 1. After the burst of symbols 2 and 3 of x + 1 a
  // forward step passes over symbol 2 while symbol 1 may still play, and a backward step of 5 to
  // 25 us follows the next burst. Both land in mid-slot.
  task automatic probe_dl_mix();
    int slot;
    int offset;
    longint strobe_cyc;
    longint boundary_cyc;
    longint boundary_pos;
    bit in_time;
    bit sent;
    bit step;
    longint jump;
    int last;
    int playing[$];
    longint underruns;
    logic [31:0] value;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_200_000;
    slot = 1700;
    last = (slot + 1) * 14 + 7;
    tb_top.u_env.power_on();
    carriers(273, 4, 9, 273, 4, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    beams(M_DL);
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_phy.tx_ready_mode = 1;
    tb_top.u_env.lock_before(slot * 14, LOCK_LEAD);
    csr_start(1, 1);

    // Slot x
    for (int k = 4; k <= 12; k += 2) begin
      dl_pair(slot * 14 + k, sent);
      if (k == 6) begin
        tb_top.u_tests_sect.check_pending(M_DL, "bring-up commit");
        beams(M_DL);
      end
      quiet_check($sformatf("after the burst of symbol %0d", slot * 14 + k), tadd(
                  air_of(slot * 14 + k + 3), P - dl_open_cyc()));
    end

    // Symbols 0 and 1 of x + 1, and the commit racing their boundary
    dl_pair((slot + 1) * 14, sent);
    offset = int'($urandom_range(6, 0)) - 3;
    csr_pause();
    tb_top.u_tests_sect.wait_strobe(slot * 14 + 13, strobe_cyc);
    boundary_pos = tadd(air_of((slot + 1) * 14), P - dl_playout_cyc());
    boundary_cyc = strobe_cyc + tdiff(boundary_pos, air_of(slot * 14 + 13));
    tb_top.u_tests_sect.commit_race(M_DL, slot + 1, boundary_cyc, boundary_pos, offset, in_time);
    csr_hold = 0;

    // Forward step after the next burst
    dl_pair((slot + 1) * 14 + 2, sent);
    tb_top.u_env.wait_cycles($urandom_range(3000, 200));
    // The step lands 200 to 12,000 cycles past the play-out start of symbol 2, so that symbol is
    // passed over and symbol 1 may still play. The specification does not say when the new head
    // starts while an old symbol still plays, so the next play-out start is kept at least 9,920
    // cycles after the landing, which leaves time to finish symbol 1.
    jump = tdiff(
        tadd(
            air_of((slot + 1) * 14 + 2), P - dl_playout_cyc() + $urandom_range(12000, 200)
        ),
        tadd(
            now_tb(), 65)
    );
    if (jump < 0) tb_fail("forward step planned too late");
    tb_info($sformatf("forward step of %0d cycles", jump));
    // A symbol that plays at the step is finished, so in the new time it can end past its deadline.
    // The late check is off for those symbols alone, and they are still compared bit-exact.
    playing = play_list;
    tb_top.u_phy.dl_late_fatal = playing.size() == 0;
    step_mid_play(jump);
    while (!tb_top.u_phy.dl_late_fatal) begin
      bit owed;
      owed = 0;
      foreach (playing[i]) foreach (play_list[j]) if (play_list[j] == playing[i]) owed = 1;
      if (!owed) tb_top.u_phy.dl_late_fatal = 1;
      else tb_top.u_env.wait_cycles(50);
    end

    quiet_check("after the forward step", tadd(air_of((slot + 1) * 14 + 5), P - dl_open_cyc()));

    // Backward step after the next burst
    dl_pair((slot + 1) * 14 + 4, sent);
    tb_top.u_env.wait_cycles($urandom_range(3000, 200));
    jump = longint'($urandom_range(15360, 3072));
    tb_info($sformatf("backward step of %0d cycles", jump));
    step_mid_play(-jump);
    quiet_check("after the backward step", tadd(air_of((slot + 1) * 14 + 7), P - dl_open_cyc()));
    dl_pair((slot + 1) * 14 + 6, sent);

    // End
    tb_top.u_env.wait_played(last);
    tb_top.u_env.wait_rx_idle();
    csr_run = 0;
    csr_pause();
    traffic_info();
    if (tb_top.u_phy.dl_nonzero_packets < 8) tb_fail("too few radio TX packets carried signal");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();

    // The specification does not say whether a symbol finished after a forward step counts as an
    // underrun, so only those late packets may count.
    tb_top.u_env.counter(C_UNDERRUN, underruns);
    tb_info($sformatf(
            "%0d radio TX packets ended past their deadline after the step, UNDERRUN %0d",
            tb_top.u_phy.dl_late_packets,
            underruns
            ));
    if (underruns > longint'(tb_top.u_phy.dl_late_packets))
      tb_fail($sformatf(
              "UNDERRUN %0d, only %0d packets ended late", underruns, tb_top.u_phy.dl_late_packets
              ));
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
    tb_top.u_tests_sect.check_pending(M_DL, "end of test");
    tb_top.u_env.reg_read(A_IRQ_STATUS, value);
    if (value[IRQ_DL_LATE_COMMIT])
      tb_fail("DL_LATE_COMMIT set, and no boundary applied a commit late");
    expect_frames_counter("end of test");
  endtask

  // UPLINK: BOTH CARRIERS ACROSS THE FRAME-ID WRAP, BOTH MTUS, MAC STALLS, COMMIT RACE
  // Carrier 0 at 273 PRBs and 9 bits, carrier 1 at 273 PRBs and 16 bits, 4 layers each. Random
  // sections for symbols 6 to 11 of slot 5,119 leave at the 1,500-byte MTU. The MTU becomes 9,000
  // bytes between two captures, with no packet queued, and symbols 0 to 3 of slot 0 leave at it,
  // with full-band sections on carrier 1 so that they split. A PPS falls at the wrap, on the
  // long-CP symbol 0, and the UL commit of new rows completes a random 3 cycles around the boundary
  // into slot 0. The MAC stalls inside frames and between them.
  task automatic probe_ul_wrap();
    int slot;
    int offset;
    longint strobe_cyc;
    longint boundary_cyc;
    longint boundary_pos;
    bit in_time;
    logic [31:0] value;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_200_000;
    slot = SLOT_PER_PERIOD - 1;
    tb_top.u_env.power_on();
    carriers(273, 4, 9, 273, 4, 16);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 2000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    beams(M_UL);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_mac.tx_mode = 2;
    tb_top.u_mac.tx_between_stall_pct = 3;
    tb_top.u_mac.tx_between_stall_cycles = 8000;
    fork
      tb_top.u_tests_sect.rrx_monitor();
    join_none
    tb_top.u_env.lock_before(slot * 14, LOCK_LEAD, 63);
    csr_start(1, 1);

    // Slot 5,119 at MTU 1,500, with new rows written while capture runs
    for (int k = 6; k <= 10; k += 2) begin
      ul_group(slot * 14 + k, 2);
      if (k == 6) begin
        tb_top.u_tests_sect.check_pending(M_UL, "bring-up commit");
        beams(M_UL);
      end
    end
    ul_group(0, 2, 1);
    ul_group(2, 2, 1);

    // PPS at the wrap, and the MTU change after the capture of symbol 13
    fork
      begin
        bit step;
        tb_top.u_timing.pps(64, 0, step, cyc_of(0, cyc_now() + 200));
        if (step) tb_fail("testbench saw the wrap PPS as a step");
      end
    join_none
    tb_top.u_env.wait_now(14000);
    if (tb_top.u_phy.ul_busy) tb_fail("capture of symbol 13 still running at the MTU change");
    // Packets dropped at the end of a stream's queue also count here, so this is only reported
    if (queued_packets() != 0)
      tb_info($sformatf(
              "%0d packets not yet seen at the MAC port at the MTU change", queued_packets()));
    tb_top.u_env.cfg_mtu(1);

    // Commit against the boundary into slot 0
    offset = int'($urandom_range(6, 0)) - 3;
    csr_pause();
    tb_top.u_tests_sect.wait_strobe(1, strobe_cyc);
    boundary_cyc = strobe_cyc + tb_top.u_phy.ul_latency;
    boundary_pos = tadd(air_of(1), tb_top.u_phy.ul_latency);
    tb_top.u_tests_sect.commit_race(M_UL, 0, boundary_cyc, boundary_pos, offset, in_time);
    csr_hold = 0;

    tb_top.u_tests_ul.finish(3, 1);
    csr_run = 0;
    csr_pause();
    if (tb_top.u_tests_sect.rrx_sym0_start != boundary_cyc)
      tb_fail($sformatf(
              "symbol 0 started on radio RX in cycle %0d, boundary taken as %0d",
              tb_top.u_tests_sect.rrx_sym0_start,
              boundary_cyc
              ));
    traffic_info();
    tb_info($sformatf(
            "%0d long stalls, %0d frames, %0d cut",
            tb_top.u_mac.tx_long_stalls,
            tb_top.u_mac.tx_frames,
            tb_top.u_mac.tx_error_frames
            ));
    if (model_packets(53, 9) == 0 || model_packets(30, 16) == 0)
      tb_fail("no section was split at the 1,500-byte MTU on both carriers");
    if (model_packets(187, 16) == 0) tb_fail("no section was split at the 9,000-byte MTU");
    tb_top.u_tests_sect.check_pending(M_UL, "end of test");
    tb_top.u_env.reg_read(A_IRQ_STATUS, value);
    if (value[IRQ_UL_LATE_COMMIT])
      tb_fail("UL_LATE_COMMIT set, and no boundary applied a commit late");
    expect_frames_counter("end of test");
  endtask

  // RESETS OF EACH DOMAIN UNDER TRAFFIC OF BOTH CARRIERS AND DIRECTIONS
  // Carrier 0 at 273 PRBs, 2 layers and 9 bits, carrier 1 at 120 PRBs, 2 layers and 12 bits, with
  // random DL and UL sections. A MAC-domain reset cuts a received frame while the MAC holds tready
  // low inside an uplink frame. An APB read in the first core cycle after it, and the next received
  // frame in the first MAC cycle. Later a core-domain reset comes in mid-burst while radio RX is
  // capturing, with an APB read, radio RX beats and a received frame in the first cycle after it,
  // and a second bring-up with traffic.
  localparam int CUT_POS = 400;  // bytes of the received frame taken before the MAC reset
  localparam int CUT_MIN_BYTES = 600;
  localparam int TX_OPEN_BEATS = 64;  // uplink beats still to come when the cut frame starts
  task automatic reset_accesses_first_cycle();
    logic [31:0] id;
    bit err;
    /*verilator no_inline_task*/
    while (tb_top.mac_rst_n !== 1'b0) @(posedge tb_top.clk);
    while (tb_top.mac_rst_n !== 1'b1) @(posedge tb_top.clk);
    tb_top.u_apb.access_here(1'b0, A_ID, '0, 4'h0, id, err);
    if (err) tb_fail("APB access right after the MAC reset ended with PSLVERR");
    if (id != ID_VALUE) tb_fail($sformatf("ID read right after the MAC reset: %08h", id));
  endtask

  // U-plane frame of a burst with the most bytes
  function automatic int longest_uplane(int slot, int uplane[$]);
    int best;
    int best_bytes;
    int bytes;
    int width;
    /*verilator no_inline_task*/
    best = 0;
    best_bytes = 0;
    foreach (uplane[i]) begin
      width = car_at((uplane[i] >> 24) & 1, slot).width;
      bytes = 58 + (uplane[i] & 511) * gfh_dpi_prb_bytes(width);
      if (bytes > best_bytes) begin
        best = i;
        best_bytes = bytes;
      end
    end
    if (best_bytes < CUT_MIN_BYTES)
      tb_fail($sformatf("longest U-plane frame of the burst is %0d bytes", best_bytes));
    return best;
  endfunction

  // The burst of a symbol pair, held until an uplink frame has taken 64 bytes and has 64 beats
  // still to come, with the MAC RX port idle. Its longest U-plane frame goes first, and the MAC
  // reset starts once 400 bytes of it are in, 4 cycles into a stall of the uplink frame. The
  // rest of the burst waits in the MAC queue and resumes in the first MAC cycle after the reset.
  task automatic dl_pair_mac_reset(int first_sym, longint start_pos);
    rx_frame early[$];
    rx_frame late[$];
    int uplane[$];
    int cut;
    longint close_pos;
    longint slack;
    longint limit;
    /*verilator no_inline_task*/
    close_pos = tadd(air_of(first_sym), P - dl_close_cyc());
    if (tdiff(start_pos, now_tb()) > 0) tb_top.u_env.wait_now(start_pos);
    dl_pair_frames(first_sym, early, late, uplane);
    cut = longest_uplane(slot_of_sym(first_sym), uplane);
    csr_pause();
    tb_top.u_mac.wait_rx_idle();

    // Uplink frame that stays open while the cut frame takes its first 400 bytes
    limit = cyc_now() + 60000;
    forever begin
      @(negedge tb_top.mac_clk);
      if (tb_top.u_mac.tx_in_frame && tb_top.u_mac.tx_bytes.size() >= 64 &&
          tx_frame_beats() - tb_top.u_mac.tx_bytes.size() / 8 >= TX_OPEN_BEATS)
        break;
      if (cyc_now() > limit) tb_fail("no uplink frame open at the MAC TX port for the MAC reset");
    end
    if (tdiff(close_pos, now_tb()) < longint'(real'(burst_bytes) * 0.2) + 2 * MARGIN)
      tb_fail($sformatf(
              "burst of symbol %0d held until %0d cycles before its window closed",
              first_sym,
              tdiff(
                  close_pos, now_tb()
              )
              ));
    begin
      int code;
      code = uplane[cut];
      uplane.delete(cut);
      tb_top.u_env.send_uplane((code >> 24) & 1, (code >> 20) & 3, sym_wrap(first_sym + (code >> 28)
                               ), (code >> 9) & 511, code & 511);
    end
    send_burst(first_sym, early, late, uplane);

    // Both frames open, then 4 cycles into a stall of the uplink frame
    do begin
      @(negedge tb_top.mac_clk);
      if (!tb_top.u_mac.tx_in_frame || cyc_now() > limit)
        tb_fail("no cycle with a frame open at both MAC ports");
    end while (!(tb_top.u_mac.rx_current != null && tb_top.u_mac.rx_pos >= CUT_POS));
    tb_top.u_mac.tx_stall_left = 30;
    repeat (4) @(posedge tb_top.mac_clk);
    if (!(tb_top.u_mac.rx_current != null && tb_top.u_mac.tx_in_frame))
      tb_fail("no frame open at both MAC ports as the MAC reset starts");
    fork
      tb_top.u_mac.reset_domain(12);
      reset_accesses_first_cycle();
    join
    csr_hold = 0;
    if (tb_top.u_mac.rx_cut != 1) tb_fail("the MAC reset did not cut a received frame");

    tb_top.u_mac.wait_rx_idle();
    slack = tdiff(close_pos, now_tb());
    if (slack < MARGIN)
      tb_fail($sformatf(
              "burst of symbol %0d ended %0d cycles before its window closed", first_sym, slack));
    pairs_sent++;
  endtask

  // Uplink packets that never left against drops and reset losses, and the model's counters
  task automatic phase_check(string where, bit counters);
    /*verilator no_inline_task*/
    csr_pause();
    tb_top.u_tests_reset.check_ul_accounting(where);
    if (counters) tb_top.u_env.check_model_counters(where);
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, {where, ": underrun"});
    tb_top.u_env.expect_counter(C_ING_DROP, 0, {where, ": ingress drop"});
    csr_hold = 0;
  endtask

  task automatic probe_reset_mix();
    int slot;
    int second;
    bit sent;
    longint value;
    longint expected;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_500_000;
    slot = 2600;
    tb_top.u_env.power_on();
    carriers(273, 2, 9, 120, 2, 12);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 2000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    beams(M_DL);
    beams(M_UL);
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_mac.tx_mode   = 1;
    tb_top.u_env.lock_before(slot * 14, LOCK_LEAD);
    csr_start(1, 1);

    // Both directions on symbols 4 to 7, then the MAC reset in the burst of 8 and 9. Carrier 0
    // has a full-band section per layer over symbols 4 and 5, so that uplink frames of symbol 5
    // leave while its capture runs.
    ul_group(slot * 14 + 4, 2, 0);
    dl_pair(slot * 14 + 4, sent);
    ul_group(slot * 14 + 6, 2);
    dl_pair(slot * 14 + 6, sent);
    csr_rx_bound = 0;
    csr_tx_bound = 0;
    // The burst of 8 and 9 starts late in its window, so it meets the uplink frames of symbol 5
    dl_pair_mac_reset(slot * 14 + 8, tadd(air_of(slot * 14 + 6), 300));
    csr_pause();
    tb_top.u_env.counter(C_TX_RESET_LOSS, value);
    csr_hold = 0;
    if (value < 1) tb_fail("TX_RESET_LOSS 0 after a MAC reset cut an uplink frame");
    dl_pair(slot * 14 + 10, sent);
    ul_group(slot * 14 + 12, 2);
    dl_pair(slot * 14 + 12, sent);

    // Everything up to symbol 11 has played and every packet of symbols 4 to 7 is past its window
    tb_top.u_env.wait_played(slot * 14 + 11);
    phase_check("after the MAC reset", 1);
    tb_top.u_env.counter(C_RX_RESET_LOSS, value);
    if (value != longint'(tb_top.u_mac.rx_cut))
      tb_fail($sformatf("RX_RESET_LOSS %0d, %0d received frames cut", value, tb_top.u_mac.rx_cut));
    if (tb_top.u_mac.tx_frames == 0) tb_fail("no uplink frame left");

    // Core reset in a burst of slot x + 1 sent late in its window, while radio RX captures
    // symbol 11
    tb_top.u_env.wait_now(tadd(air_of(slot * 14 + 12), 600));
    begin
      rx_frame early[$];
      rx_frame late[$];
      int uplane[$];
      dl_pair_frames((slot + 1) * 14, early, late, uplane);
      send_burst((slot + 1) * 14, early, late, uplane);
    end
    csr_run = 0;
    csr_pause();
    while (!(tb_top.u_mac.rx_current != null && tb_top.u_mac.rx_pos >= 400))
      @(posedge tb_top.mac_clk);
    if (!tb_top.u_phy.ul_busy) tb_fail("radio RX idle at the core reset");
    begin
      rx_frame held;
      held = new(
          encode_frame(
              make_hdr(
                  MSG_DL_U, 0, 1, 0, slot + 1, 1, 1, 0, 0, 1, 9, 0
              ),
              tb_top.u_env.zero_bytes(
                  28)
          )
      );
      held.after_core_release = 1;
      tb_top.u_mac.rx_queue.push_front(held);
    end
    // The reset outlasts the received frame that is open, so the held frame starts in the first
    // MAC cycle after it
    tb_top.core_reset(600, 1, A_ID, 1);
    if (tb_top.last_reset_read != ID_VALUE)
      tb_fail($sformatf(
              "ID read in the first cycle after the core reset: %08h", tb_top.last_reset_read));
    tb_top.u_env.wait_cycles(400);
    if (tb_top.u_mac.core_release_armed)
      tb_fail("no received frame started right after the core reset");
    // The frames of the burst must be checked before the carriers are configured again, or they
    // would meet the new configuration in the block and the old one in the model
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.wait_cycles(RX_SETTLE);

    // Second bring-up and traffic
    second = slot + 40;
    tb_top.u_env.power_on();
    carriers(200, 2, 9, 273, 2, 10);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 2000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    beams(M_DL);
    beams(M_UL);
    tb_top.u_env.commit(M_DL, second);
    tb_top.u_env.commit(M_UL, second);
    tb_top.u_env.lock_before(second * 14, LOCK_LEAD);
    csr_start(0, 0);
    ul_group(second * 14 + 4, 2);
    dl_pair(second * 14 + 4, sent);
    ul_group(second * 14 + 6, 2);
    dl_pair(second * 14 + 6, sent);
    tb_top.u_env.wait_played(second * 14 + 7);
    tb_top.u_env.wait_now(tadd(air_of(second * 14 + 8), ns2cyc(ul_txwin_ns) + 2000));
    csr_run = 0;
    traffic_info();

    // A frame that starts just after the core reset may be dropped by the MAC side, and the model
    // never sees it, so NOT_FOR_US may be one above the model.
    phase_check("after the core reset", 0);
    for (int i = 0; i < NCNT; i++) begin
      if (gfh_dpi_counter_known(i) == 0) continue;
      tb_top.u_env.counter(i, value);
      expected = longint'(gfh_dpi_counter(i));
      if (i == C_NOT_FOR_US) begin
        if (value < expected || value > expected + tb_top.u_mac.rx_core_reset_frames)
          tb_fail($sformatf("after the core reset: NOT_FOR_US %0d, model %0d", value, expected));
      end else if (value != expected) begin
        tb_fail($sformatf("after the core reset: counter %0d is %0d, model %0d", i, value, expected
                ));
      end
    end
    if (tb_top.u_phy.dl_nonzero_packets < 8) tb_fail("too few radio TX packets carried signal");
  endtask

  // MTU CHANGE WHILE PACKETS WAIT FOR THE SHAPER
  // Carrier 0 at 273 PRBs, 1 layer and 16 bits, shaper at 3,200 Mb/s with a 9,100-byte bucket. A
  // full-band section is captured at the 1,500-byte MTU as 10 packets of at most 30 PRBs. The MTU
  // becomes 9,000 bytes while the capture runs and most of the packets still wait for their PRBs or
  // for tokens. The packets were made when the capture started, so they must still leave as the
  // model made them.
  task automatic probe_ul_mtu_queued();
    int slot;
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    slot = 2900;
    first = slot * 14 + 2;
    tb_top.u_env.power_on();
    carriers(273, 1, 16, 0, 1, 9);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 2000);
    tb_top.u_env.cfg_shaper(3200, 9100);
    tb_top.u_env.cfg_mtu(0);
    beams(M_UL);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(slot * 14, LOCK_LEAD);
    ul_group(first, 2, 0);

    // Capture of the first symbol starts 200 cycles after the strobe of the next and takes 6,552
    tb_top.u_env.wait_now(tadd(air_of(first + 1), 3000));
    if (queued_packets() < 3)
      tb_fail($sformatf("only %0d packets wait at the MTU change", queued_packets()));
    tb_info($sformatf("%0d packets of symbol %0d wait at the MTU change", queued_packets(), first));
    tb_top.u_env.cfg_mtu(1);
    tb_top.u_tests_ul.finish(first + 1);
    if (model_packets(30, 16) != 9 || model_packets(187, 16) != 1)
      tb_fail("the model did not split the two symbols at their MTUs");
    expect_frames_counter("end of test");
  endtask

  // TX_FRAMES ACROSS MAC-DOMAIN RESETS
  // Carrier 0 at 100 PRBs and 2 layers, with 10 sections of 10 PRBs per layer over 8 symbols, so
  // each symbol sends 20 frames. In the packets of each symbol a MAC-domain reset comes either
  // while the MAC holds tready low on a frame's tlast beat, or a few MAC cycles after the MAC has
  // taken a tlast. After each reset, TX_FRAMES read while the port is idle must equal the frames
  // whose tlast the MAC took without tuser, and at the end every packet of the model must have left
  // or be counted as a drop or a reset loss.

  // Beats of the frame at the MAC TX port, from its header, once 32 bytes have been taken
  function automatic int tx_frame_beats();
    int num_prb;
    int width;
    int bytes;
    /*verilator no_inline_task*/
    if (tb_top.u_mac.tx_bytes.size() < 32) return -1;
    num_prb = {tb_top.u_mac.tx_bytes[24], tb_top.u_mac.tx_bytes[25]};
    width   = tb_top.u_mac.tx_bytes[26];
    bytes   = 30 + num_prb * gfh_dpi_prb_bytes(width);
    if (bytes < 60) bytes = 60;
    return (bytes + 7) / 8;
  endfunction

  // Returns at a falling MAC edge once the tlast beat waits with tready low
  task automatic hold_last_beat(int cycles);
    longint limit;
    /*verilator no_inline_task*/
    limit = cyc_now() + 40000;
    forever begin
      @(negedge tb_top.mac_clk);
      if (cyc_now() > limit) tb_fail("no frame to hold on its last beat");
      if (tb_top.mac_tx_tvalid === 1'b1 && tb_top.mac_tx_tready === 1'b1 &&
          tx_frame_beats() > 2 && tb_top.u_mac.tx_bytes.size() == 8 * (tx_frame_beats() - 2))
        break;
    end
    // The beat before the last is taken at the next edge, and tready stays low from then on
    tb_top.u_mac.tx_stall_left = cycles;
    @(negedge tb_top.mac_clk);
    if (!(tb_top.mac_tx_tvalid === 1'b1 && tb_top.mac_tx_tlast === 1'b1 &&
          tb_top.mac_tx_tready === 1'b0))
      tb_fail("the last beat is not waiting with tready low");
  endtask

  // Returns at the falling MAC edge delay cycles after the edge at which the MAC takes a tlast
  task automatic after_last_beat(int delay);
    longint limit;
    /*verilator no_inline_task*/
    limit = cyc_now() + 40000;
    forever begin
      @(negedge tb_top.mac_clk);
      if (cyc_now() > limit) tb_fail("no tlast at the MAC TX port");
      if (tb_top.mac_tx_tvalid === 1'b1 && tb_top.mac_tx_tready === 1'b1 &&
          tb_top.mac_tx_tlast === 1'b1 && tb_top.mac_tx_tuser === 1'b0)
        break;
    end
    repeat (delay) @(negedge tb_top.mac_clk);
  endtask

  // TX_FRAMES read with the port idle for 16 MAC cycles, less the frames the MAC took whole
  task automatic tx_frames_excess(output longint excess);
    int idle;
    int count_before;
    longint value;
    /*verilator no_inline_task*/
    forever begin
      idle = 0;
      while (idle < 16) begin
        @(posedge tb_top.mac_clk);
        idle = tb_top.mac_tx_tvalid === 1'b1 ? 0 : idle + 1;
      end
      count_before = tb_top.u_mac.tx_frames;
      tb_top.u_env.counter(C_TX_FRAMES, value);
      if (tb_top.u_mac.tx_frames == count_before) break;
    end
    excess = value - longint'(count_before);
  endtask

  task automatic reset_mac_tx_frames();
    int slot;
    int first;
    int sections[$];
    longint loss_before;
    longint loss;
    longint excess;
    longint excess_before;
    string wrong;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    slot = 3100;
    first = slot * 14 + 2;
    tb_top.u_env.power_on();
    carriers(100, 2, 9, 0, 1, 9);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 2000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    beams(M_UL);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(slot * 14, LOCK_LEAD);
    tb_top.u_tests_ul.wait_ul_open(first);
    for (int l = 0; l < 2; l++)
      for (int i = 0; i < 10; i++)
        tb_top.u_env.send_cplane(M_UL, 0, l, slot, first % 14, 8, take_section(l), 10 * i, 10,
                                 ul_beam[l][i%2]);

    // One reset in the packets of each symbol. Every round is run and the wrong ones are listed at
    // the end, each by the change it made to the difference between the counter and the MAC.
    wrong = "";
    excess_before = 0;
    for (int round = 0; round < 8; round++) begin
      string what;
      tb_top.u_env.wait_now(tadd(air_of(first + round + 1), 1500));
      tb_top.u_env.counter(C_TX_RESET_LOSS, loss_before);
      if (round % 2 == 0) begin
        what = $sformatf("round %0d, reset while the tlast beat waits", round);
        hold_last_beat(4 + round);
        repeat (2) @(negedge tb_top.mac_clk);
      end else begin
        what = $sformatf("round %0d, reset %0d MAC cycles after a tlast", round, round - 1);
        after_last_beat(round - 1);
      end
      tb_top.u_mac.reset_domain(12);
      tb_top.u_env.wait_cycles(64);
      tx_frames_excess(excess);
      tb_top.u_env.counter(C_TX_RESET_LOSS, loss);
      tb_info($sformatf(
              "%s: MAC took %0d frames, TX_FRAMES %0d, TX_RESET_LOSS %0d",
              what,
              tb_top.u_mac.tx_frames,
              tb_top.u_mac.tx_frames + excess,
              loss
              ));
      if (excess != excess_before)
        wrong = {
          wrong, $sformatf(" %s: TX_FRAMES %0d against the MAC;", what, excess - excess_before)
        };
      if (round % 2 == 0 && loss == loss_before)
        wrong = {wrong, $sformatf(" %s: the held frame is not in TX_RESET_LOSS;", what)};
      excess_before = excess;
    end
    if (wrong != "") tb_fail({"TX_FRAMES at MAC-domain resets:", wrong});
    tb_top.u_tests_reset.finish_common(first + 7, 1);
    tx_frames_excess(excess);
    if (excess != 0) tb_fail($sformatf("end of test: TX_FRAMES %0d against the MAC", excess));
  endtask

endmodule
