`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_load;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LEAD = 92160;  // 150 us
  localparam int MARGIN = 1229;  // 2 us
  localparam int JITTER = 614;  // 1 us
  localparam int CHUNK = 53;  // PRBs of a U-plane frame at 9 bits and MTU 1,500
  localparam int COMPLETION_MAX = 18432;  // 30 us
  localparam int PRB_FULL = 273;
  localparam int WIDTH = 9;
  localparam int TARGET_SLOTS = 40;  // slots of the sustained-load target
  localparam real COMPLETION_MAX_US = 30.0;

  int dl_beam[NCARRIER][NLAYER];
  int ul_beam[NCARRIER][NLAYER];

  // Results
  int slots;
  longint worst_completion;
  int worst_completion_sym;
  longint least_slack;
  int ul_symbols_checked;
  int bursts;

  // Wall clock in microseconds, read through the simulator's C++ runtime
  function automatic longint wall_us();
    /*verilator no_inline_task*/
    return $c64(
        "std::chrono::duration_cast<std::chrono::microseconds>(",
        "std::chrono::steady_clock::now().time_since_epoch()).count()"
    );
  endfunction

  // Processor time of the simulator in microseconds, which a loaded machine hardly changes
  function automatic longint cpu_us();
    /*verilator no_inline_task*/
    return $c64("(int64_t)std::clock() * 1000000 / CLOCKS_PER_SEC");
  endfunction

  // TRAFFIC
  // One full-band 14-symbol section per stream and direction
  task automatic send_slot_sections(int slot);
    /*verilator no_inline_task*/
    for (int c = 0; c < NCARRIER; c++)
      for (int l = 0; l < NLAYER; l++)
        tb_top.u_env.send_cplane(M_DL, c, l, slot, 0, 14, 5 + l, 0, PRB_FULL, dl_beam[c][l]);
    for (int c = 0; c < NCARRIER; c++)
      for (int l = 0; l < NLAYER; l++)
        tb_top.u_env.send_cplane(M_UL, c, l, slot, 0, 14, 16 * (c * NLAYER + l), 0, PRB_FULL,
                                 ul_beam[c][l]);
  endtask

  // U-plane frames of both carriers and both symbols of a pair, shuffled
  task automatic send_pair(int first_sym);
    int order[$];
    /*verilator no_inline_task*/
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < NCARRIER; c++)
        for (int l = 0; l < NLAYER; l++)
          for (int p = 0; p < PRB_FULL; p += CHUNK)
            order.push_back((s << 24) | (c << 20) | (l << 16) | p);
    order.shuffle();
    foreach (order[i]) begin
      int p;
      p = order[i] & 16'hFFFF;
      tb_top.u_env.send_uplane((order[i] >> 20) & 1, (order[i] >> 16) & 3, sym_wrap(
                               first_sym + (order[i] >> 24)), p,
                               PRB_FULL - p < CHUNK ? PRB_FULL - p : CHUNK);
    end
  endtask

  // Each burst carries a symbol pair and starts 2 to 3 us after the second symbol's window opens.
  // At about 40 us it ends 4 to 5 us before the first symbol's window closes. The C-plane of a
  // slot leads the burst of its first pair, which is still in the slot before.
  task automatic dl_traffic(int first_sym);
    /*verilator no_inline_task*/
    for (int i = 0; i < slots * 7; i++) begin
      int sym;
      longint start;
      longint slack;
      sym = sym_wrap(first_sym + 2 * i);
      start =
          tadd(air_of(sym_wrap(sym + 1)), P - dl_open_cyc() + MARGIN + $urandom_range(JITTER, 0));
      tb_top.u_env.wait_now(start);
      if (!tb_top.u_mac.rx_idle())
        tb_fail($sformatf("MAC RX still busy when the burst of symbol %0d was due", sym));
      if (sym % 14 == 0) send_slot_sections(slot_of_sym(sym));
      send_pair(sym);
      tb_top.u_mac.wait_rx_idle();
      bursts++;

      // Window edge of the first symbol
      slack = tdiff(tadd(air_of(sym), P - dl_close_cyc()), now_tb());
      if (slack < least_slack) least_slack = slack;
      if (slack < MARGIN)
        tb_fail($sformatf(
                "burst of symbol %0d ended %0d cycles before its window closed", sym, slack));
    end
  endtask

  // TARGET LINES
  // One line per target of the requirements, which CI prints from the log
  function automatic void target_line(string name, string figure, string bound, string verdict);
    /*verilator no_inline_task*/
    $display("target %s: %s, against %s: %s", name, figure, bound, verdict);
  endfunction

  function automatic void completion_line(string verdict);
    /*verilator no_inline_task*/
    target_line("UL completion", $sformatf(
                "worst %0.2f us (%0d cycles, symbol %0d) over %0d symbols",
                real'(worst_completion) / 614.4,
                worst_completion,
                worst_completion_sym,
                ul_symbols_checked
                ), $sformatf("at most %0.0f us", COMPLETION_MAX_US), verdict);
  endfunction

  // Time from each symbol's last RE on radio RX to the end of its last frame on MAC TX, taken once
  // the symbol's transmit window has closed
  task automatic ul_completion(int first_sym);
    /*verilator no_inline_task*/
    for (int i = 0; i < slots * 14; i++) begin
      int sym;
      longint completion;
      sym = sym_wrap(first_sym + i);
      tb_top.u_env.wait_now(tadd(air_of(sym_wrap(sym + 1)), ns2cyc(ul_txwin_ns) + 2000));
      if (!tb_top.u_phy.ul_last_beat_cyc.exists(sym) || !tb_top.u_mac.tx_sym_last_cyc.exists(sym))
        tb_fail($sformatf("uplink symbol %0d has no capture or no frame", sym));
      completion = tb_top.u_mac.tx_sym_last_cyc[sym] - tb_top.u_phy.ul_last_beat_cyc[sym];
      tb_top.u_mac.tx_sym_last_cyc.delete(sym);
      tb_top.u_phy.ul_last_beat_cyc.delete(sym);
      if (completion > worst_completion) begin
        worst_completion = completion;
        worst_completion_sym = sym;
      end
      if (completion > COMPLETION_MAX) begin
        completion_line("missed");
        tb_fail(
            $sformatf(
            "uplink symbol %0d completed %0d cycles after its last RE, over 30 us", sym, completion
            ));
      end
      ul_symbols_checked++;
    end
  endtask

  // CHECKS AT THE END
  task automatic check_uplink();
    /*verilator no_inline_task*/
    for (int s = 0; s < NSTREAM; s++) begin
      longint value;
      if (gfh_dpi_ul_packets(s) != slots * 14 * 6)
        tb_fail($sformatf(
                "stream %0d: model made %0d packets, expected %0d",
                s,
                gfh_dpi_ul_packets(
                    s
                ),
                slots * 14 * 6
                ));
      if (tb_top.u_mac.tx_sent[s] != gfh_dpi_ul_packets(s) || tb_top.u_mac.tx_skipped[s] != 0)
        tb_fail($sformatf(
                "stream %0d: %0d frames left and %0d were skipped of the model's %0d",
                s,
                tb_top.u_mac.tx_sent[s],
                tb_top.u_mac.tx_skipped[s],
                gfh_dpi_ul_packets(
                    s
                )
                ));
      tb_top.u_env.expect_counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, 0, "grant drop");
      tb_top.u_env.expect_counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, 0, "release drop");
    end
    if (tb_top.u_mac.tx_error_frames != 0)
      tb_fail($sformatf("%0d MAC TX frames ended with tuser", tb_top.u_mac.tx_error_frames));
  endtask

  // FULL LOAD IN BOTH DIRECTIONS
  task automatic full_load();
    int first;
    int slot;
    longint wall_start;
    longint cpu_start;
    longint ing_drops;
    longint underruns;
    real wall_s;
    real cpu_s;
    real rate;
    real bound;
    string verdict;
    /*verilator no_inline_task*/
    wall_start = wall_us();
    cpu_start  = cpu_us();
    if (!$value$plusargs("slots=%d", slots)) slots = 40;
    if (slots < 1) tb_fail("+slots must be at least 1");
    first = 2600 * 14;
    slot = slot_of_sym(first);
    watchdog_cycles = longint'(slots + 2) * SLOT_CYC + 400_000;
    worst_completion = 0;
    least_slack = P;

    // Both carriers at full allocation, reset windows, 20 Gb/s shaper, MTU 1,500
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, PRB_FULL, NLAYER, WIDTH);
    tb_top.u_env.cfg_carrier(1, PRB_FULL, NLAYER, WIDTH);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 0, 55000, 2000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < NLAYER; l++) begin
        dl_beam[c][l] = 17 + 100 * l + 4 * c;
        ul_beam[c][l] = 300 + 10 * c + l;
        tb_top.u_env.weight_row_random(M_DL, c, dl_beam[c][l]);
        tb_top.u_env.weight_row_random(M_UL, c, ul_beam[c][l]);
      end
    end
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);

    fork
      begin
        dl_traffic(first);
        tb_top.u_env.wait_played(sym_wrap(first + slots * 14 - 1));
      end
      ul_completion(first);
    join

    // Targets, printed before the checks below so that a miss still shows its figure
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.counter(C_ING_DROP, ing_drops);
    tb_top.u_env.counter(C_UNDERRUN, underruns);
    bound = real'(rate_mbps) * 1.0e6 / 8.0 * 2.0e-6 + real'(bucket_bytes);
    if (ing_drops != 0 || underruns != 0) verdict = "missed";
    else if (slots < TARGET_SLOTS)
      verdict = $sformatf("not shown, %0d of %0d slots", slots, TARGET_SLOTS);
    else verdict = "met";
    target_line("DL sustained load", $sformatf(
                "%0d ingress drops and %0d underruns over %0d slots", ing_drops, underruns, slots),
                $sformatf("zero of each over %0d slots", TARGET_SLOTS), verdict);
    completion_line(ul_symbols_checked == slots * 14 ? "met" : "missed");
    target_line("UL burst bound", $sformatf(
                "peak %0d bytes in a 2 us window", tb_top.u_mac.window_peak), $sformatf(
                "at most %0.0f bytes (rate x 2 us + bucket)", bound),
                real'(tb_top.u_mac.window_peak) <= bound ? "met" : "missed");

    // Counters once the last transmit window has closed
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_dl_clean(0);
    tb_top.u_env.check_dl_clean(1);
    tb_top.u_env.check_time_steps();
    tb_top.u_tests_small.check_section_counters();
    check_uplink();
    if (tb_top.u_phy.dl_nonzero_packets < slots * 14 * NCARRIER)
      tb_fail($sformatf(
              "%0d radio TX packets carried signal, expected %0d",
              tb_top.u_phy.dl_nonzero_packets,
              slots * 14 * NCARRIER
              ));
    if (ul_symbols_checked != slots * 14)
      tb_fail($sformatf("%0d uplink symbols timed of %0d", ul_symbols_checked, slots * 14));

    // Figures
    wall_s = real'(wall_us() - wall_start) / 1.0e6;
    rate   = real'(cyc_now()) / wall_s;
    cpu_s  = real'(cpu_us() - cpu_start) / 1.0e6;
    tb_info($sformatf(
            "full_load: %0d slots, %0d bursts, %0d radio TX packets checked, %0d MAC TX frames, least burst slack %0d cycles, worst UL completion at symbol %0d",
            slots,
            bursts,
            tb_top.u_phy.dl_packets,
            tb_top.u_mac.tx_frames,
            least_slack,
            worst_completion_sym
            ));
    tb_info($sformatf(
            "full_load: ingress drops %0d, underruns %0d, worst UL completion %0d cycles (%0.2f us), burst peak %0d bytes of bound %0.0f, rate %0.0f cycles/s, wall %0.1f s, cpu %0.1f s (%0.0f cycles/s)",
            ing_drops,
            underruns,
            worst_completion,
            real'(worst_completion) / 614.4,
            tb_top.u_mac.window_peak,
            bound,
            rate,
            wall_s,
            cpu_s,
            real'(cyc_now()) / cpu_s
            ));
  endtask

endmodule
