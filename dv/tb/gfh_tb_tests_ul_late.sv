`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_late;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int MARGIN = 1229;  // 2 us
  localparam int LAYERS = 4;
  localparam int WIDTH = 9;
  // Play-out 15,360 cycles before air time, so that at 273 PRBs no DL packet is open from 8,760
  // cycles before a strobe until 6,560 cycles after it, where the steps are taken and land
  localparam int PLAYOUT_NS = 25000;
  localparam int PLAY_GUARD = 500;  // N at least this long before the next play-out start
  localparam int LOCK_LEAD = 92160;
  localparam int SENT_WAIT = 6000;
  localparam int RISE_WAIT = 8000;  // longest wait for o_irq after the frames

  // Sections of one round, all of slot s + 1. The busy section and the one that overlaps it are
  // in symbol m + 1 over PRBs 0 to 199, so the other sections keep to PRBs 200 and up.
  localparam int BUSY_PRBS = 200;
  localparam int EARLY_FIRST = BUSY_PRBS;
  localparam int EARLY_PRBS = 48;
  localparam int TARGET_FIRST = EARLY_FIRST + EARLY_PRBS;
  localparam int TARGET_PRBS = 273 - TARGET_FIRST;
  localparam int LATER_FIRST = BUSY_PRBS;
  localparam int LATER_PRBS = 273 - BUSY_PRBS;
  localparam int EARLY_ID = 600;
  localparam int BUSY_ID = 610;
  localparam int OVERLAP_ID = 611;
  localparam int TARGET_ID = 612;
  localparam int LATER_ID = 613;

  // N, the first cycle of the stepped time, after the first frame is queued. The target's last
  // MAC beat must come at least ARRIVAL_GUARD cycles before it, so its arrival is taken before
  // the step, and the target then leaves its queue a few cycles after N.
  localparam int N_AFTER = 55;
  localparam int ARRIVAL_GUARD = 5;
  // N with a 14-symbol busy section, whose checks end in K = T' + 17 with its own T' at most
  // T - 2, so that N follows T by 16 cycles or more
  localparam int LONG_N_AFTER = 356;
  localparam int LONG_CHECKS = 17;  // K - T of a 14-symbol section
  localparam int PAST_LAND = 2000;  // a step past the first symbol lands this long after its end
  localparam int EARLY_BY = 300;  // N after T in a round whose target leaves its queue first
  localparam int MIN_AFTER = 2;  // least margin between T and the rule's bounds, for the skew of N
  localparam int TARGET_CHECKS = 4;  // K - T of a one-symbol section
  // Core and MAC clocks come back to the same phase every 640 core cycles, so frames queued on
  // that grid reach the core at the same cycle relative to the queueing.
  localparam int PHASE = 640;
  localparam int PLAN_LEAD = 400;  // cycles from planning a round to its PPS edge

  int beams[NLAYER] = first_layers('{61, 62, 63, 64});
  bit pps_step;
  string failures;

  // COMMON STEPS
  task automatic setup(int x, int prb = 273, int layers = LAYERS, int width = WIDTH,
                       int rate = 20000, int bucket = 18000, bit jumbo_mtu = 0);
    /*verilator no_inline_task*/
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, prb, layers, width);
    tb_top.u_env.cfg_win_dl(125000, 40000, PLAYOUT_NS);
    tb_top.u_env.cfg_win_ul(UL_OPEN_MAX_NS, 0, 30000, 2000);
    tb_top.u_env.cfg_shaper(rate, bucket);
    tb_top.u_env.cfg_mtu(jumbo_mtu);
    for (int l = 0; l < NLAYER; l++) tb_top.u_env.weight_row_random(M_UL, 0, beams[l]);
    tb_top.u_env.commit(M_UL, x);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);
    tb_top.u_phy.ul_active = 0;
    tb_top.u_env.lock_before(x * 14, LOCK_LEAD);
    tb_top.u_tests_race.measure_step_latency();
    tb_top.u_tests_pop_race.measure_time_skew();
    tb_top.u_mac.rx_wire_pacing = 0;
    fork
      tb_top.u_rx_first.run();
    join_none
    tb_top.u_tests_ul_step_overlap.capture_through(x * 14, "first slot");
    if (gfh_dpi_commit_pending(M_UL) != 0) tb_fail("UL commit not applied at the first slot");
    failures = "";
  endtask

  // First cycle of the phase grid far enough ahead for the PPS edge of a step N_AFTER later
  function automatic longint push_cycle(int n_after);
    longint cyc;
    /*verilator no_inline_task*/
    cyc = cyc_now() + PLAN_LEAD + tb_top.u_tests_race.step_latency - n_after;
    if (cyc < cyc_now() + PLAN_LEAD) cyc = cyc_now() + PLAN_LEAD;
    return ((cyc + PHASE - 1) / PHASE) * PHASE;
  endfunction

  // IRQ_STATUS.SECT_REJECT set by the round's rejects, and o_irq with it
  task automatic check_flags(string what);
    logic [31:0] rdata;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_read(A_IRQ_STATUS, rdata);
    if (!rdata[IRQ_SECT_REJECT]) tb_fail({what, ": IRQ_STATUS.SECT_REJECT clear after the rejects"});
    if (tb_top.irq !== 1'b1) tb_fail({what, ": o_irq low with SECT_REJECT set and enabled"});
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    tb_top.u_env.wait_cycles(2);
    if (tb_top.irq !== 1'b0) tb_fail({what, ": o_irq still high after IRQ_STATUS was cleared"});
  endtask

  // Waits until every packet the model made has left or was flushed, and names those that never
  // left
  task automatic wait_sent(longint limit_cyc, string what);
    string unsent;
    int sym;
    int section;
    int start;
    int num;
    int width;
    int dl;
    /*verilator no_inline_task*/
    forever begin
      unsent = "";
      for (int l = 0; l < NSTREAM; l++) begin
        foreach (tb_top.u_mac.tx_skipped_index[l][j]) begin
          void'(gfh_dpi_ul_packet_info(l, tb_top.u_mac.tx_skipped_index[l][j], sym, section, start,
                                       num, width, dl));
          unsent = {unsent, $sformatf(" stream %0d symbol %0d section %0d PRB %0d+%0d (passed over);",
                                      l, sym, section, start, num)};
        end
        for (int i = tb_top.u_mac.tx_next_index[l]; i < gfh_dpi_ul_packets(l); i++)
        if (gfh_dpi_ul_packet_info(l, i, sym, section, start, num, width, dl) == M_PKT_QUEUED)
          unsent = {unsent, $sformatf(" stream %0d symbol %0d section %0d PRB %0d+%0d;", l, sym,
                                      section, start, num)};
      end
      if (unsent == "") break;
      if (cyc_now() > limit_cyc) tb_fail({what, ": model packets never sent:", unsent});
      tb_top.u_env.wait_cycles(100);
    end
  endtask

  // "Now" of a cycle, in the time before the step
  function automatic longint old_now(longint old_ref_cyc, longint old_ref_pos, longint cyc);
    /*verilator no_inline_task*/
    return pmod(old_ref_pos + cyc - old_ref_cyc);
  endfunction

  // The model takes a held one-symbol section that leaves its queue in cycle take_cyc with the UL
  // state of two cycles before the last cycle of its checks, where its last late test is made.
  // That state holds the stepped time from N on.
  task automatic model_take(rx_frame frame, longint arrival, longint take_cyc, longint n_cyc,
                            longint old_ref_cyc, longint old_ref_pos, int start_sym,
                            int section_id, int start_prb, int num_prb, int layer, int expected,
                            string what);
    int result;
    longint check_cyc;
    /*verilator no_inline_task*/
    result = tb_top.u_tests_race.model_frame(frame, arrival, 1);
    if (result != M_RX_HELD) tb_fail({what, ": a section fails the model's receive checks"});
    check_cyc = take_cyc + TARGET_CHECKS - 2;
    if (check_cyc >= n_cyc) gfh_dpi_ul_time(int'(now_at(check_cyc)));
    else gfh_dpi_ul_time(int'(old_now(old_ref_cyc, old_ref_pos, check_cyc)));
    result = gfh_dpi_section_add(M_UL, layer, slot_of_sym(start_sym), start_sym % 14, 1,
                                 section_id, start_prb, num_prb, WIDTH, beams[layer],
                                 int'(arrival));
    gfh_dpi_ul_time(int'(now_tb()));
    if (result != expected)
      tb_fail($sformatf("%s: the model gives section %0d the outcome %0d, expected %0d", what,
                        section_id, result, expected));
  endtask

  // A 14-symbol busy section from symbol 0 in place of the one-symbol busy section of m + 1
  bit long_busy = 1'b0;

  // ONE ROUND
  // Symbol m = (s + 1, k) with k at least 1. Every layer has an early section of m. On the
  // target's layer a later section, the busy section, a section that overlaps it, all three of
  // m + 1, and the target (m) are queued back to back in symbol k + 1 of slot s, and a
  // PPS steps time forward with N n_after cycles after the first frame and "now" in N land cycles
  // past air(m + 1). With land at or below zero the strobe that ends m comes in E = N - land, and
  // with land above zero the step itself ends m. The target leaves its queue 3 cycles before
  // o_irq rises for the overlap (T), and the rule of the specification gives its outcome from T
  // and K. The later and busy sections leave their queue before N and are accepted. A 14-symbol
  // busy section is written before the overlap is checked, and its checks must end by N + 1.
  // Radio RX sends the symbols from the first strobe after N - 1 on until m + 1 is captured.
  task automatic late_round(int s, int k, int layer, int land, int n_after,
                            output int take_rel);
    int m;
    int made;
    int flushed;
    int expected;
    int per_packet;
    bit reject;
    ul_tally_t first;
    ul_tally_t last;
    rx_frame busy;
    rx_frame overlap;
    rx_frame target;
    rx_frame later;
    longint push_cyc;
    longint n_cyc;
    longint e_cyc;
    longint take_cyc;
    longint limit_cyc;
    longint edge_cyc;
    longint sec;
    int unsigned ns;
    longint old_ref_cyc;
    longint old_ref_pos;
    longint late_before;
    longint late_after;
    string what;
    string wrong;
    /*verilator no_inline_task*/
    m = (s + 1) * 14 + k;
    per_packet = spec_k(0, WIDTH);
    what = $sformatf("symbol %0d, N %0d cycles after the first frame, %0s", m, n_after,
                     land > 0 ? $sformatf("stepped %0d cycles past its end", land) :
                     $sformatf("ended %0d cycles after N", -land));

    // Early sections, once m opens
    tb_top.u_tests_capture_step.wait_after(tadd(air_of(m), P - int'(ns2cyc(ul_open_ns)) + MARGIN));
    for (int l = 0; l < LAYERS; l++)
      tb_top.u_env.send_cplane(M_UL, 0, l, s + 1, k, 1, EARLY_ID + l, EARLY_FIRST, EARLY_PRBS,
                               beams[l]);

    // Queued sections once m + 1 opens, clear of DL play-out
    tb_top.u_tests_capture_step.wait_after(tadd(air_of(s * 14 + k + 2), MARGIN));
    tb_top.u_tests_pop_race.wait_quiet();
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_irq_rise.arm(what);
    if (long_busy)
      busy = tb_top.u_env.cplane_frame(M_UL, 0, layer, s + 1, 0, 14, BUSY_ID, 0, BUSY_PRBS,
                                       beams[layer]);
    else
      busy = tb_top.u_env.cplane_frame(M_UL, 0, layer, s + 1, k + 1, 1, BUSY_ID, 0, BUSY_PRBS,
                                       beams[layer]);
    overlap = tb_top.u_env.cplane_frame(M_UL, 0, layer, s + 1, k + 1, 1, OVERLAP_ID, 0, 1,
                                        beams[layer]);
    target = tb_top.u_env.cplane_frame(M_UL, 0, layer, s + 1, k, 1, TARGET_ID, TARGET_FIRST,
                                       TARGET_PRBS, beams[layer], 0, -1, 0);
    later = tb_top.u_env.cplane_frame(M_UL, 0, layer, s + 1, k + 1, 1, LATER_ID, LATER_FIRST,
                                      LATER_PRBS, beams[layer]);
    push_cyc = push_cycle(n_after);
    n_cyc = push_cyc + n_after;
    tb_top.u_tests_ul_step_overlap.plan_step(n_cyc, tadd(air_of(m + 1), P + land), edge_cyc, sec,
                                             ns);
    e_cyc = n_cyc - land;
    if (cyc_of(tadd(air_of(s * 14 + k + 3), P - dl_playout_cyc()), cyc_now()) < n_cyc + PLAY_GUARD)
      tb_fail({what, ": the step is planned too close to the next DL play-out"});
    old_ref_cyc = ref_cyc;
    old_ref_pos = ref_pos;
    tb_top.u_env.counter(C_UL_REJ_LATE, late_before);
    tb_top.u_tests_capture_step.take_tally(first);
    gfh_dpi_ul_step(n_cyc);
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
      begin
        tb_top.u_env.wait_cycles(push_cyc - cyc_now());
        tb_top.u_mac.send(later);
        tb_top.u_mac.send(busy);
        tb_top.u_mac.send(overlap);
        tb_top.u_mac.send(target);
        tb_top.u_irq_rise.wait_rise(push_cyc, RISE_WAIT, what);
        take_cyc = tb_top.u_irq_rise.rise_cyc - 3;
        begin
          int excess[5];
          foreach (excess[i]) tb_top.u_tests_race.excess(C_UL_REJ_SLOT + i, excess[i]);
          tb_info($sformatf("%s: o_irq rose %0d cycles after the first frame, UL rejects over the model %0d %0d %0d %0d %0d",
                            what, tb_top.u_irq_rise.rise_cyc - push_cyc, excess[0], excess[1],
                            excess[2], excess[3], excess[4]));
        end
        if (target.last_cyc + ARRIVAL_GUARD > (n_cyc < take_cyc ? n_cyc : take_cyc))
          tb_fail($sformatf("%s: the target's last MAC beat came %0d cycles before N, and T %0d cycles after N",
                            what, n_cyc - target.last_cyc, take_cyc - n_cyc));

        // A 14-symbol busy section must end its checks by N + 1 to be accepted
        if (long_busy && take_cyc - 2 + LONG_CHECKS > n_cyc + 1 - MIN_AFTER)
          tb_fail($sformatf("%s: the 14-symbol section can end its checks %0d cycles after N",
                            what, take_cyc - 2 + LONG_CHECKS - n_cyc));

        // The rule of the specification, with T seen at the ports. The target is rejected when
        // its checks end (K = T + 4) in B + 2 or later, B being N for a step past m and E
        // otherwise.
        limit_cyc = land > 0 ? n_cyc : e_cyc;
        reject = take_cyc + TARGET_CHECKS >= limit_cyc + 2;
        if (take_cyc + TARGET_CHECKS > limit_cyc + 1 - MIN_AFTER &&
            take_cyc + TARGET_CHECKS < limit_cyc + 2 + MIN_AFTER)
          tb_fail($sformatf("%s: the target left its queue %0d cycles after %0s, too close to the bound",
                            what, take_cyc - limit_cyc, land > 0 ? "N" : "E"));
        model_take(target, old_now(old_ref_cyc, old_ref_pos, target.last_cyc), take_cyc, n_cyc,
                   old_ref_cyc, old_ref_pos, m, TARGET_ID, TARGET_FIRST, TARGET_PRBS, layer,
                   reject ? M_SECT_REJ_LATE : M_SECT_ACCEPT, what);
      end
      begin
        tb_top.u_env.wait_cycles(n_cyc - 1 - cyc_now());
        tb_top.u_tests_ul_step_overlap.capture_through(m + 1, what);
      end
    join
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});
    take_rel = int'(take_cyc - push_cyc);
    wait_sent(cyc_now() + 4 * SENT_WAIT, what);
    tb_top.u_env.wait_cycles(SENT_WAIT);
    tb_top.u_tests_capture_step.take_tally(last);
    tb_top.u_env.check_model_counters(what);
    check_flags(what);

    // The target's late reject, and every packet of m and m + 1 sent
    wrong = tb_top.u_tests_capture_step.tally_wrong(first, last);
    tb_top.u_env.counter(C_UL_REJ_LATE, late_after);
    if (late_after - late_before != longint'(reject))
      wrong = {wrong, $sformatf(" UL_REJ_LATE +%0d;", late_after - late_before)};
    for (int d = 0; d <= 1; d++) begin
      if (d == 0 && land > 0) expected = 0;
      else if (d == 0)
        expected = LAYERS + (reject ? 0 : (TARGET_PRBS + per_packet - 1) / per_packet) +
            (long_busy ? (BUSY_PRBS + per_packet - 1) / per_packet : 0);
      else
        expected = (BUSY_PRBS + per_packet - 1) / per_packet +
            (LATER_PRBS + per_packet - 1) / per_packet;
      tb_top.u_tests_capture_step.model_packets(m + d, made, flushed);
      if (made != expected || flushed != 0 ||
          tb_top.u_tests_ul_step_overlap.unsent_of(m + d) != 0)
        wrong = {wrong, $sformatf(" symbol %0d: model %0d packets, expected %0d, %0d flushed, %0d not sent;",
                                  m + d, made, expected, flushed,
                                  tb_top.u_tests_ul_step_overlap.unsent_of(m + d))};
    end
    for (int l = 0; l < NSTREAM; l++)
      if (tb_top.u_mac.tx_skipped[l] != 0)
        wrong = {wrong, $sformatf(" stream %0d skipped %0d packets;", l, tb_top.u_mac.tx_skipped[l])};
    tb_info($sformatf("%s: target %0s, T %0d cycles after the first frame and %0d after N%0s",
                      what, reject ? "rejected" : "accepted", take_rel, take_cyc - n_cyc,
                      wrong == "" ? "" : {", wrong:", wrong}));
    if (wrong != "") failures = {failures, "\n  ", what, ":", wrong};
  endtask

  task automatic finish(string what);
    /*verilator no_inline_task*/
    if (tb_top.u_mac.tx_late_frames != 0) tb_fail("uplink frames left after their window");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    if (failures != "") tb_fail({what, ":", failures});
  endtask

  // The strobe after the step ends the target's first symbol 2 and 4 cycles after N, and the
  // target leaves its queue after that strobe
  task automatic ul_late_after_strobe();
    int x;
    int take_rel;
    /*verilator no_inline_task*/
    watchdog_cycles = 2_600_000;
    x = 2000;
    setup(x);
    late_round(x + 1, 1, 0, -2, N_AFTER, take_rel);
    late_round(x + 4, 3, 1, -4, N_AFTER, take_rel);
    finish("UL sections leaving their queue after their first symbol");
  endtask

  // The step itself moves "now" past the end of the target's first symbol, with the target
  // leaving its queue after N + 1, and then well before N
  task automatic ul_late_step_past();
    int x;
    int take_rel;
    /*verilator no_inline_task*/
    watchdog_cycles = 2_600_000;
    x = 2100;
    setup(x);
    late_round(x + 1, 1, 2, PAST_LAND, N_AFTER, take_rel);
    late_round(x + 4, 5, 3, PAST_LAND, take_rel + EARLY_BY, take_rel);
    finish("UL sections whose first symbol a step passed");
  endtask

  // The step puts "now" in N at the end of the target's first symbol, so its strobe comes in N
  // and radio RX starts that symbol's capture in the stepped time. The target leaves its queue
  // after N in the first round and well before it in the second.
  task automatic ul_section_after_capture();
    int x;
    int take_rel;
    /*verilator no_inline_task*/
    watchdog_cycles = 2_600_000;
    x = 1600;
    setup(x);
    late_round(x + 1, 1, 0, 0, N_AFTER, take_rel);
    late_round(x + 4, 6, 3, 0, take_rel + EARLY_BY, take_rel);
    finish("sections entering the table after their capture");
  endtask

  // A 14-symbol busy section accepted just before a step that passes its first symbol, which must
  // still make its packets of the symbols captured after the step. The target leaves its queue
  // before N and is accepted in both rounds.
  task automatic ul_late_long_section();
    int x;
    int take_rel;
    /*verilator no_inline_task*/
    watchdog_cycles = 2_600_000;
    x = 2200;
    long_busy = 1'b1;
    setup(x);
    late_round(x + 1, 1, 2, PAST_LAND, LONG_N_AFTER, take_rel);
    late_round(x + 4, 3, 1, -2, LONG_N_AFTER, take_rel);
    finish("a 14-symbol section accepted before a forward step");
  endtask

endmodule
