`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_capture_step;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int MARGIN = 1229;  // 2 us
  localparam int SENT_WAIT = 6000;  // a round's packets have left this long after the first beat

  // FIRST BEAT AGAINST A STEP
  // At the largest open a section of symbol 0 of the next slot opens at the strobe that ends
  // symbol 0, because that symbol is 22,240 cycles long, so every round takes symbol 0. A later
  // symbol would leave its next-slot sections less than 4,000 cycles before its first beat.
  // Play-out starts 15,360 cycles before air time, so no DL packet is open from a strobe until
  // 6,560 cycles after it, and a forward step of about a slot there meets no play-out.
  localparam int BEAT_PLAYOUT_NS = 25000;
  localparam int BEAT_PRBS = 24;
  localparam int BEAT_LAYERS = 2;
  localparam int BEAT_LOCK_LEAD = 14960;  // lock 400 cycles after the play-out start of a symbol
  localparam int SECT_QUEUE_AFTER = 2;  // next-slot sections queued after the strobe
  localparam int SECT_LAST_MIN = 8;  // and their last MAC beat within these cycles of it
  localparam int SECT_LAST_MAX = 80;
  // First beat after the strobe that ends its symbol, so that the sections queued at the strobe
  // have been in the table for the specification's 4,000 cycles
  localparam int FIRST_AFTER = 4090;
  localparam int OFFSET_MIN = -6;
  localparam int OFFSET_MAX = 2;
  localparam int EDGE_LEAD = 200;  // planning ahead of the PPS edge
  localparam int BEAT_SECT_ID = 300;

  // UNFIT SECTIONS AND A CARRIER CHANGE AFTER A STEP
  localparam int UNFIT_SYM = 2;  // first of the two symbols of slot y with sections
  localparam int UNFIT_LEAD = 40000;  // lock, before air(y)
  localparam int STEP_AFTER = 1500;  // PPS edge after the first beat of symbol UNFIT_SYM + 1
  localparam int LAND_AFTER = 1000;  // the step lands this long after air of symbol 12 of y - 2
  localparam int NEW_PRBS = 100;
  localparam int NEW_LAYERS = 2;
  localparam int NEW_WIDTH = 12;
  localparam int RESEND_SYM = 6;  // symbol of slot y whose sections are sent after the step

  int beams[NLAYER] = first_layers('{21, 22, 23, 24});
  bit pps_step;

  // COMMON STEPS
  task automatic wait_after(longint pos);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), pos) < 0) tb_top.u_env.wait_now(pos);
  endtask

  // Model packets of a stream that neither left nor were flushed
  function automatic int unsent_unflushed(int stream);
    int total;
    int sym;
    int section;
    int start;
    int num;
    int width;
    int dl;
    /*verilator no_inline_task*/
    total = tb_top.u_mac.tx_skipped[stream];
    for (int k = tb_top.u_mac.tx_next_index[stream]; k < gfh_dpi_ul_packets(stream); k++)
    if (gfh_dpi_ul_packet_info(stream, k, sym, section, start, num, width, dl) == 0) total++;
    return total;
  endfunction

  // Packets of one symbol in the model, and how many of them a step flushed
  task automatic model_packets(input int sym_idx, output int made, output int flushed);
    int sym;
    int section;
    int start;
    int num;
    int width;
    int dl;
    int info;
    /*verilator no_inline_task*/
    made = 0;
    flushed = 0;
    for (int s = 0; s < NSTREAM; s++) begin
      for (int k = 0; k < gfh_dpi_ul_packets(s); k++) begin
        info = gfh_dpi_ul_packet_info(s, k, sym, section, start, num, width, dl);
        if (sym != sym_idx) continue;
        made++;
        if (info == 1) flushed++;
      end
    end
  endtask

  // UL_SYM_DISCARD, STEP_DISCARD and every stream's drops against the model; returns the faults
  task automatic compare_ul_counts(output string wrong);
    longint value;
    longint drops;
    int model_drops;
    /*verilator no_inline_task*/
    wrong = "";
    tb_top.u_env.counter(C_UL_SYM_DISCARD, value);
    if (value != longint'(gfh_dpi_counter(C_UL_SYM_DISCARD)))
      wrong = {wrong, $sformatf(" UL_SYM_DISCARD %0d, model %0d;", value,
                                gfh_dpi_counter(C_UL_SYM_DISCARD))};
    tb_top.u_env.counter(C_STEP_DISCARD, value);
    if (value != longint'(tb_top.u_tests_ul.flushed_unsent()))
      wrong = {wrong, $sformatf(" STEP_DISCARD %0d, model's flushed packets never sent %0d;", value,
                                tb_top.u_tests_ul.flushed_unsent())};
    for (int s = 0; s < NSTREAM; s++) begin
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, drops);
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, value);
      model_drops = int'(gfh_dpi_counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT));
      if (drops != longint'(model_drops) || value != 0 || unsent_unflushed(s) != 0)
        wrong = {
          wrong,
          $sformatf(
              " stream %0d TX_DROP_GRANT %0d and TX_DROP_RELEASE %0d, model %0d drops and %0d packets never sent;",
              s,
              drops,
              value,
              model_drops,
              unsent_unflushed(s)
          )
        };
    end
  endtask

  // Block counters and the model's figures that a round changes
  task automatic take_tally(output ul_tally_t tally);
    longint value;
    /*verilator no_inline_task*/
    tb_top.u_env.counter(C_UL_SYM_DISCARD, tally.sym_discard);
    tb_top.u_env.counter(C_STEP_DISCARD, tally.step_discard);
    tally.drops = 0;
    tally.model_drops = 0;
    for (int s = 0; s < NSTREAM; s++) begin
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, value);
      tally.drops += value;
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, value);
      tally.drops += value;
      tally.model_drops += int'(gfh_dpi_counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT)) +
          unsent_unflushed(s);
    end
    tally.model_sym_discard = int'(gfh_dpi_counter(C_UL_SYM_DISCARD));
    tally.model_flushed_unsent = tb_top.u_tests_ul.flushed_unsent();
  endtask

  // Changes in a round, block against model
  function automatic string tally_wrong(ul_tally_t first, ul_tally_t last);
    string wrong;
    /*verilator no_inline_task*/
    wrong = "";
    if (last.sym_discard - first.sym_discard !=
        longint'(last.model_sym_discard - first.model_sym_discard))
      wrong = {wrong, $sformatf(" UL_SYM_DISCARD +%0d, model +%0d;",
                                last.sym_discard - first.sym_discard,
                                last.model_sym_discard - first.model_sym_discard)};
    if (last.step_discard - first.step_discard !=
        longint'(last.model_flushed_unsent - first.model_flushed_unsent))
      wrong = {wrong, $sformatf(" STEP_DISCARD +%0d, model +%0d flushed packets that never left;",
                                last.step_discard - first.step_discard,
                                last.model_flushed_unsent - first.model_flushed_unsent)};
    if (last.drops - first.drops != longint'(last.model_drops - first.model_drops))
      wrong = {wrong, $sformatf(" TX_DROP_GRANT and TX_DROP_RELEASE +%0d, model +%0d;",
                                last.drops - first.drops,
                                last.model_drops - first.model_drops)};
    return wrong;
  endfunction

  // Waits until every packet the model made has left or was flushed
  task automatic wait_packets_out(longint limit_cyc, string what);
    bit done;
    /*verilator no_inline_task*/
    do begin
      done = 1;
      for (int s = 0; s < NSTREAM; s++) if (unsent_unflushed(s) != 0) done = 0;
      if (done) break;
      if (cyc_now() > limit_cyc) tb_fail({what, ": model packets still waiting to leave"});
      tb_top.u_env.wait_cycles(100);
    end while (1);
  endtask

  // FIRST BEAT AGAINST A STEP, ONE ROUND
  // Sections of symbol k of slot s and of symbol k of slot s + 1 are accepted, the second right
  // after the strobe that ends symbol k of s. Radio RX sends symbol k of s with its first beat
  // FIRST_AFTER cycles after that strobe, and a PPS steps time forward, planned so that the first
  // beat comes offset cycles after N, the first cycle of the stepped time, and "now" in N is the
  // air time of symbol k + 1 of s + 1. The strobe that ends symbol k of s + 1 therefore comes in
  // N, and a first beat in N or later, which has the same symbol number, is mapped to that symbol.
  // The measured step latency is N less the PPS edge plus the skew of TIME_CYCLE, which is also
  // how far "now" in N is past the position loaded. The model learns N before the first beat and
  // judges the beat against it.
  task automatic beat_round(int s, int k, int offset, output string wrong);
    int n;
    int mapped;
    int made;
    int flushed;
    int frames_before;
    ul_tally_t first;
    ul_tally_t last;
    longint strobe_cyc;
    longint open_cyc;
    longint first_cyc;
    longint step_cyc;
    longint edge_cyc;
    longint sec;
    int unsigned ns;
    rx_frame next_sections[$];
    string what;
    /*verilator no_inline_task*/
    what = $sformatf("slot %0d symbol %0d, first beat at N%0s%0d", s, k, offset < 0 ? "" : "+",
                     offset);
    n = s * 14 + k;
    wait_after(tadd(air_of(n), P - int'(ns2cyc(ul_open_ns)) + MARGIN));
    for (int l = 0; l < BEAT_LAYERS; l++)
      tb_top.u_env.send_cplane(M_UL, 0, l, s, k, 1, BEAT_SECT_ID + l, 0, BEAT_PRBS, beams[l]);
    for (int l = 0; l < BEAT_LAYERS; l++)
      next_sections.push_back(tb_top.u_env.cplane_frame(M_UL, 0, l, s + 1, k, 1,
                                                        BEAT_SECT_ID + 10 + l, 0, BEAT_PRBS,
                                                        beams[l]));

    // Sections of s + 1 from the strobe that ends symbol k, when their window opens
    strobe_cyc = cyc_of(air_of(n + 1), cyc_now());
    open_cyc = cyc_of(tadd(air_of(n + 14), P - int'(ns2cyc(ul_open_ns))), cyc_now());
    if (open_cyc != strobe_cyc)
      tb_fail($sformatf("%s: sections of slot %0d open %0d cycles after the strobe", what, s + 1,
                        open_cyc - strobe_cyc));
    tb_top.u_env.wait_cycles(strobe_cyc + SECT_QUEUE_AFTER - cyc_now());
    foreach (next_sections[i]) tb_top.u_mac.send(next_sections[i]);

    // Step and first beat
    first_cyc = strobe_cyc + FIRST_AFTER;
    step_cyc = first_cyc - offset;
    edge_cyc = step_cyc - tb_top.u_tests_race.step_latency + tb_top.u_tests_pop_race.time_skew;
    if (edge_cyc < cyc_now() + EDGE_LEAD) tb_fail({what, ": the PPS edge is planned too soon"});
    mapped = offset >= 0 ? n + 14 : n;
    pos_tod(tadd(air_of(n + 15), P - tb_top.u_tests_race.step_latency), 0, sec, ns);
    frames_before = tb_top.u_mac.tx_frames;
    take_tally(first);
    gfh_dpi_ul_step(step_cyc);
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
      tb_top.u_phy.send_symbol(n, first_cyc - tb_top.u_phy.ul_latency, mapped);
    join
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});
    foreach (next_sections[i])
      if (next_sections[i].last_cyc < strobe_cyc + SECT_LAST_MIN ||
          next_sections[i].last_cyc > strobe_cyc + SECT_LAST_MAX)
        tb_fail($sformatf("%s: a section of slot %0d came %0d cycles after the strobe", what,
                          s + 1, next_sections[i].last_cyc - strobe_cyc));
    wait_packets_out(first_cyc + 4 * SENT_WAIT, what);
    tb_top.u_env.wait_cycles(first_cyc + SENT_WAIT - cyc_now());

    // The model's fate of the packet, by the rule of the specification
    model_packets(mapped, made, flushed);
    if (offset <= -4 && !(made > 0 && flushed == made))
      tb_fail($sformatf("%s: the model made %0d packets and flushed %0d", what, made, flushed));
    take_tally(last);
    if (offset >= -3 && offset <= -1 &&
        !(made == 0 && last.model_sym_discard == first.model_sym_discard + 1))
      tb_fail($sformatf("%s: the model did not discard the packet", what));
    if (offset >= 0 && !(made > 0 && flushed == 0))
      tb_fail($sformatf("%s: the model made %0d packets of slot %0d", what, made, s + 1));

    // The block against the model
    wrong = tally_wrong(first, last);
    if (tb_top.u_mac.tx_frames - frames_before != made - flushed)
      wrong = {
        wrong,
        $sformatf(
            " %0d frames left, the model sent %0d;", tb_top.u_mac.tx_frames - frames_before,
            made - flushed)
      };
    tb_info($sformatf("%s: model %0d packets, %0d flushed, %0d discarded, block sent %0d%s", what,
                      made, flushed, last.model_sym_discard - first.model_sym_discard,
                      tb_top.u_mac.tx_frames - frames_before, wrong == "" ? "" : {", wrong:", wrong}
                      ));
    if (wrong != "") wrong = {what, ":", wrong};
  endtask

  // Carrier 0 alone, so that no second packet follows in the symbol period. The step latency is
  // measured while no DL symbol plays, and radio RX then sends only until symbol 0 of slot x has
  // been captured, for the UL commit.
  task automatic ul_step_first_beat();
    int x;
    int s;
    string wrong;
    string failures;
    /*verilator no_inline_task*/
    watchdog_cycles = 4_000_000;
    x = 1500;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, BEAT_PRBS, BEAT_LAYERS, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, BEAT_PLAYOUT_NS);
    tb_top.u_env.cfg_win_ul(UL_OPEN_MAX_NS, 0, 30000, 2000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int l = 0; l < BEAT_LAYERS; l++) tb_top.u_env.weight_row_random(M_UL, 0, beams[l]);
    tb_top.u_env.commit(M_UL, x);
    tb_top.u_phy.ul_active = 0;
    tb_top.u_env.lock_before(x * 14, BEAT_LOCK_LEAD);
    tb_top.u_tests_race.measure_step_latency();
    tb_top.u_tests_pop_race.measure_time_skew();
    tb_top.u_mac.rx_wire_pacing = 0;
    tb_top.u_phy.ul_active = 1;
    while (tb_top.u_phy.ul_last_captured != x * 14) begin
      if (tdiff(now_tb(), air_of(x * 14 + 2)) > 0) tb_fail("symbol 0 of the first slot not sent");
      tb_top.u_env.wait_cycles(100);
    end
    tb_top.u_phy.ul_active = 0;
    if (gfh_dpi_commit_pending(M_UL) != 0) tb_fail("UL commit not applied at the first slot");

    // One round per offset. A round leaves time in symbol 1 of slot s + 1, so the next takes
    // the slot after it.
    failures = "";
    s = x + 1;
    for (int offset = OFFSET_MIN; offset <= OFFSET_MAX; offset++) begin
      beat_round(s, 0, offset, wrong);
      if (wrong != "") failures = {failures, "\n  ", wrong};
      s += 2;
    end
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    if (failures != "") tb_fail({"the block differs from the model:", failures});
  endtask

  // UNFIT SECTIONS, ONE ROUND
  // Sections of symbols UNFIT_SYM and UNFIT_SYM + 1 of slot y cover every PRB of every layer, and
  // the first of the two symbols leaves whole. The capture of the second takes its configuration,
  // and a PPS then steps time back into symbol 12 of slot y - 2, where a CAR_CFG0 write gives slot
  // y new_prb PRBs (0 disables the carrier), new_layers layers and NEW_WIDTH bits. That capture
  // keeps what it took: every one of its sections fits, so none is counted in TX_DROP_GRANT, its
  // packets that had left carry the old width and the rest count in STEP_DISCARD. The step has
  // taken slot y out of the UL table, so the carrier-symbols of y captured when time comes back
  // take the new configuration and find none of the old sections. Sections of symbol RESEND_SYM
  // of y sent again are judged against the new configuration: [0, 40) on each layer, one past the
  // new PRBs and one at the old width.
  task automatic unfit_round(int y, int new_prb, int new_layers);
    int n;
    int made;
    int flushed;
    int flushed_before;
    int expected;
    int old_prb;
    int old_layers;
    int old_width;
    longint first_cyc;
    longint edge_cyc;
    longint sec;
    int unsigned ns;
    string what;
    string wrong;
    /*verilator no_inline_task*/
    what = $sformatf("slot %0d to %0d PRBs and %0d layers", y, new_prb, new_layers);
    n = y * 14 + UNFIT_SYM;
    old_prb = car_at(0, y).prb;
    old_layers = car_at(0, y).layers;
    old_width = car_at(0, y).width;
    tb_top.u_tests_ul.wait_ul_open(n);
    for (int l = 0; l < old_layers; l++)
      for (int p = 0; p < old_prb; p += 100)
        tb_top.u_env.send_cplane(M_UL, 0, l, y, UNFIT_SYM, 2, 10 * l + p / 100, p,
                                 old_prb - p < 100 ? old_prb - p : 100, beams[l]);

    // Capture of symbol UNFIT_SYM + 1 starts, then the step back and the write
    wait_after(tadd(air_of(n + 2), P - EDGE_LEAD));
    model_packets(n, made, flushed);
    if (made == 0 || flushed != 0 || tb_top.u_phy.ul_last_captured != n)
      tb_fail({what, ": the first symbol was not captured whole"});
    first_cyc = cyc_of(air_of(n + 2), cyc_now()) + tb_top.u_phy.ul_latency;
    edge_cyc  = first_cyc + STEP_AFTER;
    flushed_before = tb_top.u_tests_ul.flushed_unsent();
    pos_tod(tadd(air_of((y - 2) * 14 + 12), LAND_AFTER), 0, sec, ns);
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
      begin
        @(posedge tb_top.pps);
        gfh_dpi_ul_time(int'(ref_pos));
        model_packets(n + 1, made, flushed);
        if (made == 0) tb_fail({what, ": the capture of the second symbol had not started"});
      end
    join
    if (!pps_step) tb_fail({what, ": backward step not seen by the testbench"});
    tb_top.u_env.cfg_carrier(0, new_prb, new_layers, NEW_WIDTH);
    if (slot_of_sym(sym_at(now_tb())) != y - 2) tb_fail({what, ": CAR_CFG0 not written in y - 2"});
    model_packets(n + 1, made, flushed);
    flushed = tb_top.u_tests_ul.flushed_unsent() - flushed_before;
    tb_info($sformatf("%s: second symbol %0d packets, %0d flushed and not sent", what, made,
                      flushed));
    if (flushed == 0 || flushed == made)
      tb_fail({what, ": the step did not come while the second symbol's packets were leaving"});

    // Sections of y again, against the new configuration
    tb_top.u_tests_ul.wait_ul_open(y * 14 + RESEND_SYM);
    for (int l = 0; l < NLAYER; l++)
      tb_top.u_env.send_cplane(M_UL, 0, l, y, RESEND_SYM, 1, 50 + l, 0, 40, beams[l]);
    tb_top.u_env.send_cplane(M_UL, 0, 0, y, RESEND_SYM, 1, 54, 40, old_prb - 40, beams[0]);
    tb_top.u_env.send_cplane(M_UL, 0, 1, y, RESEND_SYM, 1, 55, 60, 10, beams[1], 0, old_width);
    tb_top.u_tests_ul.finish(y * 14 + RESEND_SYM);
    compare_ul_counts(wrong);
    if (wrong != "") tb_fail({what, ":", wrong});
    model_packets(y * 14 + RESEND_SYM, made, flushed);
    expected = new_prb == 0 ? 0 : new_layers;
    if (made != expected)
      tb_fail($sformatf("%s: the sections sent again made %0d packets in the model, expected %0d",
                        what, made, expected));
    for (int k = UNFIT_SYM + 2; k < RESEND_SYM; k++) begin
      model_packets(y * 14 + k, made, flushed);
      if (made != 0) tb_fail($sformatf("%s: symbol %0d made %0d packets", what, k, made));
    end
  endtask

  // Carrier 0 at 273 PRBs, 4 layers and 9 bits. The first round cuts a slot to 100 PRBs, 2 layers
  // and 12 bits, the second disables the carrier for a later slot. No sequence of port events lets
  // a section meet a capture whose configuration it does not fit, so the model's drop of such
  // sections is checked by the model self-check only.
  task automatic ul_unfit_drop();
    int y;
    /*verilator no_inline_task*/
    watchdog_cycles = 3_000_000;
    y = 2900;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 273, NLAYER, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 0, 30000, 2000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    foreach (beams[l]) tb_top.u_env.weight_row_random(M_UL, 0, beams[l]);
    tb_top.u_env.commit(M_UL, y);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(y * 14, UNFIT_LEAD);
    unfit_round(y, NEW_PRBS, NEW_LAYERS);
    unfit_round(y + 3, 0, NEW_LAYERS);
  endtask

endmodule
