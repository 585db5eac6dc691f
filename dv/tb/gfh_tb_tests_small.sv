`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_small;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LEAD = 92160;  // 150 us
  localparam int MARGIN = 1229;  // 2 us
  localparam int JITTER = 614;  // 1 us
  localparam int PRB_FULL = 273;
  localparam int WIDTH = 9;
  localparam int NSECT = 64;  // sections per stream
  localparam int NWIDE = 17;  // sections of 5 PRBs, the other 47 have 4
  localparam int NBEAMS = 8;  // beams per carrier used by the sections
  localparam int BEAM_BASE = 200;
  localparam int NSYM_RUN = 14;  // every symbol of the slot carries traffic
  localparam int COMPLETION_MAX = 18432;  // 30 us
  localparam int FRAME_OVERHEAD = 54;  // H without a tag

  // Section layout per stream
  int sect_start[NSTREAM][NSECT];
  int sect_prbs[NSTREAM][NSECT];
  int sect_beam[NSTREAM][NSECT];

  // COMMON STEPS
  // 17 sections of 5 PRBs and 47 of 4 in random order across the band, for every stream
  function automatic void make_layout();
    int sizes[$];
    int start;
    /*verilator no_inline_task*/
    for (int s = 0; s < NSTREAM; s++) begin
      sizes = {};
      for (int i = 0; i < NSECT; i++) sizes.push_back(i < NWIDE ? 5 : 4);
      sizes.shuffle();
      start = 0;
      for (int i = 0; i < NSECT; i++) begin
        sect_start[s][i] = start;
        sect_prbs[s][i] = sizes[i];
        sect_beam[s][i] = BEAM_BASE + (i + s) % NBEAMS;
        start += sizes[i];
      end
      if (start != PRB_FULL) tb_fail($sformatf("stream %0d sections cover %0d PRBs", s, start));
    end
  endfunction

  // Both carriers at full allocation with the bring-up windows and shaper, weights of one
  // direction committed for the slot, locked LEAD cycles before the first symbol
  task automatic setup(int dir, int first_sym);
    /*verilator no_inline_task*/
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, PRB_FULL, NLAYER, WIDTH);
    tb_top.u_env.cfg_carrier(1, PRB_FULL, NLAYER, WIDTH);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int c = 0; c < NCARRIER; c++)
      for (int b = 0; b < NBEAMS; b++) tb_top.u_env.weight_row_random(dir, c, BEAM_BASE + b);
    tb_top.u_env.commit(dir, slot_of_sym(first_sym));
    if (dir == M_UL) tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first_sym, LEAD);
  endtask

  // Every section of every stream as 14-symbol C-plane messages, in random order. With top_first
  // each stream's section at the top of the band arrives first, so that stream's packets, which
  // leave in section arrival order, wait for the carrier's last PRB.
  task automatic send_sections(int dir, int slot, bit top_first = 0);
    int order[$];
    int top[$];
    /*verilator no_inline_task*/
    for (int s = 0; s < NSTREAM; s++) begin
      for (int i = 0; i < NSECT; i++) begin
        if (top_first && sect_start[s][i] + sect_prbs[s][i] == PRB_FULL)
          top.push_back(s * NSECT + i);
        else order.push_back(s * NSECT + i);
      end
    end
    order.shuffle();
    order = {top, order};
    foreach (order[k]) begin
      int s;
      int i;
      s = order[k] / NSECT;
      i = order[k] % NSECT;
      tb_top.u_env.send_cplane(dir, s / NLAYER, s % NLAYER, slot, 0, 14, i, sect_start[s][i],
                               sect_prbs[s][i], sect_beam[s][i]);
    end
  endtask

  // One DL U-plane frame per section of every stream for a symbol, in random order
  task automatic send_symbol(int sym_idx);
    int order[$];
    /*verilator no_inline_task*/
    for (int s = 0; s < NSTREAM; s++)
      for (int i = 0; i < NSECT; i++) order.push_back(s * NSECT + i);
    order.shuffle();
    foreach (order[k]) begin
      int s;
      int i;
      s = order[k] / NSECT;
      i = order[k] % NSECT;
      tb_top.u_env.send_uplane(s / NLAYER, s % NLAYER, sym_idx, sect_start[s][i], sect_prbs[s][i]);
    end
  endtask

  // Bytes of one frame of n PRBs at the MAC port, and on the wire with the per-frame overhead
  function automatic int frame_bytes(int prbs);
    int len;
    /*verilator no_inline_task*/
    len = 14 + (vlan_en ? 4 : 0) + 16 + prbs * gfh_dpi_prb_bytes(WIDTH);
    return len < 60 ? 60 : len;
  endfunction

  function automatic int wire_bytes(int prbs);
    /*verilator no_inline_task*/
    return FRAME_OVERHEAD + (vlan_en ? 4 : 0) + prbs * gfh_dpi_prb_bytes(WIDTH);
  endfunction

  // Section rejects and C-plane drops, which stay zero here and in the full-load run
  task automatic check_section_counters();
    int zero[$] = '{
        C_CPLANE_DROP,
        C_UL_CPLANE_DROP,
        C_DL_REJ_SLOT,
        C_DL_REJ_LATE,
        C_DL_REJ_OVERLAP,
        C_DL_REJ_FULL,
        C_DL_REJ_RANGE,
        C_UL_REJ_SLOT,
        C_UL_REJ_LATE,
        C_UL_REJ_OVERLAP,
        C_UL_REJ_FULL,
        C_UL_REJ_RANGE
    };
    /*verilator no_inline_task*/
    foreach (zero[i]) tb_top.u_env.expect_counter(zero[i], 0, "section check");
  endtask

  // Time from each symbol's last RE on radio RX to the end of its last frame on MAC TX, printed
  // just before the symbol's transmit window closes
  longint worst_completion;
  int worst_completion_sym;
  int completions;

  task automatic time_completion(int first_sym);
    /*verilator no_inline_task*/
    worst_completion = 0;
    completions = 0;
    for (int k = 0; k < NSYM_RUN; k++) begin
      int sym;
      longint completion;
      sym = first_sym + k;
      tb_top.u_env.wait_now(tadd(air_of(sym + 1), ns2cyc(ul_txwin_ns) + 1000));
      if (!tb_top.u_phy.ul_last_beat_cyc.exists(sym) || !tb_top.u_mac.tx_sym_last_cyc.exists(sym))
      begin
        tb_info($sformatf("symbol %0d has no capture or no frame", sym));
        continue;
      end
      completion = tb_top.u_mac.tx_sym_last_cyc[sym] - tb_top.u_phy.ul_last_beat_cyc[sym];
      tb_info($sformatf(
              "symbol %0d: last RE to last frame %0d cycles (%0.2f us)",
              sym,
              completion,
              real'(completion) / 614.4
              ));
      if (completion > worst_completion) begin
        worst_completion = completion;
        worst_completion_sym = sym;
      end
      completions++;
    end
  endtask

  // Idle MAC cycles between a frame's tlast and the next frame's first beat, where the gap is
  // short enough that the next frame was already waiting
  localparam int BACK_TO_BACK_GAP = 64;
  longint tx_beats;
  longint tx_gap_cycles;
  int tx_gap_frames;
  int tx_gap_max;

  task automatic watch_mac_gaps();
    int gap;
    bit in_frame;
    /*verilator no_inline_task*/
    gap = -1;
    in_frame = 0;
    forever begin
      @(posedge tb_top.mac_clk);
      if (tb_top.mac_tx_tvalid === 1'b1 && tb_top.mac_tx_tready === 1'b1) begin
        tx_beats++;
        if (!in_frame && gap >= 0 && gap < BACK_TO_BACK_GAP) begin
          tx_gap_cycles += gap;
          tx_gap_frames++;
          if (gap > tx_gap_max) tx_gap_max = gap;
        end
        in_frame = !tb_top.mac_tx_tlast;
        gap = in_frame ? -1 : 0;
      end else if (!in_frame && gap >= 0) begin
        gap++;
      end
    end
  endtask

  // DOWNLINK, 64 SECTIONS PER STREAM
  // The C-plane of the slot leads the first symbol's burst. Each symbol's 512 U-plane frames go
  // back to back at line rate, shuffled over carriers, layers and sections, from 2 to 3 us after
  // its window opens; a burst that starts late waits only for the one in front.
  task automatic dl_small_frames();
    int slot;
    int first;
    int last;
    longint least_slack;
    longint ing_drops;
    longint underruns;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    slot = 3100;
    first = slot * 14;
    last = first + NSYM_RUN - 1;
    least_slack = P;
    make_layout();
    setup(M_DL, first);

    for (int k = 0; k < NSYM_RUN; k++) begin
      int sym;
      longint start;
      longint slack;
      sym = first + k;
      start = tadd(air_of(sym), P - dl_open_cyc() + MARGIN + $urandom_range(JITTER, 0));
      if (tdiff(now_tb(), start) < 0) tb_top.u_env.wait_now(start);
      if (k == 0) send_sections(M_DL, slot);
      send_symbol(sym);
      tb_top.u_mac.wait_rx_idle();
      slack = tdiff(tadd(air_of(sym), P - dl_close_cyc()), now_tb());
      if (slack < least_slack) least_slack = slack;
      if (slack < MARGIN)
        tb_fail($sformatf("burst of symbol %0d ended %0d cycles before its window closed", sym,
                          slack));
    end

    tb_top.u_tests_dl.finish(last);
    tb_top.u_env.check_dl_clean(1);
    check_section_counters();
    if (tb_top.u_phy.dl_nonzero_packets < NSYM_RUN * NCARRIER)
      tb_fail($sformatf(
              "%0d radio TX packets carried signal, expected %0d",
              tb_top.u_phy.dl_nonzero_packets,
              NSYM_RUN * NCARRIER
              ));
    tb_top.u_env.counter(C_ING_DROP, ing_drops);
    tb_top.u_env.counter(C_UNDERRUN, underruns);
    tb_info($sformatf(
            "dl_small_frames: %0d C-plane and %0d U-plane frames, %0d radio TX packets checked, least burst slack %0d cycles, ingress drops %0d, underruns %0d",
            NSTREAM * NSECT,
            NSTREAM * NSECT * NSYM_RUN,
            tb_top.u_phy.dl_packets,
            least_slack,
            ing_drops,
            underruns
            ));
  endtask

  // UPLINK, 64 SECTIONS PER STREAM
  // Every section is one packet per symbol, 512 packets per symbol period. The top section of each
  // stream arrives first, the worst order for completion, which is timed from each symbol's last RE
  // on radio RX to the end of its last frame on MAC TX.
  task automatic ul_small_frames();
    int slot;
    int first;
    int last;
    longint load_wire;
    longint load_port;
    real wire_cycles;
    real port_cycles;
    real bound;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    slot = 3200;
    first = slot * 14;
    last = first + NSYM_RUN - 1;
    make_layout();
    setup(M_UL, first);

    // Load of one symbol against the shaper
    load_wire = 0;
    load_port = 0;
    for (int s = 0; s < NSTREAM; s++) begin
      for (int i = 0; i < NSECT; i++) begin
        load_wire += wire_bytes(sect_prbs[s][i]);
        load_port += (frame_bytes(sect_prbs[s][i]) + 7) / 8 * 8;
      end
    end
    wire_cycles = real'(load_wire) * 8.0 / real'(rate_mbps) * 614.4;
    port_cycles = real'(load_port) * 8.0 / real'(rate_mbps) * 614.4;
    tb_info($sformatf(
            "ul_small_frames: %0d wire bytes per symbol (H = %0d) take %0.0f cycles (%0.2f us) at %0d Mb/s, %0.1f%% of the %0d-cycle symbol; the shaper charges %0d bytes in whole beats, %0.0f cycles (%0.1f%%)",
            load_wire,
            FRAME_OVERHEAD,
            wire_cycles,
            wire_cycles / 614.4,
            rate_mbps,
            100.0 * wire_cycles / real'(SYM_CYC),
            SYM_CYC,
            load_port,
            port_cycles,
            100.0 * port_cycles / real'(SYM_CYC)
            ));
    if (wire_cycles > real'(SYM_CYC))
      tb_fail("the uplink load of one symbol does not fit the shaper rate in a symbol period");

    tb_top.u_tests_ul.wait_ul_open(first);
    send_sections(M_UL, slot, 1);
    fork
      time_completion(first);
      watch_mac_gaps();
    join_none
    tb_top.u_tests_ul.finish(last);
    check_section_counters();
    if (tb_top.u_tests_ul.expected_packets() != NSTREAM * NSECT * NSYM_RUN ||
        tb_top.u_mac.tx_frames != NSTREAM * NSECT * NSYM_RUN)
      tb_fail($sformatf(
              "model made %0d packets and %0d frames left, expected %0d",
              tb_top.u_tests_ul.expected_packets(),
              tb_top.u_mac.tx_frames,
              NSTREAM * NSECT * NSYM_RUN
              ));
    if (tb_top.u_mac.tx_error_frames != 0)
      tb_fail($sformatf("%0d MAC TX frames ended with tuser", tb_top.u_mac.tx_error_frames));
    if (completions != NSYM_RUN)
      tb_fail($sformatf("%0d of %0d symbols were timed", completions, NSYM_RUN));
    bound = real'(rate_mbps) * 1.0e6 / 8.0 * 2.0e-6 + real'(bucket_bytes);
    tb_info($sformatf(
            "ul_small_frames: %0d frames, worst completion %0d cycles (%0.2f us) of 30 us, burst peak %0d bytes in 2 us of bound %0.0f",
            tb_top.u_mac.tx_frames,
            worst_completion,
            real'(worst_completion) / 614.4,
            tb_top.u_mac.window_peak,
            bound
            ));
    tb_info($sformatf(
            "ul_small_frames: %0d MAC TX beats, %0d frames followed the one in front within %0d MAC cycles, after %0.2f idle cycles on average and %0d at most",
            tx_beats,
            tx_gap_frames,
            BACK_TO_BACK_GAP,
            real'(tx_gap_cycles) / real'(tx_gap_frames > 0 ? tx_gap_frames : 1),
            tx_gap_max
            ));
    if (worst_completion > COMPLETION_MAX)
      tb_fail($sformatf(
              "symbol %0d completed %0d cycles after its last RE, over 30 us",
              worst_completion_sym,
              worst_completion
              ));
    if (real'(tb_top.u_mac.window_peak) > bound)
      tb_fail($sformatf("%0d bytes in 2 us, over the bound", tb_top.u_mac.window_peak));
  endtask

endmodule
