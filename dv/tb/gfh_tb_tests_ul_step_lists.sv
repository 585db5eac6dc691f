`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_step_lists;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int WIDTH = 16;
  localparam int PRB0 = 16;  // carrier 0, one 1-PRB section per PRB and layer
  localparam int PRB1 = 273;
  localparam int WIDE_COUNT = 3;  // sections of carrier 1 per layer that take two packets
  localparam int WIDE_PRBS = 45;
  localparam int NARROW_PRBS = 3;  // the rest of carrier 1 in sections of one packet
  localparam int BEAM_BASE = 20;
  localparam int SLOT_INIT = 2000;  // lock, calibration and the UL commit
  localparam int SLOT_GAP = 3;  // slots between two trials
  localparam int CAL_LEAD = 17432;  // lock 1,000 cycles after a play-out start
  localparam int SKIP_FROM = 14000;  // after the air time of symbol 1, with nothing playing
  localparam int SKIP_TO = 5000;  // a skip lands this long after the air time of symbol 10
  // A trial step lands this long after the air time of symbol 1 of the next slot, so the slot of
  // the trial symbol has left the UL table while its packets on their way out are still in time.
  localparam int STEP_TO = 760;
  localparam int CHECK_AT = 12000;  // accounting, after the air time of symbol 1
  localparam int READ_BEFORE = 12;  // TIME_CYCLE reads start this long before N
  localparam int STEP_READS_MAX = 40;

  // Each trial places N at an offset from the first radio RX beat of one carrier of the symbol
  int trial_carrier[$] = '{0, 0, 0, 0, 1, 1, 1, 1, 1};
  int trial_offset[$] = '{4, 20, 100, 250, 2, 4, 20, 100, 250};

  int latency;  // PPS edge to N
  int skew;  // TIME_CYCLE less the testbench's "now" of the cycle before PREADY
  int sections[NCARRIER][$];  // start and PRB count of the sections of each layer
  string failures;

  function automatic int spec_packets(int c);
    int total;
    int k;
    /*verilator no_inline_task*/
    total = 0;
    k = spec_k(0, WIDTH);
    for (int i = 0; i < sections[c].size(); i += 2) total += (sections[c][i+1] + k - 1) / k;
    return total;
  endfunction

  function automatic int model_packets(int stream, int sym_idx);
    int total;
    int sym;
    int section;
    int start;
    int num;
    int width;
    int deadline;
    /*verilator no_inline_task*/
    total = 0;
    for (int k = 0; k < gfh_dpi_ul_packets(stream); k++) begin
      void'(gfh_dpi_ul_packet_info(stream, k, sym, section, start, num, width, deadline));
      if (sym == sym_idx) total++;
    end
    return total;
  endfunction

  // SET-UP
  task automatic setup();
    /*verilator no_inline_task*/
    sections[0] = {};
    for (int p = 0; p < PRB0; p++) sections[0] = {sections[0], p, 1};
    sections[1] = {};
    for (int i = 0; i < WIDE_COUNT; i++) sections[1] = {sections[1], i * WIDE_PRBS, WIDE_PRBS};
    for (int p = WIDE_COUNT * WIDE_PRBS; p < PRB1; p += NARROW_PRBS)
      sections[1] = {sections[1], p, NARROW_PRBS};

    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, PRB0, NLAYER, WIDTH);
    tb_top.u_env.cfg_carrier(1, PRB1, NLAYER, WIDTH);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 1000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int c = 0; c < NCARRIER; c++)
      for (int l = 0; l < NLAYER; l++) tb_top.u_env.weight_row_random(M_UL, c, BEAM_BASE + l);
    tb_top.u_env.commit(M_UL, SLOT_INIT);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(SLOT_INIT * 14 + 1, CAL_LEAD);
    fork
      tb_top.u_rx_first.run();
    join_none

    // N from the ports, by TIME_CYCLE reads around small steps
    tb_top.u_tests_race.measure_step_latency();
    tb_top.u_tests_pop_race.measure_time_skew();
    skew = tb_top.u_tests_pop_race.time_skew;
    latency = tb_top.u_tests_race.step_latency - skew;
  endtask

  // Position of the PPS edge that puts "now" at a position in cycle N
  function automatic longint edge_pos(longint pos_at_n);
    /*verilator no_inline_task*/
    return tadd(pos_at_n, P - latency);
  endfunction

  task automatic step_at(longint edge_cyc, longint pos_at_n, string what);
    longint sec;
    int unsigned ns;
    bit step;
    /*verilator no_inline_task*/
    pos_tod(edge_pos(pos_at_n), 0, sec, ns);
    tb_top.u_timing.pps(sec, ns, step, edge_cyc);
    if (!step) tb_fail({what, ": time step not seen by the testbench"});
  endtask

  // Step forward to the C-plane window of the trial symbol, from a point where nothing plays,
  // nothing is captured and no packet is queued
  task automatic skip_to(int trial_sym);
    longint edge_cyc;
    /*verilator no_inline_task*/
    @(posedge tb_top.clk);
    edge_cyc = cyc_now() + 100;
    step_at(edge_cyc, tadd(air_of(trial_sym - 3), SKIP_TO), "skip");
  endtask

  // TIME_CYCLE reads from READ_BEFORE cycles before the planned N until one shows the stepped
  // time. A read whose PREADY is high in cycle r returns "now" of r - 1.
  task automatic bracket_step(longint step_cyc, longint old_cyc, longint old_pos, longint new_cyc,
                              longint new_pos, output longint last_old, output longint first_new);
    logic [31:0] value;
    bit err;
    longint ready_cyc;
    longint old_now;
    longint new_now;
    /*verilator no_inline_task*/
    last_old  = -1;
    first_new = -1;
    tb_top.u_env.wait_cycles(step_cyc - READ_BEFORE - cyc_now());
    for (int i = 0; i < STEP_READS_MAX && first_new < 0; i++) begin
      tb_top.u_apb.access_here(1'b0, A_TIME_CYCLE, '0, 4'h0, value, err);
      ready_cyc = cyc_now() - 1;
      if (err) tb_fail("TIME_CYCLE read ended with PSLVERR");
      old_now = pmod(old_pos + ready_cyc - 1 - old_cyc) + skew;
      new_now = pmod(new_pos + ready_cyc - 1 - new_cyc) + skew;
      if (tdiff(longint'(value[30:0]), new_now) <= TIME_TOL &&
          tdiff(longint'(value[30:0]), new_now) >= -TIME_TOL)
        first_new = ready_cyc - 1;
      else if (tdiff(longint'(value[30:0]), old_now) <= TIME_TOL &&
               tdiff(longint'(value[30:0]), old_now) >= -TIME_TOL)
        last_old = ready_cyc - 1;
      else tb_fail($sformatf("TIME_CYCLE %0d is neither the old nor the stepped time", value));
    end
    if (first_new < 0) tb_fail("TIME_CYCLE never showed the trial step");
  endtask

  // ONE TRIAL
  // Sections of symbol 13 of slot x on every layer of both carriers. N falls offset cycles after
  // the first radio RX beat of the reference carrier, and the step lands in symbol 1 of x + 1.
  task automatic trial(int index, int x, int ref_carrier, int offset);
    int sym_idx;
    int captured[NCARRIER];
    int expected_discards;
    longint strobe_cyc;
    longint first_cyc[NCARRIER];
    longint step_cyc;
    longint edge_cyc;
    longint old_ref_cyc;
    longint old_ref_pos;
    longint landing;
    longint last_old;
    longint first_new;
    longint value;
    longint base_step_discard;
    longint base_sym_discard;
    longint base_drops[NSTREAM];
    int base_sent[NSTREAM];
    longint step_discard;
    longint sym_discard;
    int made_total;
    int left_total;
    string what;
    string line;
    /*verilator no_inline_task*/
    sym_idx = x * 14 + 13;
    what = $sformatf("trial %0d, N %0d cycles after the first beat of carrier %0d", index, offset,
                     ref_carrier);
    skip_to(sym_idx);

    // Sections
    for (int c = 0; c < NCARRIER; c++)
      for (int l = 0; l < NLAYER; l++)
        for (int i = 0; i < sections[c].size(); i += 2)
          tb_top.u_env.send_cplane(M_UL, c, l, x, 13, 1, i / 2, sections[c][i], sections[c][i+1],
                                   BEAM_BASE + l);
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.wait_cycles(4000);

    // Counters before the trial
    tb_top.u_env.counter(C_STEP_DISCARD, base_step_discard);
    tb_top.u_env.counter(C_UL_SYM_DISCARD, base_sym_discard);
    for (int s = 0; s < NSTREAM; s++) begin
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, base_drops[s]);
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, value);
      base_drops[s] += value;
      base_sent[s] = tb_top.u_mac.tx_sent[s];
    end

    // Radio RX of the symbol starts a fixed time after the strobe of the next one
    tb_top.u_env.wait_now(tadd(air_of(sym_idx + 1), P - 200));
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.sym_strobe === 1'b1) break;
      if (tdiff(now_tb(), air_of(sym_idx + 1)) > 200) tb_fail({what, ": no strobe"});
    end
    strobe_cyc = cyc_now() - 1;
    first_cyc[0] = strobe_cyc + tb_top.u_phy.ul_latency;
    first_cyc[1] = first_cyc[0] + PRB0 * BEATS_PER_PRB;
    step_cyc = first_cyc[ref_carrier] + offset;
    edge_cyc = step_cyc - latency;
    old_ref_cyc = ref_cyc;
    old_ref_pos = ref_pos;
    landing = tadd(air_of((x + 1) * 14 + 1), STEP_TO);
    fork
      step_at(edge_cyc, landing, what);
      bracket_step(step_cyc, old_ref_cyc, old_ref_pos, edge_cyc, edge_pos(landing), last_old,
                   first_new);
    join
    for (int c = 0; c < NCARRIER; c++) begin
      if (tb_top.u_rx_first.last_at(c) != first_cyc[c] || tb_top.u_rx_first.last_num[c] != 13)
        tb_fail($sformatf("%s: carrier %0d first beat in cycle %0d (symbol %0d), planned %0d",
                          what, c, tb_top.u_rx_first.last_at(c), tb_top.u_rx_first.last_num[c],
                          first_cyc[c]));
      captured[c] = first_cyc[c] <= step_cyc - 4;
    end
    if (!(last_old < step_cyc && step_cyc <= first_new))
      tb_fail($sformatf("%s: TIME_CYCLE puts N after cycle %0d and at or before %0d, planned %0d",
                        what, last_old, first_new, step_cyc));
    expected_discards = 0;
    for (int c = 0; c < NCARRIER; c++) if (!captured[c]) expected_discards++;

    // Accounting once the packets handed to egress before the step have left
    tb_top.u_env.wait_now(tadd(air_of((x + 1) * 14 + 1), CHECK_AT));
    tb_top.u_env.counter(C_STEP_DISCARD, step_discard);
    tb_top.u_env.counter(C_UL_SYM_DISCARD, sym_discard);
    step_discard -= base_step_discard;
    sym_discard -= base_sym_discard;
    made_total = 0;
    left_total = 0;
    line = "";
    for (int s = 0; s < NSTREAM; s++) begin
      int c;
      int made;
      int sent;
      longint drops;
      c = s / NLAYER;
      made = captured[c] ? spec_packets(c) : 0;
      if (captured[c] && model_packets(s, sym_idx) != made)
        tb_fail($sformatf("%s: the model made %0d packets of stream %0d, the specification %0d",
                          what, model_packets(s, sym_idx), s, made));
      sent = tb_top.u_mac.tx_sent[s] - base_sent[s];
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, drops);
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, value);
      drops += value - base_drops[s];
      if (sent + drops > made)
        line = {line, $sformatf(" stream %0d sent %0d and dropped %0d of %0d;", s, sent, drops, made)};
      made_total += made;
      left_total += made - sent - int'(drops);
    end
    if (longint'(left_total) != step_discard)
      line = {line, $sformatf(" %0d of %0d packets neither sent nor dropped, STEP_DISCARD %0d;",
                              left_total, made_total, step_discard)};
    if (sym_discard != longint'(expected_discards))
      line = {line, $sformatf(" UL_SYM_DISCARD %0d, expected %0d;", sym_discard, expected_discards)};
    tb_info($sformatf("%s (N in (%0d, %0d]): %0d packets made, %0d not sent, STEP_DISCARD %0d",
                      what, last_old - step_cyc, first_new - step_cyc, made_total, left_total,
                      step_discard));
    if (line != "") failures = {failures, "\n  ", what, ":", line};

    // Out of the trial's slot group, from a point where nothing plays
    tb_top.u_env.wait_now(tadd(air_of((x + 1) * 14 + 1), SKIP_FROM));
  endtask

  // UL SECTIONS NOT YET READ WHEN A STEP REMOVES THEIR SLOT
  // Every section of a carrier-symbol whose first radio RX beat comes at N - 4 or earlier is sent
  // in full or counted in TX_DROP_GRANT or STEP_DISCARD for each packet not sent, including the
  // sections the transmit scheduler had not yet read from the section table when the step took
  // their slot out of it. Carrier 0 has 16 sections of one PRB per layer and carrier 1 has 49 of
  // 45 and 3 PRBs, 272 packets in all at width 16 and the 1,500-byte MTU. A carrier whose first
  // beat comes in N - 3 or later is discarded and makes no packets.
  task automatic ul_step_unread_lists();
    int x;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_500_000;
    failures = "";
    setup();
    tb_top.u_env.wait_now(tadd(air_of(SLOT_INIT * 14 + 1), SKIP_FROM));
    x = SLOT_INIT;
    foreach (trial_offset[i]) begin
      x += SLOT_GAP;
      trial(i, x, trial_carrier[i], trial_offset[i]);
    end
    if (tb_top.u_mac.tx_late_frames != 0) tb_fail("uplink frames left after their window");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    if (failures != "") tb_fail({"packets lost or miscounted at a step:", failures});
  endtask

endmodule
