`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_step_frames;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int PRBS = 96;  // sections of 53 and 43 PRBs at width 9 and MTU 1,500
  localparam int LAYERS = 4;
  localparam int PACKETS = 2 * LAYERS;
  localparam int SECT_ID = 400;
  localparam int LOCK_LEAD = 40000;  // lock, before air time of symbol 0 of the first slot
  localparam int SEND_LEAD = 40000;  // sections sent, before air time of their symbol
  localparam int HOLD_LEAD = 300;  // tready held low from before the strobe that ends the symbol
  localparam int HOLD_FIRST = 100;  // MAC cycles a held first beat waits, short of the 128 limit
  localparam int HOLD_AFTER = 16;  // beats of the held frame taken before its stall
  localparam int HOLD_INFRAME = 200;  // MAC cycles of that stall, inside the 256 allowed
  localparam int BIG_STEP = 30720;  // 50 us, past every deadline of the round's symbol
  localparam int SMALL_STEP = 4000;  // 6.5 us, short of them
  localparam int COUNT_AFTER = 1500;  // STEP_DISCARD holds every flushed packet from N + 1,500
  localparam int SETTLE = 8000;  // every frame of a round has left or been dropped by then
  localparam int FIRST_SPREAD = 24;  // first beat of a round against the calibration round
  // N stays before the play-out start of the symbol after next, 3,488 cycles after the strobe
  // that ends the round's symbol, so that no DL symbol starts near the step.
  localparam int N_AFTER_STROBE_MAX = 3300;

  localparam int CASE_QUEUE = 0;  // a packet waits in the transmit scheduler
  localparam int CASE_STORE = 1;  // a frame waits in the egress store
  localparam int CASE_PORT = 2;  // a frame is in the crossing FIFO or on the MAC port
  localparam int NCASE = 3;

  typedef struct {
    int offset;  // N less the first beat of the round's first frame
    bit passes;  // the step passes every deadline of the round's symbol
    int aim;
  } round_t;

  typedef struct {
    longint step_discard;
    longint grant;
    longint release_drops;
    int cut;
  } tally_t;

  string case_name[NCASE] = '{"transmit scheduler", "egress store", "crossing FIFO or MAC port"};
  round_t rounds[$] = '{
      '{-8, 1, CASE_PORT},
      '{60, 1, CASE_PORT},
      '{200, 1, CASE_PORT},
      '{400, 1, CASE_QUEUE},
      '{900, 1, CASE_STORE},
      '{1400, 1, CASE_STORE},
      '{-8, 0, CASE_PORT},
      '{400, 0, CASE_QUEUE},
      '{1200, 0, CASE_STORE}
  };
  int beams[$] = '{31, 32, 33, 34};
  int first_rel;  // first beat of a round's first frame after the strobe that ends its symbol
  int step_after_edge;  // N less the PPS edge
  int reached[NCASE];
  int aimed_reached[NCASE];
  int old_time_frames;  // frames in time only by the time before a step
  bit pps_step;

  // COMMON STEPS
  task automatic take_tally(output tally_t tally);
    longint value;
    /*verilator no_inline_task*/
    tb_top.u_env.counter(C_STEP_DISCARD, tally.step_discard);
    tally.grant = 0;
    tally.release_drops = 0;
    for (int s = 0; s < NSTREAM; s++) begin
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, value);
      tally.grant += value;
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, value);
      tally.release_drops += value;
    end
    tally.cut = tb_top.u_mac.tx_error_frames;
  endtask

  function automatic int packet_sym(int stream, int index);
    int sym;
    int section;
    int start;
    int num;
    int width;
    int deadline;
    /*verilator no_inline_task*/
    void'(gfh_dpi_ul_packet_info(stream, index, sym, section, start, num, width, deadline));
    return sym;
  endfunction

  function automatic int model_packets_of(int sym_idx);
    int total;
    /*verilator no_inline_task*/
    total = 0;
    for (int s = 0; s < NSTREAM; s++)
    for (int k = 0; k < gfh_dpi_ul_packets(s); k++) if (packet_sym(s, k) == sym_idx) total++;
    return total;
  endfunction

  task automatic send_sections(int sym_idx);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), tadd(air_of(sym_idx), P - SEND_LEAD)) < 0)
      tb_top.u_env.wait_now(tadd(air_of(sym_idx), P - SEND_LEAD));
    for (int l = 0; l < LAYERS; l++)
      tb_top.u_env.send_cplane(M_UL, 0, l, slot_of_sym(sym_idx), sym_idx % 14, 1, SECT_ID + l, 0,
                               PRBS, beams[l]);
  endtask

  // Holds tready low until the first beat of the next frame has waited HOLD_FIRST MAC cycles,
  // then stalls that frame once after HOLD_AFTER beats
  task automatic hold_first_frame(output longint first_lo, output longint first_hi);
    int beats;
    /*verilator no_inline_task*/
    tb_top.u_mac.tx_hold = 1;
    do begin
      @(posedge tb_top.mac_clk);
    end while (tb_top.mac_tx_tvalid !== 1'b1);
    first_lo = cyc_at_ps(longint'($time) - MAC_PERIOD_PS);
    first_hi = cyc_now();
    repeat (HOLD_FIRST - 1) @(posedge tb_top.mac_clk);
    tb_top.u_mac.tx_hold = 0;
    beats = 0;
    while (beats < HOLD_AFTER) begin
      @(posedge tb_top.mac_clk);
      if (tb_top.mac_tx_tvalid === 1'b1 && tb_top.mac_tx_tready === 1'b1) begin
        beats++;
        if (tb_top.mac_tx_tlast === 1'b1) return;
      end
    end
    tb_top.u_mac.tx_hold = 1;
    repeat (HOLD_INFRAME) @(posedge tb_top.mac_clk);
    tb_top.u_mac.tx_hold = 0;
  endtask

  // CALIBRATION ROUND
  // The same load and stalls with no step, for the first beat after the strobe
  task automatic calibrate(int sym_idx);
    longint strobe_cyc;
    longint first_lo;
    longint first_hi;
    tally_t start;
    tally_t finish;
    int sent;
    /*verilator no_inline_task*/
    send_sections(sym_idx);
    take_tally(start);
    sent = tb_top.u_mac.tx_frames;
    strobe_cyc = cyc_of(air_of(sym_wrap(sym_idx + 1)), cyc_now());
    tb_top.u_env.wait_cycles(strobe_cyc - HOLD_LEAD - cyc_now());
    hold_first_frame(first_lo, first_hi);
    first_rel = int'(first_lo - strobe_cyc);
    tb_top.u_env.wait_cycles(strobe_cyc + first_rel + SETTLE - cyc_now());
    take_tally(finish);
    tb_info($sformatf(
            "calibration: first beat %0d cycles after the strobe, %0d frames",
            first_rel,
            tb_top.u_mac.tx_frames - sent
            ));
    if (model_packets_of(sym_idx) != PACKETS || tb_top.u_mac.tx_frames - sent != PACKETS)
      tb_fail($sformatf(
              "calibration: the model made %0d packets and %0d frames left, expected %0d",
              model_packets_of(
                  sym_idx
              ),
              tb_top.u_mac.tx_frames - sent,
              PACKETS
              ));
    if (finish.grant != start.grant || finish.release_drops != start.release_drops)
      tb_fail("calibration: frames were dropped with no step");
  endtask

  // ONE ROUND
  // Symbol n carries a section of PRBS PRBs on each layer, two packets each. Radio RX sends it
  // from the strobe that ends it, and the MAC holds the first frame that comes (first beat, then
  // once inside), while a PPS steps time forward with N planned at an offset from that first beat.
  // Every packet of n is then sent or counted once, and what was counted shows which places held
  // the symbol's packets when the step landed.
  task automatic step_round(int r, int n, round_t plan);
    string what;
    longint strobe_cyc;
    longint n_cyc;
    longint n_first;
    longint n_last;
    longint edge_cyc;
    longint first_lo;
    longint first_hi;
    longint sec;
    int unsigned ns;
    tally_t start;
    tally_t at_count;
    tally_t finish;
    int log_start;
    int made;
    int sent;
    int counted;
    int release_drops;
    bit hit[NCASE];
    string places;
    /*verilator no_inline_task*/
    what = $sformatf("round %0d, symbol %0d, %s step", r, n, plan.passes ? "large" : "small");
    send_sections(n);
    take_tally(start);
    log_start = tb_top.u_mac.tx_log.size();

    // Plan
    strobe_cyc = cyc_of(air_of(sym_wrap(n + 1)), cyc_now());
    n_cyc = strobe_cyc + first_rel + plan.offset;
    if (n_cyc - strobe_cyc > N_AFTER_STROBE_MAX)
      tb_fail({what, ": N planned too close to the next play-out start"});
    edge_cyc = n_cyc - step_after_edge;
    n_first  = edge_cyc + step_n_min;
    n_last   = edge_cyc + step_n_max;
    pos_tod(tadd(now_at(edge_cyc), plan.passes ? BIG_STEP : SMALL_STEP), 0, sec, ns);
    tb_top.u_env.wait_cycles(strobe_cyc - HOLD_LEAD - cyc_now());
    gfh_dpi_ul_step(n_cyc);

    // Stall and step
    fork
      hold_first_frame(first_lo, first_hi);
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
      begin
        @(posedge tb_top.pps);
        gfh_dpi_ul_time(int'(ref_pos));
      end
    join
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});
    what = $sformatf("%s, N %0d cycles from the first beat (planned %0d)", what, n_cyc - first_lo,
                     plan.offset);
    if (first_lo - strobe_cyc > first_rel + FIRST_SPREAD ||
        first_lo - strobe_cyc < first_rel - FIRST_SPREAD)
      tb_fail($sformatf(
              "%s: first beat %0d cycles after the strobe, calibration %0d",
              what,
              first_lo - strobe_cyc,
              first_rel
              ));

    // Counters from N + 1,500 and once every frame is out
    tb_top.u_env.wait_cycles(n_cyc + COUNT_AFTER - cyc_now());
    take_tally(at_count);
    tb_top.u_env.wait_cycles(n_cyc + SETTLE - cyc_now());
    take_tally(finish);
    if (finish.step_discard != at_count.step_discard)
      tb_fail($sformatf(
              "%s: STEP_DISCARD went from %0d at N + %0d to %0d",
              what,
              at_count.step_discard,
              COUNT_AFTER,
              finish.step_discard
              ));

    // Every packet of n sent once or counted once
    made = model_packets_of(n);
    if (made != PACKETS) tb_fail($sformatf("%s: the model made %0d packets", what, made));
    sent = 0;
    hit  = '{default: 0};
    for (int i = log_start; i < tb_top.u_mac.tx_log.size(); i++) begin
      tx_record_t rec;
      rec = tb_top.u_mac.tx_log[i];
      if (packet_sym(rec.stream, rec.index) != n)
        tb_fail($sformatf("%s: a frame of symbol %0d left", what, packet_sym(rec.stream, rec.index)
                ));
      if (!rec.flushed) tb_fail($sformatf("%s: a packet the step did not flush", what));
      sent++;
      if (rec.first_hi < n_first && rec.done_cyc >= n_first) hit[CASE_PORT] = 1;
      if (plan.passes && rec.first_lo >= n_first) hit[CASE_PORT] = 1;
      if (plan.passes && rec.first_lo >= n_last + UL_STEP_R)
        tb_fail($sformatf(
                "%s: stream %0d packet %0d was released after the step", what, rec.stream, rec.index
                ));
      if (!plan.passes && rec.first_lo >= n_last + UL_STEP_R) hit[CASE_STORE] = 1;
      if (tdiff(longint'(now_at(rec.done_cyc)), rec.deadline) > 0) old_time_frames++;
    end
    counted = int'((finish.step_discard - start.step_discard) + (finish.grant - start.grant) +
                   (finish.release_drops - start.release_drops));
    release_drops = int'(finish.release_drops - start.release_drops) - (finish.cut - start.cut);
    tb_info($sformatf(
            "%s: %0d sent, STEP_DISCARD +%0d, TX_DROP_GRANT +%0d, TX_DROP_RELEASE +%0d",
            what,
            sent,
            finish.step_discard - start.step_discard,
            finish.grant - start.grant,
            finish.release_drops - start.release_drops
            ));
    if (sent + counted != made)
      tb_fail($sformatf("%s: %0d packets, %0d sent and %0d counted", what, made, sent, counted));
    if (finish.cut != start.cut)
      tb_fail({what, ": the MAC saw a frame ended after its first beat"});
    if (finish.grant != start.grant) tb_fail({what, ": packets dropped at grant"});
    if (!plan.passes && release_drops != 0)
      tb_fail(
          $sformatf(
          "%s: %0d frames dropped at release by a step short of their deadline", what, release_drops
          ));

    // Places the packets were in when the step landed
    if (finish.step_discard > start.step_discard) hit[CASE_QUEUE] = 1;
    if (plan.passes && release_drops > 0) hit[CASE_STORE] = 1;
    for (int c = 0; c < NCASE; c++) if (hit[c]) reached[c]++;
    if (hit[plan.aim]) aimed_reached[plan.aim]++;
    places = "";
    for (int c = 0; c < NCASE; c++)
      if (hit[c]) places = {places, places == "" ? "" : ", ", case_name[c]};
    tb_info($sformatf(
            "%s: reached %s; aimed at the %s",
            what,
            places == "" ? "nothing" : places,
            case_name[plan.aim]
            ));
  endtask

  // FRAMES ACROSS A FORWARD TIME STEP
  task automatic ul_step_frames();
    int x;
    int n;
    tally_t final_tally;
    int unsent;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_500_000;
    x = 3600;
    tb_top.u_env.ul_bringup(0, PRBS, LAYERS, 9, 125000, 0, 30000, 2000, beams, x);
    tb_top.u_phy.ul_active = 0;
    tb_top.u_env.lock_before(x * 14, LOCK_LEAD);

    // N from the ports
    tb_top.u_tests_race.measure_step_latency();
    tb_top.u_tests_pop_race.measure_time_skew();
    step_after_edge = tb_top.u_tests_race.step_latency - tb_top.u_tests_pop_race.time_skew;
    step_n_min = step_after_edge - TIME_TOL;
    step_n_max = step_after_edge + TIME_TOL;
    tb_top.u_phy.ul_active = 1;
    tb_top.u_mac.tx_log_on = 1;

    calibrate(x * 14 + 2);
    foreach (rounds[r]) begin
      n = sym_wrap(sym_at(now_tb()) + 2);
      step_round(r, n, rounds[r]);
    end

    // Whole run
    take_tally(final_tally);
    unsent = 0;
    for (int s = 0; s < NSTREAM; s++) unsent += gfh_dpi_ul_packets(s) - tb_top.u_mac.tx_sent[s];
    if (longint'(unsent) != final_tally.step_discard + final_tally.grant + final_tally.release_drops)
      tb_fail($sformatf(
              "%0d packets never left, STEP_DISCARD %0d, TX_DROP_GRANT %0d, TX_DROP_RELEASE %0d",
              unsent,
              final_tally.step_discard,
              final_tally.grant,
              final_tally.release_drops
              ));
    for (int s = 0; s < NSTREAM; s++) begin
      int last_seq;
      last_seq = -1;
      foreach (tb_top.u_mac.tx_log[i]) begin
        if (tb_top.u_mac.tx_log[i].stream != s) continue;
        if (last_seq >= 0 && tb_top.u_mac.tx_log[i].seq != (last_seq + 1) % 256)
          tb_fail($sformatf(
                  "stream %0d sequence ID %0d after %0d", s, tb_top.u_mac.tx_log[i].seq, last_seq));
        last_seq = tb_top.u_mac.tx_log[i].seq;
      end
    end
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
    tb_info($sformatf(
            "places reached (rounds): scheduler %0d, store %0d, port %0d; aimed and reached: %0d, %0d, %0d; %0d frames in time only before their step",
            reached[CASE_QUEUE],
            reached[CASE_STORE],
            reached[CASE_PORT],
            aimed_reached[CASE_QUEUE],
            aimed_reached[CASE_STORE],
            aimed_reached[CASE_PORT],
            old_time_frames
            ));
    for (int c = 0; c < NCASE; c++)
      if (aimed_reached[c] == 0)
        tb_fail($sformatf("no round that aimed at the %s reached it", case_name[c]));
    if (old_time_frames == 0) tb_fail("no frame needed the time before its step");
  endtask

endmodule
