`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_late_capture;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int MARGIN = 1229;  // 2 us
  localparam int RATE = 25000;
  localparam int BUCKET = 65535;
  localparam int ROUNDS = 8;
  localparam int DECIDE_AFTER = 400;  // cycles after E at which the outcome of A is read
  localparam int SENT_WAIT = 6000;
  localparam int LATE_FIRST = 2;  // earliest cycle after E of a late reject, at T or at K
  localparam int PLAY_GUARD = 500;  // N at least this long before the next play-out start

  // Sections of stream 0 in slot s. A starts in symbol k and runs to the end of the slot, B and C
  // start in k + 1 and keep to the PRBs above A.
  localparam int A_ID = 700;
  localparam int B_ID = 701;
  localparam int C_ID = 702;
  localparam int A_PRBS = 200;
  localparam int B_FIRST = 200;
  localparam int B_PRBS = 30;
  localparam int B_SYMS = 3;
  localparam int C_FIRST = 230;
  localparam int C_SYMS = 2;

  // Per round: first symbol of A, PRBs and width of the carrier, cycles from the last MAC beat of A
  // to the PPS edge, and cycles from the strobe to the first beat of radio RX
  int sweep_k[ROUNDS] = '{4, 5, 6, 7, 4, 5, 6, 7};
  int sweep_prb[ROUNDS] = '{273, 273, 240, 240, 256, 256, 250, 250};
  int sweep_width[ROUNDS] = '{9, 9, 8, 8, 12, 12, 10, 10};
  int sweep_arrival[ROUNDS] = '{12, 29, 20, 15, 25, 18, 27, 22};
  int sweep_rx[ROUNDS] = '{5, 12, 8, 6, 10, 7, 11, 9};

  bit pps_step;
  string failures;
  string outcomes;
  int beat_delay;  // core cycles from the queueing of a C-plane frame to its last MAC beat

  function automatic int packets_of(int prbs, int width);
    /*verilator no_inline_task*/
    return (prbs + spec_k(1, width) - 1) / spec_k(1, width);
  endfunction

  // ONE ROUND
  // B arrives once its window opens, a symbol before A. A and C are queued back to back in
  // symbol k + 3 of slot s - 1, and a PPS edge arrival cycles after the last MAC beat of A steps
  // time forward so that "now" in N is air(s, k + 1) - 2. The strobe that ends symbol k comes in
  // E = N + 2, and radio RX presents that symbol rx cycles later and goes on to symbol k + 3. A
  // leaves its queue near E, where it may be rejected late or accepted whole. A reject in T or at
  // the end of its checks makes o_irq rise 4 cycles later, and either must come at E + 2 or later.
  // The model takes A and C before capture starts and is told of a reject of A from UL_REJ_LATE.
  task automatic round(int index, int s, int k, int arrival, int rx);
    int width;
    int prb;
    int expected;
    int made;
    int flushed;
    int removed;
    int result;
    int skipped[NSTREAM];
    bit reject;
    bit rose;
    ul_tally_t first;
    ul_tally_t last;
    rx_frame section_a;
    rx_frame section_b;
    rx_frame section_c;
    longint push_cyc;
    longint n_cyc;
    longint e_cyc;
    longint edge_cyc;
    longint sec;
    int unsigned ns;
    longint old_ref_cyc;
    longint old_ref_pos;
    longint late_before;
    longint late_after;
    longint a_arrival;
    longint c_arrival;
    string what;
    string wrong;
    string counts;
    string outcome;
    /*verilator no_inline_task*/
    width = car_at(0, s).width;
    prb = car_at(0, s).prb;
    what = $sformatf("round %0d (slot %0d, k %0d, %0d PRBs, width %0d, PPS %0d cycles after A, RX %0d cycles after E)",
                     index, s, k, prb, width, arrival, rx);
    tb_top.u_env.counter(C_UL_REJ_LATE, late_before);
    tb_top.u_tests_capture_step.take_tally(first);
    foreach (skipped[l]) skipped[l] = tb_top.u_mac.tx_skipped[l];
    tb_top.u_mac.tx_faults = "";

    // B, and the cycles a C-plane frame takes to its last MAC beat on the phase grid
    tb_top.u_tests_capture_step.wait_after(tadd(air_of((s - 1) * 14 + k + 2), MARGIN));
    tb_top.u_mac.wait_rx_idle();
    section_b = tb_top.u_env.cplane_frame(M_UL, 0, 0, s, k + 1, B_SYMS, B_ID, B_FIRST, B_PRBS,
                                          tb_top.u_tests_ul_late.beams[1]);
    push_cyc = tb_top.u_tests_ul_late.push_cycle(0);
    tb_top.u_env.wait_cycles(push_cyc - cyc_now());
    tb_top.u_mac.send(section_b);
    tb_top.u_mac.wait_rx_idle();
    beat_delay = int'(section_b.last_cyc - push_cyc);

    // A and C, and the step
    tb_top.u_tests_capture_step.wait_after(tadd(air_of((s - 1) * 14 + k + 3), MARGIN));
    tb_top.u_tests_pop_race.wait_quiet();
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_irq_rise.arm(what);
    section_a = tb_top.u_env.cplane_frame(M_UL, 0, 0, s, k, 14 - k, A_ID, 0, A_PRBS,
                                          tb_top.u_tests_ul_late.beams[0], 0, -1, 0);
    section_c = tb_top.u_env.cplane_frame(M_UL, 0, 0, s, k + 1, C_SYMS, C_ID, C_FIRST,
                                          prb - C_FIRST, tb_top.u_tests_ul_late.beams[2], 0, -1,
                                          0);
    push_cyc = tb_top.u_tests_ul_late.push_cycle(
        beat_delay + arrival + tb_top.u_tests_race.step_latency - tb_top.u_tests_pop_race.time_skew);
    n_cyc = push_cyc + beat_delay + arrival + tb_top.u_tests_race.step_latency -
        tb_top.u_tests_pop_race.time_skew;
    tb_top.u_tests_ul_step_overlap.plan_step(n_cyc, tadd(air_of(s * 14 + k + 1), P - 2), edge_cyc,
                                             sec, ns);
    e_cyc = n_cyc + 2;
    if (cyc_of(tadd(air_of((s - 1) * 14 + k + 4), P - dl_playout_cyc()), cyc_now()) <
        n_cyc + PLAY_GUARD)
      tb_fail({what, ": the step is planned too close to the next DL play-out"});
    old_ref_cyc = ref_cyc;
    old_ref_pos = ref_pos;
    gfh_dpi_ul_step(n_cyc);
    tb_top.u_phy.ul_latency = rx;
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
      begin
        tb_top.u_env.wait_cycles(push_cyc - cyc_now());
        tb_top.u_mac.send(section_a);
        tb_top.u_mac.send(section_c);
        while (section_c.last_cyc < push_cyc) tb_top.u_env.wait_cycles(1);
        a_arrival = tb_top.u_tests_ul_late.old_now(old_ref_cyc, old_ref_pos, section_a.last_cyc);
        c_arrival = tb_top.u_tests_ul_late.old_now(old_ref_cyc, old_ref_pos, section_c.last_cyc);
        if (edge_cyc - section_a.last_cyc != arrival)
          tb_fail($sformatf("%s: the PPS edge came %0d cycles after the last MAC beat of A", what,
                            edge_cyc - section_a.last_cyc));
        if (tb_top.u_tests_race.model_frame(section_a, a_arrival, 1) != M_RX_HELD ||
            tb_top.u_tests_race.model_frame(section_c, c_arrival, 1) != M_RX_HELD)
          tb_fail({what, ": A or C fails the model's receive checks"});

        // A accepted in the model before capture of symbol k starts, and C after it, in the
        // order of the stream
        tb_top.u_env.wait_cycles(e_cyc + 1 - cyc_now());
        gfh_dpi_ul_time(int'(tadd(air_of(s * 14 + k + 1), P - 2)));
        result = gfh_dpi_section_add(M_UL, 0, s, k, 14 - k, A_ID, 0, A_PRBS, width,
                                     tb_top.u_tests_ul_late.beams[0], int'(a_arrival));
        if (gfh_dpi_section_add(M_UL, 0, s, k + 1, C_SYMS, C_ID, C_FIRST, prb - C_FIRST, width,
                                tb_top.u_tests_ul_late.beams[2], int'(c_arrival)) != M_SECT_ACCEPT)
          tb_fail({what, ": the model rejects C"});
        gfh_dpi_ul_time(int'(now_tb()));
        if (result != M_SECT_ACCEPT)
          tb_fail($sformatf("%s: the model gives A the outcome %0d", what, result));

        // The block's outcome of A
        tb_top.u_env.wait_cycles(e_cyc + DECIDE_AFTER - cyc_now());
        tb_top.u_env.counter(C_UL_REJ_LATE, late_after);
        reject = late_after != late_before;
        rose = tb_top.u_irq_rise.rise_cyc >= 0;
        if (reject) begin
          removed = gfh_dpi_ul_late_reject(0, s, k, A_ID, 0);
          if (removed != packets_of(A_PRBS, width))
            failures = {failures, "\n  ", what, $sformatf(
                        ": the model had %0d packets of A when it was rejected", removed)};
        end
      end
      begin
        tb_top.u_env.wait_cycles(n_cyc - 1 - cyc_now());
        tb_top.u_tests_ul_step_overlap.capture_through(s * 14 + k + 3, what);
      end
    join
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});
    tb_top.u_phy.ul_latency = 200;

    // Every packet of k to k + 3 sent, and nothing else counted
    for (int t = 0; t < 4 * SENT_WAIT / 100; t++) begin
      made = 0;
      for (int d = 0; d <= 3; d++) made += tb_top.u_tests_ul_step_overlap.unsent_of(s * 14 + k + d);
      if (made == 0) break;
      tb_top.u_env.wait_cycles(100);
    end
    tb_top.u_env.wait_cycles(SENT_WAIT);
    tb_top.u_tests_capture_step.take_tally(last);
    tb_top.u_env.counter(C_UL_REJ_LATE, late_after);
    wrong = tb_top.u_tests_capture_step.tally_wrong(first, last);
    tb_top.u_env.model_counters_wrong(counts);
    wrong = {wrong, counts};
    if (late_after - late_before != longint'(reject))
      wrong = {wrong, $sformatf(" UL_REJ_LATE +%0d;", late_after - late_before)};
    if (reject && !rose) wrong = {wrong, " A rejected with no rise of o_irq;"};
    if (!reject && rose) wrong = {wrong, " o_irq rose with no reject;"};
    if (reject && rose && tb_top.u_irq_rise.rise_cyc - 4 - e_cyc < LATE_FIRST)
      wrong = {wrong, $sformatf(" A rejected late in cycle E + %0d;",
                                tb_top.u_irq_rise.rise_cyc - 4 - e_cyc)};
    for (int d = 0; d <= 3; d++) begin
      expected = reject ? 0 : packets_of(A_PRBS, width);
      if (d >= 1 && d <= B_SYMS) expected += packets_of(B_PRBS, width);
      if (d >= 1 && d <= C_SYMS) expected += packets_of(prb - C_FIRST, width);
      tb_top.u_tests_capture_step.model_packets(s * 14 + k + d, made, flushed);
      if (made != expected || flushed != 0 ||
          tb_top.u_tests_ul_step_overlap.unsent_of(s * 14 + k + d) != 0)
        wrong = {wrong, $sformatf(" symbol %0d: model %0d packets, expected %0d, %0d flushed, %0d not sent;",
                                  k + d, made, expected, flushed,
                                  tb_top.u_tests_ul_step_overlap.unsent_of(s * 14 + k + d))};
    end
    foreach (skipped[l])
      if (tb_top.u_mac.tx_skipped[l] != skipped[l])
        wrong = {wrong, $sformatf(" stream %0d passed over %0d packets;", l,
                                  tb_top.u_mac.tx_skipped[l] - skipped[l])};
    if (tb_top.u_mac.tx_faults != "")
      wrong = {wrong, " egress frames against the model:", tb_top.u_mac.tx_faults};
    outcome = reject ? $sformatf("A rejected late in cycle E + %0d",
                                 tb_top.u_irq_rise.rise_cyc - 4 - e_cyc) : "A accepted";
    outcomes = {outcomes, "\n  ", what, ": ", outcome, wrong == "" ? "" : ", wrong"};
    tb_info({what, ": ", outcome, wrong == "" ? "" : {", wrong:", wrong}});
    if (wrong != "") failures = {failures, "\n  ", what, ":", wrong};
  endtask

  // A section written into the table near the strobe that ends its first symbol, with a later
  // section before it and one behind it on the same stream, swept over the timing in rounds
  task automatic ul_late_written_in_capture();
    int x;
    int s;
    /*verilator no_inline_task*/
    watchdog_cycles = 12_000_000;
    x = 2300;
    tb_top.u_tests_ul_late.setup(x, sweep_prb[0], 1, sweep_width[0], RATE, BUCKET, 1);
    tb_top.u_mac.tx_collect = 1;
    failures = "";
    outcomes = "";
    s = x + 2;
    for (int r = 0; r < ROUNDS; r++) begin
      if (r > 0 && (sweep_prb[r] != sweep_prb[r-1] || sweep_width[r] != sweep_width[r-1])) begin
        // The change of the last round is pending until its slot has passed
        tb_top.u_tests_capture_step.wait_after(tadd(air_of((s + 1) * 14), MARGIN));
        tb_top.u_env.cfg_carrier(0, sweep_prb[r], 1, sweep_width[r]);
        s += 3;
      end else if (r > 0) s += 2;
      round(r, s, sweep_k[r], sweep_arrival[r], sweep_rx[r]);
    end
    tb_top.u_mac.tx_collect = 0;
    tb_info({"outcomes of A:", outcomes});
    tb_top.u_tests_ul_late.failures = failures;
    tb_top.u_tests_ul_late.finish("a UL section written into the table near the end of its first symbol");
  endtask

endmodule
