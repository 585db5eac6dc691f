`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_step_overlap;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int MARGIN = 1229;  // 2 us
  localparam int PRBS = 24;
  localparam int LAYERS = 4;
  // UL window at the largest open, so that symbol k of slot s + 1 opens 320 cycles after the strobe
  // that ends symbol k of s, and play-out 15,360 cycles before air time, so that no DL packet is
  // open from a strobe until 6,560 cycles after it
  localparam int PLAYOUT_NS = 25000;
  localparam int LOCK_LEAD = 14960;
  localparam int EDGE_LEAD = 200;  // planning ahead of the PPS edge
  localparam int SENT_WAIT = 6000;
  localparam int SECT_ID = 500;

  // CAPTURE HALF STARTED AGAIN
  // First beat of the held symbol after its strobe. Its 576 beats end 4,576 cycles after the
  // strobe, past the 4,000 cycles the next slot's sections need to enter the table once they have
  // arrived, from 320 cycles after the strobe on.
  localparam int HELD_FIRST = 4000;
  localparam int SETTLE = 4000;  // a section is in the table this long after its arrival
  localparam int ARRIVAL_MAX = 12;  // arrival after the last MAC beat, read here as at most this

  // TWO STEPS
  localparam int HOLD_PRBS = 64;  // 64 one-PRB sections per layer in the symbol before the steps
  localparam int HOLD_EDGE_AFTER = 40;  // N1 after its first beat, while the lists are read
  localparam int LAND1 = 760;  // the first step lands this long after air of symbol 1 of slot y
  localparam int LAND2 = 500;  // the second after air of symbol 4 of y
  localparam int COUNT_AFTER = 1500;

  int beams[NLAYER] = first_layers('{41, 42, 43, 44});
  int gaps[$] = '{0, 5, 10, 20, 40};
  int spacings[$] = '{1370, 1395};
  bit pps_step;
  string failures;

  // COMMON STEPS
  task automatic setup(int x, int prb);
    /*verilator no_inline_task*/
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, prb, LAYERS, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, PLAYOUT_NS);
    tb_top.u_env.cfg_win_ul(UL_OPEN_MAX_NS, 0, 30000, 2000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int l = 0; l < LAYERS; l++) tb_top.u_env.weight_row_random(M_UL, 0, beams[l]);
    tb_top.u_env.commit(M_UL, x);
    tb_top.u_phy.ul_active = 0;
    tb_top.u_env.lock_before(x * 14, LOCK_LEAD);
    tb_top.u_tests_race.measure_step_latency();
    tb_top.u_tests_pop_race.measure_time_skew();
    tb_top.u_mac.rx_wire_pacing = 0;
    fork
      tb_top.u_rx_first.run();
    join_none
    capture_through(x * 14, "first slot");
    failures = "";
  endtask

  // PPS edge and ToD that put "now" at a position in cycle N
  task automatic plan_step(input longint n_cyc, input longint pos_at_n, output longint edge_cyc,
                           output longint sec, output int unsigned ns);
    /*verilator no_inline_task*/
    edge_cyc = n_cyc - tb_top.u_tests_race.step_latency + tb_top.u_tests_pop_race.time_skew;
    if (edge_cyc < cyc_now() + EDGE_LEAD) tb_fail("the PPS edge is planned too soon");
    pos_tod(tadd(pos_at_n, P - tb_top.u_tests_race.step_latency), 0, sec, ns);
  endtask

  // Radio RX sends symbols from the next strobe on until a symbol has been captured
  task automatic capture_through(int last_sym, string what);
    /*verilator no_inline_task*/
    tb_top.u_phy.ul_active = 1;
    while (tb_top.u_phy.ul_last_captured != last_sym) begin
      if (tdiff(now_tb(), air_of(last_sym + 2)) > 0)
        tb_fail($sformatf("%s: symbol %0d not captured", what, last_sym));
      tb_top.u_env.wait_cycles(100);
    end
    tb_top.u_phy.ul_active = 0;
  endtask

  // Model packets of a symbol that have not left
  function automatic int unsent_of(int sym_idx);
    int total;
    int sym;
    int section;
    int start;
    int num;
    int width;
    int dl;
    /*verilator no_inline_task*/
    total = 0;
    for (int s = 0; s < NSTREAM; s++)
    for (int k = tb_top.u_mac.tx_next_index[s]; k < gfh_dpi_ul_packets(s); k++) begin
      void'(gfh_dpi_ul_packet_info(s, k, sym, section, start, num, width, dl));
      if (sym == sym_idx) total++;
    end
    return total;
  endfunction

  // Counters of a round: every packet is sent, flushed or dropped, and a flushed frame that
  // reaches its release check after a forward step past its deadline counts in TX_DROP_RELEASE
  // instead of STEP_DISCARD, so the two are compared together.
  function automatic string round_counts(ul_tally_t first,
                                         ul_tally_t last);
    string wrong;
    longint block;
    longint model;
    /*verilator no_inline_task*/
    wrong = "";
    if (last.sym_discard - first.sym_discard !=
        longint'(last.model_sym_discard - first.model_sym_discard))
      wrong = {wrong, $sformatf(" UL_SYM_DISCARD +%0d, model +%0d;",
                                last.sym_discard - first.sym_discard,
                                last.model_sym_discard - first.model_sym_discard)};
    block = (last.step_discard - first.step_discard) + (last.drops - first.drops);
    model = longint'((last.model_flushed_unsent - first.model_flushed_unsent) +
                     (last.model_drops - first.model_drops));
    if (block != model)
      wrong = {wrong, $sformatf(
               " STEP_DISCARD +%0d and drops +%0d, model %0d packets flushed or dropped unsent;",
               last.step_discard - first.step_discard,
               last.drops - first.drops,
               model
               )};
    return wrong;
  endfunction

  // CAPTURE HALF STARTED AGAIN, ONE ROUND
  // Symbol a = (s, k) has two sections per layer, the second over its last two PRBs. Its radio RX
  // packet starts HELD_FIRST cycles after the strobe that ends it, and a PPS steps time forward
  // with N gap idle cycles after its last beat, "now" in N being air(m + 1) for m = (s + 1, k).
  // The packet of m, of the same symbol number and so the same buffer half, starts in N, while
  // the last PRBs of a are still on their way to the buffer for small gaps. Sections of m over
  // PRBs 0, 1, 2 and 3 to 23 are accepted from their window's opening on.
  task automatic inflight_round(int s, int k, int gap);
    int a;
    int m;
    int made;
    int flushed;
    ul_tally_t first;
    ul_tally_t last;
    longint strobe_cyc;
    longint open_cyc;
    longint first_a;
    longint last_a;
    longint n_cyc;
    longint edge_cyc;
    longint sec;
    int unsigned ns;
    rx_frame m_sections[$];
    string what;
    string wrong;
    /*verilator no_inline_task*/
    a = s * 14 + k;
    m = a + 14;
    what = $sformatf("symbol %0d, N %0d idle cycles after its last beat", a, gap);
    tb_top.u_tests_capture_step.wait_after(tadd(air_of(a), P - int'(ns2cyc(ul_open_ns)) + MARGIN));
    for (int l = 0; l < LAYERS; l++) begin
      tb_top.u_env.send_cplane(M_UL, 0, l, s, k, 1, SECT_ID + l, 0, PRBS - 2, beams[l]);
      tb_top.u_env.send_cplane(M_UL, 0, l, s, k, 1, SECT_ID + 4 + l, PRBS - 2, 2, beams[l]);
    end

    // Sections of m once their window opens
    strobe_cyc = cyc_of(air_of(a + 1), cyc_now());
    open_cyc = cyc_of(tadd(air_of(m), P - int'(ns2cyc(ul_open_ns))), cyc_now());
    tb_top.u_env.wait_cycles(open_cyc + 2 - cyc_now());
    for (int l = 0; l < LAYERS; l++) begin
      for (int p = 0; p < 3; p++)
        m_sections.push_back(tb_top.u_env.cplane_frame(M_UL, 0, l, s + 1, k, 1,
                                                       SECT_ID + 10 * (p + 1) + l, p, 1, beams[l]));
      m_sections.push_back(tb_top.u_env.cplane_frame(M_UL, 0, l, s + 1, k, 1, SECT_ID + 40 + l, 3,
                                                     PRBS - 3, beams[l]));
    end
    foreach (m_sections[i]) tb_top.u_mac.send(m_sections[i]);

    // Held symbol, step and the symbol of the same half
    first_a = strobe_cyc + HELD_FIRST;
    last_a = first_a + PRBS * BEATS_PER_PRB - 1;
    n_cyc = last_a + 1 + gap;
    plan_step(n_cyc, air_of(m + 1), edge_cyc, sec, ns);
    tb_top.u_tests_capture_step.take_tally(first);
    gfh_dpi_ul_step(n_cyc);
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
      begin
        tb_top.u_phy.send_symbol(a, first_a - tb_top.u_phy.ul_latency);
        tb_top.u_phy.send_symbol(m, n_cyc - tb_top.u_phy.ul_latency, m);
      end
    join
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});
    if (tb_top.u_phy.ul_last_beat_cyc[a] != last_a || tb_top.u_rx_first.last_at(0) != n_cyc)
      tb_fail($sformatf("%s: last beat in %0d and next first beat in %0d, planned %0d and %0d",
                        what, tb_top.u_phy.ul_last_beat_cyc[a], tb_top.u_rx_first.last_at(0),
                        last_a, n_cyc));
    foreach (m_sections[i])
      if (m_sections[i].last_cyc + ARRIVAL_MAX + SETTLE > n_cyc)
        tb_fail($sformatf("%s: a section of symbol %0d came %0d cycles before its capture", what, m,
                          n_cyc - m_sections[i].last_cyc));

    // Next symbols of the half, after the step
    for (int l = 0; l < LAYERS; l++) begin
      tb_top.u_env.send_cplane(M_UL, 0, l, s + 1, k + 2, 1, SECT_ID + 50 + l, 0, PRBS, beams[l]);
      tb_top.u_env.send_cplane(M_UL, 0, l, s + 1, k + 3, 1, SECT_ID + 60 + l, 0, 5, beams[l]);
      tb_top.u_env.send_cplane(M_UL, 0, l, s + 1, k + 3, 1, SECT_ID + 70 + l, 5, PRBS - 5,
                               beams[l]);
    end
    capture_through(m + 3, what);
    tb_top.u_tests_capture_step.wait_packets_out(cyc_now() + 4 * SENT_WAIT, what);
    tb_top.u_env.wait_cycles(SENT_WAIT);
    tb_top.u_tests_capture_step.take_tally(last);

    // Every packet of a sent or counted, every packet of m and later sent
    wrong = round_counts(first, last);
    tb_top.u_tests_capture_step.model_packets(a, made, flushed);
    if (made != 2 * LAYERS || flushed != made)
      wrong = {wrong, $sformatf(" the model made %0d packets of the held symbol, %0d flushed;",
                                made, flushed)};
    for (int d = 0; d <= 3; d++) begin
      int expected;
      expected = d == 0 ? 4 * LAYERS : d == 1 ? 0 : d == 2 ? LAYERS : 2 * LAYERS;
      tb_top.u_tests_capture_step.model_packets(m + d, made, flushed);
      if (made != expected || flushed != 0 || unsent_of(m + d) != 0)
        wrong = {wrong, $sformatf(" symbol %0d: model %0d packets, %0d flushed, %0d not sent;",
                                  m + d, made, flushed, unsent_of(m + d))};
    end
    tb_info($sformatf("%s: STEP_DISCARD +%0d, drops +%0d%s", what,
                      last.step_discard - first.step_discard, last.drops - first.drops,
                      wrong == "" ? "" : {", wrong:", wrong}));
    if (wrong != "") failures = {failures, "\n  ", what, ":", wrong};
  endtask

  task automatic capture_step_inflight();
    int x;
    int s;
    int k;
    /*verilator no_inline_task*/
    watchdog_cycles = 2_600_000;
    x = 1500;
    setup(x, PRBS);
    s = x + 1;
    k = 1;
    foreach (gaps[i]) begin
      inflight_round(s, k, gaps[i]);
      if (k == 1) begin
        s += 1;
        k = 6;
      end else begin
        s += 2;
        k = 1;
      end
    end
    if (tb_top.u_mac.tx_late_frames != 0) tb_fail("uplink frames left after their window");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    if (failures != "") tb_fail({"capture half started again across a step:", failures});
  endtask

  // TWO STEPS WITHIN ONE HOLD, ONE ROUND
  // Symbol a = (x, 13) has 64 one-PRB sections per layer. A first forward step lands in symbol 1
  // of slot y with N1 HOLD_EDGE_AFTER cycles after a's first beat, while the transmit scheduler
  // still reads a's lists, and a second forward step follows spacing cycles later into symbol 4
  // of y. The ToD must be held 2 us after each edge and set up 100 ns before the next, so two
  // steps of different ToD are at least 1,291 cycles apart at the ports. Sections of symbols 8
  // and 9 of y are sent between the two steps and those of symbol 10 after the second.
  task automatic hold_round(int x, int y, int spacing);
    int a;
    int made;
    int flushed;
    ul_tally_t first;
    ul_tally_t last;
    longint strobe_cyc;
    longint first_a;
    longint n1;
    longint n2;
    longint edge1;
    longint edge2;
    longint sec1;
    longint sec2;
    int unsigned ns1;
    int unsigned ns2;
    longint at_count;
    longint later;
    bit step2;
    string what;
    string wrong;
    /*verilator no_inline_task*/
    a = x * 14 + 13;
    what = $sformatf("symbol %0d, steps %0d cycles apart", a, spacing);
    tb_top.u_tests_capture_step.wait_after(tadd(air_of(a), P - int'(ns2cyc(ul_open_ns)) + MARGIN));
    for (int l = 0; l < LAYERS; l++)
      for (int p = 0; p < HOLD_PRBS; p++)
        tb_top.u_env.send_cplane(M_UL, 0, l, x, 13, 1, SECT_ID + p, p, 1, beams[l]);
    tb_top.u_env.wait_rx_idle();

    strobe_cyc = cyc_of(air_of(a + 1), cyc_now());
    first_a = strobe_cyc + tb_top.u_phy.ul_latency;
    n1 = first_a + HOLD_EDGE_AFTER;
    n2 = n1 + spacing;
    plan_step(n1, tadd(air_of(y * 14 + 1), LAND1), edge1, sec1, ns1);
    edge2 = n2 - tb_top.u_tests_race.step_latency + tb_top.u_tests_pop_race.time_skew;
    pos_tod(tadd(tadd(air_of(y * 14 + 4), LAND2), P - tb_top.u_tests_race.step_latency), 0, sec2,
            ns2);
    tb_top.u_tests_capture_step.take_tally(first);
    gfh_dpi_ul_step(n1);
    fork
      begin
        tb_top.u_timing.pps(sec1, ns1, pps_step, edge1);
        tb_top.u_timing.pps(sec2, ns2, step2, edge2);
      end
      tb_top.u_phy.send_symbol(a, strobe_cyc);
      begin
        tb_top.u_env.wait_cycles(n1 + 100 - cyc_now());
        for (int l = 0; l < LAYERS; l++) begin
          tb_top.u_env.send_cplane(M_UL, 0, l, y, 8, 1, SECT_ID + 100 + l, 0, PRBS, beams[l]);
          tb_top.u_env.send_cplane(M_UL, 0, l, y, 9, 1, SECT_ID + 110 + l, 0, 7, beams[l]);
          tb_top.u_env.send_cplane(M_UL, 0, l, y, 9, 1, SECT_ID + 120 + l, 7, PRBS - 7,
                                   beams[l]);
        end
        tb_top.u_env.wait_cycles(n2 - cyc_now() - 10);
        gfh_dpi_ul_step(n2);
        tb_top.u_env.wait_cycles(110);
        for (int l = 0; l < LAYERS; l++)
          tb_top.u_env.send_cplane(M_UL, 0, l, y, 10, 1, SECT_ID + 130 + l, 0, PRBS, beams[l]);
      end
    join
    if (!pps_step || !step2) tb_fail({what, ": a step not seen by the testbench"});
    if (tb_top.u_rx_first.last_at(0) != first_a)
      tb_fail($sformatf("%s: first beat in %0d, planned %0d", what, tb_top.u_rx_first.last_at(0),
                        first_a));

    // STEP_DISCARD holds every flushed packet from N2 + 1,500 on
    tb_top.u_env.wait_cycles(n2 + COUNT_AFTER - cyc_now());
    tb_top.u_env.counter(C_STEP_DISCARD, at_count);
    capture_through(y * 14 + 10, what);
    tb_top.u_tests_capture_step.wait_packets_out(cyc_now() + 4 * SENT_WAIT, what);
    tb_top.u_env.wait_cycles(SENT_WAIT);
    tb_top.u_env.counter(C_STEP_DISCARD, later);
    tb_top.u_tests_capture_step.take_tally(last);
    wrong = round_counts(first, last);
    if (later != at_count)
      wrong = {wrong, $sformatf(" STEP_DISCARD %0d at N2 + %0d and %0d later;", at_count,
                                COUNT_AFTER, later)};
    tb_top.u_tests_capture_step.model_packets(a, made, flushed);
    if (made != HOLD_PRBS * LAYERS || flushed != made)
      wrong = {wrong, $sformatf(" the model made %0d packets of the held symbol, %0d flushed;",
                                made, flushed)};
    for (int k = 8; k <= 10; k++) begin
      int expected;
      expected = k == 9 ? 2 * LAYERS : LAYERS;
      tb_top.u_tests_capture_step.model_packets(y * 14 + k, made, flushed);
      if (made != expected || flushed != 0 || unsent_of(y * 14 + k) != 0)
        wrong = {wrong, $sformatf(" symbol %0d: model %0d packets, %0d flushed, %0d not sent;",
                                  y * 14 + k, made, flushed, unsent_of(y * 14 + k))};
    end
    tb_info($sformatf("%s: STEP_DISCARD +%0d, drops +%0d%s", what,
                      last.step_discard - first.step_discard, last.drops - first.drops,
                      wrong == "" ? "" : {", wrong:", wrong}));
    if (wrong != "") failures = {failures, "\n  ", what, ":", wrong};
  endtask

  task automatic ul_step_double_hold();
    int x;
    /*verilator no_inline_task*/
    watchdog_cycles = 2_600_000;
    x = 1700;
    setup(x, HOLD_PRBS);
    foreach (spacings[i]) begin
      x += 1;
      hold_round(x, x + 2, spacings[i]);
      x += 2;
    end
    if (tb_top.u_mac.tx_late_frames != 0) tb_fail("uplink frames left after their window");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    if (failures != "") tb_fail({"two steps within one hold:", failures});
  endtask

endmodule
