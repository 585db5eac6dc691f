`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_sect_timing;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LEAD = 92160;  // 150 us
  localparam int MARGIN = 1229;  // 2 us
  localparam int DL_BEAM = 310;
  localparam int UL_BEAM = 311;

  // Full record queue among other lanes: one DL stream is flooded with full-band sections that
  // overlap an accepted one, and frames of other streams and planes are mixed into the flood.
  // The table takes such a section in about the time of 1.3 of these frames, so the queue fills
  // after some 550 of them. From then on the other lanes' frames come among the flood frames, at a
  // rate that keeps the queue about full.
  localparam int MIX_FROM = 560;  // flood frames before the first frame of another lane
  localparam int MIX_EVERY = 8;  // then one frame of another lane after this many flood frames
  localparam int FLOOD = MIX_FROM + 100 * MIX_EVERY;
  localparam int LANE_SECTIONS = 50;  // DL layer 1, one symbol and 5 PRBs each
  localparam int LANE_PRBS = 5;
  localparam int UL_SECTIONS = 20;  // UL layer 1, one symbol and 6 PRBs each
  localparam int UL_PRBS = 6;
  localparam int UPLANE_CHUNK = 10;
  localparam int UPLANE_PRBS = 150;  // layer 1 U-plane, partly outside its sections
  localparam int DRAIN = 8000;

  // Play-out head against a queued DL section: a 14-symbol section of BUSY_PRBS PRBs, FILLERS
  // one-PRB sections above it from OVERLAP_SYM to symbol 13, a one-symbol section on OVERLAP_SYM
  // that overlaps the first and the target on HEAD_SYM over the PRBs above, back to back for slot
  // x. The fillers keep the stream busy past the hold of the step, and their first symbol is the
  // last whose window is open when they arrive. A forward step passes over symbol 0 and makes
  // HEAD_SYM the head, which starts at its play-out start S.
  localparam int PRB = 273;
  localparam int BUSY_PRBS = 200;
  localparam int TARGET_PRBS = PRB - BUSY_PRBS;
  localparam int HEAD_SYM = 1;
  localparam int OVERLAP_SYM = 2;
  localparam int HEAD_BEAM = 17;  // committed by the setup of the step-head tests
  localparam int HEAD_ROUND_LEAD = 68000;  // forward step of a round, before air(x)
  localparam int HEAD_SEND_LEAD = 31000;  // U-plane then C-plane, before air(x)
  localparam int FILLERS = 60;
  localparam int HEAD_EDGE_AFTER = 900;  // PPS edge after the C-plane frames are queued
  // A target's last MAC beat comes at least this long before the edge, so its arrival time is
  // taken before the step.
  localparam int ARRIVAL_GUARD = 20;
  // With no old symbol, D is at most N + 40 and the hold after a step ends at most 400 cycles
  // after D. The target must become due after that, and S must follow it.
  localparam int HOLD_END = 440;
  localparam int CAL_S_AFTER_N = 3000;  // calibration round: S this long after N
  localparam int RISE_WAIT = 8000;
  localparam int OFFSET_MIN = -3;
  localparam int OFFSET_MAX = 4;
  localparam int EXTRA_ROUNDS = 4;
  localparam int FAR_LATE = 60;  // a last round with the target due this long after S

  int take_rel = -1;  // target due to leave its queue, after the first C-plane frame is queued
  int last_rel = -1;  // target's last MAC beat, after the first C-plane frame is queued
  int first_beat_lat = -1;  // head start to its first radio TX beat, from the calibration round
  int s_error = 0;  // S less its plan, from the last round; the next plan takes it off
  int rounds_at[int];

  // COUNTERS
  // Every counter the model predicts but two, read through APB and compared
  task automatic check_model_except(int skip_a, int skip_b, string where);
    longint value;
    string  wrong;
    /*verilator no_inline_task*/
    wrong = "";
    for (int i = 0; i < NCNT; i++) begin
      if (gfh_dpi_counter_known(i) == 0 || i == skip_a || i == skip_b) continue;
      tb_top.u_env.counter(i, value);
      if (value != longint'(gfh_dpi_counter(i)))
        wrong = {wrong, $sformatf(" counter %0d is %0d, model %0d;", i, value, gfh_dpi_counter(i))};
    end
    if (wrong != "") tb_fail({where, ":", wrong});
  endtask

  // FULL RECORD QUEUE AMONG OTHER LANES
  // Carrier 0 at 273 PRBs and 2 layers. Layer 0 gets a full-band 14-symbol section and then FLOOD
  // sections over the same PRBs and symbols, back to back with no idle cycle, which fill its record
  // queue. Once it is full, a frame of another lane follows every MIX_EVERY flood frames: a DL
  // section of layer 1, a UL section of layer 1 or DL U-plane of layer 1. A section that finds its
  // queue full is dropped and counted, never held, so the other lanes and the ingress go on. Every
  // flood section is counted once, as a C-plane drop or an overlap, and every section of another
  // lane is taken. Once the flood has drained, a section of layer 0 is accepted and plays.
  task automatic sect_queue_full_lanes();
    int slot;
    int first;
    int lane;
    int ul_next;
    int up_next;
    int mixed;
    longint drops;
    longint overlaps;
    longint value;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_000_000;
    slot = 4400;
    first = slot * 14 + 1;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, PRB, 2, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 40000, 30000, 1000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    tb_top.u_env.weight_row_random(M_DL, 0, DL_BEAM);
    tb_top.u_env.weight_row_random(M_DL, 0, DL_BEAM + 2);
    tb_top.u_env.weight_row_random(M_UL, 0, UL_BEAM);
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);
    tb_top.u_tests_dl.wait_open(first);
    tb_top.u_mac.rx_wire_pacing = 0;

    // The held section, then the flood with the other lanes mixed in
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot, 0, 14, 1, 0, PRB, DL_BEAM);
    lane = 0;
    ul_next = 0;
    up_next = 0;
    mixed = 0;
    for (int k = 0; k < FLOOD; k++) begin
      tb_top.u_env.send_cplane(M_DL, 0, 0, slot, 0, 14, 2 + k, 0, PRB, DL_BEAM);
      if (k < MIX_FROM || k % MIX_EVERY != MIX_EVERY - 1) continue;

      // The three other lanes in turn, skipping one that has sent all of its frames
      for (int tries = 0; tries < 3; tries++) begin
        int kind;
        kind = (mixed + tries) % 3;
        if (kind == 0 && lane < LANE_SECTIONS) begin
          tb_top.u_env.send_cplane(M_DL, 0, 1, slot, lane % 2, 1, 100 + lane,
                                   LANE_PRBS * (lane / 2), LANE_PRBS, DL_BEAM + 2);
          lane++;
          break;
        end
        if (kind == 1 && ul_next < UL_SECTIONS) begin
          tb_top.u_env.send_cplane(M_UL, 0, 1, slot, 1, 1, 200 + ul_next, UL_PRBS * ul_next,
                                   UL_PRBS, UL_BEAM);
          ul_next++;
          break;
        end
        if (kind == 2 && up_next < 2 * UPLANE_PRBS / UPLANE_CHUNK) begin
          tb_top.u_env.send_uplane(0, 1, slot * 14 + up_next % 2, UPLANE_CHUNK * (up_next / 2),
                                   UPLANE_CHUNK);
          up_next++;
          break;
        end
      end
      mixed++;
    end
    if (lane != LANE_SECTIONS || ul_next != UL_SECTIONS || up_next != 2 * UPLANE_PRBS / UPLANE_CHUNK)
      tb_fail("the flood was too short to carry every frame of the other lanes");
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.wait_cycles(DRAIN);

    // Each flood section counted once, and some of them at the full queue
    tb_top.u_env.counter(C_CPLANE_DROP, drops);
    tb_top.u_env.counter(C_DL_REJ_OVERLAP, overlaps);
    tb_info($sformatf("%0d flood sections dropped at the full queue, %0d rejected as overlaps",
                      drops, overlaps));
    if (drops == 0) tb_fail("the record queue of layer 0 never filled");
    if (drops + overlaps != FLOOD)
      tb_fail($sformatf("%0d dropped and %0d overlapping of %0d flood sections", drops, overlaps,
                        FLOOD));
    if (longint'(gfh_dpi_counter(C_DL_REJ_OVERLAP)) != FLOOD)
      tb_fail("the model does not count every flood section as an overlap");
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop during the flood");
    tb_top.u_env.expect_counter(C_UL_CPLANE_DROP, 0, "UL C-plane drop during the flood");
    check_model_except(C_CPLANE_DROP, C_DL_REJ_OVERLAP, "after the flood");

    // Symbols 0 and 1 play layer 1 exactly, and layer 0's section counts missing in every symbol
    tb_top.u_env.wait_played(slot * 14 + 13);
    if (tb_top.u_phy.dl_nonzero_packets < 2) tb_fail("the slot played no signal");
    tb_top.u_env.counter(C_DL_STREAM + CD_MISSING, value);
    if (value != 14 * PRB)
      tb_fail($sformatf("stream 0 missing %0d PRBs, expected %0d", value, 14 * PRB));

    // The drained queue takes a section again, which plays
    tb_top.u_tests_dl.wait_open((slot + 1) * 14);
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot + 1, 0, 1, 900, 0, PRB, DL_BEAM);
    tb_top.u_tests_dl.send_symbol((slot + 1) * 14, 1, PRB, 91);
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.wait_played((slot + 1) * 14);

    // Layer 1's UL sections left long before, exact by the MAC scoreboard, and nothing dropped
    if (tb_top.u_mac.tx_frames != gfh_dpi_ul_packets(1) || tb_top.u_mac.tx_next_index[1] !=
        gfh_dpi_ul_packets(1))
      tb_fail($sformatf("%0d UL frames left and %0d were matched, the model made %0d packets",
                        tb_top.u_mac.tx_frames, tb_top.u_mac.tx_next_index[1],
                        gfh_dpi_ul_packets(1)));
    for (int s = 0; s < NSTREAM; s++) begin
      tb_top.u_env.expect_counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, 0, "UL drop at grant");
      tb_top.u_env.expect_counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, 0,
                                  "UL drop at release");
    end
    if (gfh_dpi_ul_packets(1) != UL_SECTIONS)
      tb_fail($sformatf("the model made %0d packets of layer 1, expected %0d",
                        gfh_dpi_ul_packets(1), UL_SECTIONS));
    check_model_except(C_CPLANE_DROP, C_DL_REJ_OVERLAP, "end of test");
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
  endtask

  // PLAY-OUT HEAD AGAINST A QUEUED DL SECTION
  // Exact "now" of the block after a step, from one TIME_CYCLE read, which returns "now" of the
  // cycle before its PREADY
  task automatic dut_time(output longint at_cyc, output longint at_pos);
    logic [31:0] value;
    bit err;
    longint ready_cyc;
    /*verilator no_inline_task*/
    if (tb_top.u_apb.busy) tb_fail("APB busy at the TIME_CYCLE read");
    tb_top.u_apb.access_here(1'b0, A_TIME_CYCLE, '0, 4'h0, value, err);
    ready_cyc = cyc_now() - 1;
    if (err) tb_fail("TIME_CYCLE read ended with PSLVERR");
    at_cyc = ready_cyc - 1;
    at_pos = longint'(value[30:0]);
  endtask

  // Offsets still to be run, nearest the rule's edge first
  function automatic int next_offset();
    /*verilator no_inline_task*/
    for (int d = 0; d <= 2 * (OFFSET_MAX - OFFSET_MIN); d++) begin
      int offset;
      offset = 2 + ((d % 2 == 0) ? d / 2 : -(d + 1) / 2);
      if (offset < OFFSET_MIN || offset > OFFSET_MAX) continue;
      if (!rounds_at.exists(offset)) return offset;
    end
    return OFFSET_MAX + 1;
  endfunction

  // One round in slot x. The U-plane of the busy section's PRBs in HEAD_SYM is sent first, then
  // the three C-plane frames on the phase grid, and the PPS edge comes HEAD_EDGE_AFTER cycles
  // later in every round, so the target is due in the same cycle after the frames. The step lands
  // so that S, 4 cycles after "now" reaches the play-out start of HEAD_SYM, falls offset cycles
  // before the target is due (T - S = offset), or CAL_S_AFTER_N after N in the calibration round.
  // A target with S <= T - 2 is rejected late, any other is accepted and, with no U-plane, counts
  // its PRBs in MISSING. The calibration round gives T for the others. S is taken from a
  // TIME_CYCLE read after the step, and T from the o_irq rise of the overlap.
  task automatic head_round(int x, int offset, bit calibrate, output int seen);
    string what;
    longint air_x;
    longint start_pos;
    longint push_cyc;
    longint edge_cyc;
    longint n_cyc;
    longint s_plan;
    longint land;
    longint take_cyc;
    longint at_cyc;
    longint at_pos;
    longint s_cyc;
    longint limit_cyc;
    longint sec;
    int unsigned ns;
    int index;
    int played_busy;
    int played_target;
    bit rejected;
    bit expect_reject;
    longint expected_missing;
    dl_counts_t opening;
    dl_counts_t closing;
    rx_frame busy[$];
    rx_frame overlap;
    rx_frame target;
    /*verilator no_inline_task*/
    what = calibrate ? $sformatf("slot %0d, calibration", x) :
        $sformatf("slot %0d, T - S planned %0d", x, offset);
    air_x = air_of(x * 14);
    start_pos = tb_top.u_tests_step_head.start_pos_of(x * 14 + HEAD_SYM);
    tb_top.u_tests_step_head.jump_to(tadd(air_x, P - HEAD_ROUND_LEAD), what);
    tb_top.u_tests_step_head.wait_after(tadd(air_x, P - HEAD_SEND_LEAD));
    tb_top.u_env.send_uplane(0, 0, x * 14 + HEAD_SYM, 0, BUSY_PRBS / 2);
    tb_top.u_env.send_uplane(0, 0, x * 14 + HEAD_SYM, BUSY_PRBS / 2, BUSY_PRBS / 2);
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.read_dl_counts(0, opening);
    tb_top.u_irq_rise.arm(what);

    busy.push_back(tb_top.u_env.cplane_frame(M_DL, 0, 0, x, 0, 14, 1, 0, BUSY_PRBS, HEAD_BEAM));
    for (int i = 0; i < FILLERS; i++)
      busy.push_back(tb_top.u_env.cplane_frame(M_DL, 0, 0, x, OVERLAP_SYM, 14 - OVERLAP_SYM,
                                               10 + i, BUSY_PRBS + i, 1, HEAD_BEAM));
    overlap = tb_top.u_env.cplane_frame(M_DL, 0, 0, x, OVERLAP_SYM, 1, 2, 0, 4, HEAD_BEAM);
    target = tb_top.u_env.cplane_frame(M_DL, 0, 0, x, HEAD_SYM, 1, 3, BUSY_PRBS, TARGET_PRBS,
                                       HEAD_BEAM);
    push_cyc = tb_top.u_tests_step_head.grid_cycle();
    edge_cyc = push_cyc + HEAD_EDGE_AFTER;
    n_cyc = edge_cyc + tb_top.u_tests_step_head.step_latency - 1;
    s_plan = calibrate ? n_cyc + CAL_S_AFTER_N : push_cyc + take_rel - offset - s_error;
    land = tadd(start_pos, P - (s_plan - 4 - edge_cyc));
    pos_tod(land, 0, sec, ns);
    fork
      tb_top.u_timing.pps(sec, ns, tb_top.u_tests_step_head.pps_step, edge_cyc);
    join_none
    tb_top.u_env.wait_cycles(push_cyc - cyc_now());
    foreach (busy[i]) tb_top.u_mac.send(busy[i]);
    tb_top.u_mac.send(overlap);
    tb_top.u_mac.send(target);

    // S from the block's time after the step, T from the overlap's rejection
    tb_top.u_env.wait_cycles(n_cyc + 20 - cyc_now());
    dut_time(at_cyc, at_pos);
    s_cyc = at_cyc + tdiff(start_pos, at_pos) + 4;
    s_error = int'(s_cyc - s_plan);
    tb_top.u_irq_rise.wait_rise(push_cyc, RISE_WAIT, what);
    take_cyc = tb_top.u_irq_rise.rise_cyc - 3;
    tb_top.u_env.read_dl_counts(0, closing);
    tb_info($sformatf(
            "%s: o_irq rose %0d cycles after the frames were queued, the target's last MAC beat %0d after, with %0d late, %0d slot and %0d overlap rejections",
            what,
            tb_top.u_irq_rise.rise_cyc - push_cyc,
            target.last_cyc - push_cyc,
            closing.rej_late - opening.rej_late,
            closing.rej_slot - opening.rej_slot,
            closing.rej_overlap - opening.rej_overlap
            ));
    if (!tb_top.u_tests_step_head.pps_step) tb_fail({what, ": step not seen by the testbench"});
    if (target.last_cyc == 0 || target.last_cyc + ARRIVAL_GUARD > edge_cyc)
      tb_fail({what, ": the target arrived too close to the step"});
    if (tdiff(start_pos, at_pos) < 0) tb_fail({what, ": the head's play-out start passed before the TIME_CYCLE read"});
    if (take_cyc < n_cyc + HOLD_END)
      tb_fail($sformatf(
              "%s: the target was due %0d cycles after N, inside the hold that follows a step",
              what,
              take_cyc - n_cyc
              ));
    if (s_cyc < n_cyc + HOLD_END + 4)
      tb_fail($sformatf("%s: S came %0d cycles after N, before the hold could end", what,
                        s_cyc - n_cyc));
    if (calibrate) begin
      take_rel = int'(take_cyc - push_cyc);
      last_rel = int'(target.last_cyc - push_cyc);
    end else if (take_cyc != push_cyc + take_rel) begin
      tb_info($sformatf("%s: the target was due %0d cycles after the frames, the calibration found %0d",
                        what, take_cyc - push_cyc, take_rel));
    end
    seen = int'(take_cyc - s_cyc);
    expect_reject = seen >= 2;

    // The slot plays out and its symbols are counted
    tb_top.u_tests_step_head.wait_after(tadd(tb_top.u_tests_step_head.start_pos_of((x + 1) * 14),
                                             1000));
    tb_top.u_env.read_dl_counts(0, closing);
    rejected = closing.rej_late != opening.rej_late;
    limit_cyc = cyc_now() - 1000;
    tb_info($sformatf(
            "%s: T - S = %0d (T %0d and S %0d cycles after N), target %s, MISSING +%0d",
            what,
            seen,
            take_cyc - n_cyc,
            s_cyc - n_cyc,
            rejected ? "rejected late" : "accepted",
            closing.missing - opening.missing
            ));

    if (tb_top.u_tests_step_head.find_packet(0, edge_cyc, limit_cyc) >= 0)
      tb_top.u_tests_step_head.round_fail(what, "symbol 0, passed over by the step, reached radio TX");
    index = tb_top.u_tests_step_head.find_packet(HEAD_SYM, edge_cyc, limit_cyc);
    played_busy = 0;
    played_target = 0;
    if (index < 0) begin
      tb_top.u_tests_step_head.round_fail(what, "the head symbol never reached radio TX");
    end else begin
      longint lat;
      played_busy = tb_top.u_tests_step_head.count_ones(
          tb_top.u_tests_step_head.packets[index].signal, 0, BUSY_PRBS);
      played_target = tb_top.u_tests_step_head.count_ones(
          tb_top.u_tests_step_head.packets[index].signal, BUSY_PRBS, TARGET_PRBS);
      lat = tb_top.u_tests_step_head.packets[index].first_cyc - s_cyc;
      if (calibrate) first_beat_lat = int'(lat);
      else if (lat != first_beat_lat)
        tb_top.u_tests_step_head.round_fail(what, $sformatf(
                                            "the head's first radio TX beat came %0d cycles after S, %0d in the calibration round",
                                            lat,
                                            first_beat_lat
                                            ));
    end
    if (rejected != expect_reject)
      tb_top.u_tests_step_head.round_fail(what, $sformatf(
                                          "the target was %s with T - S = %0d, where S <= T - 2 rejects it late and S >= T - 1 does not",
                                          rejected ? "rejected late" : "accepted",
                                          seen
                                          ));
    if (closing.rej_late - opening.rej_late > 1 || closing.rej_slot != opening.rej_slot ||
        closing.rej_overlap - opening.rej_overlap != 1)
      tb_top.u_tests_step_head.round_fail(what, $sformatf(
                                          "%0d late, %0d slot and %0d overlap rejections, expected at most one late and one overlap",
                                          closing.rej_late - opening.rej_late,
                                          closing.rej_slot - opening.rej_slot,
                                          closing.rej_overlap - opening.rej_overlap
                                          ));
    if (played_busy != BUSY_PRBS || played_target != 0)
      tb_top.u_tests_step_head.round_fail(what, $sformatf(
                                          "the head played %0d of the busy section's %0d PRBs and %0d PRBs above it, with no U-plane there",
                                          played_busy,
                                          BUSY_PRBS,
                                          played_target
                                          ));
    // Symbol 0 passed over and symbols 2 to 13 without U-plane count the busy sections, and an
    // accepted target counts all of its PRBs, played as zero or not
    expected_missing = 13 * BUSY_PRBS + (14 - OVERLAP_SYM) * FILLERS + (rejected ? 0 : TARGET_PRBS);
    if (closing.missing - opening.missing != expected_missing)
      tb_top.u_tests_step_head.round_fail(what, $sformatf(
                                          "MISSING of stream 0 rose by %0d, expected %0d",
                                          closing.missing - opening.missing,
                                          expected_missing
                                          ));
    if (closing.unscheduled != opening.unscheduled || closing.underrun != opening.underrun ||
        closing.early != opening.early || closing.late != opening.late ||
        closing.duplicate != opening.duplicate)
      tb_top.u_tests_step_head.round_fail(what,
                                          "UNSCHEDULED, UNDERRUN, EARLY, LATE or DUPLICATE changed");
  endtask

  // A calibration round, then one round per offset of T - S from OFFSET_MIN to OFFSET_MAX and a
  // last one well past the edge
  task automatic dl_head_pop_race();
    int x;
    int seen;
    int plan;
    int rounds;
    /*verilator no_inline_task*/
    watchdog_cycles = 7_000_000;
    x = 3300;
    tb_top.u_tests_step_head.setup(x);
    head_round(x, 0, 1, seen);
    if (seen > -100) tb_fail("the calibration round put S too close to T");
    rounds = 1;
    forever begin
      plan = next_offset();
      if (plan > OFFSET_MAX) break;
      if (rounds == OFFSET_MAX - OFFSET_MIN + 2 + EXTRA_ROUNDS)
        tb_fail($sformatf("T - S = %0d not reached in %0d rounds", plan, rounds));
      x += 4;
      head_round(x, plan, 0, seen);
      rounds_at[seen]++;
      rounds++;
    end
    x += 4;
    head_round(x, FAR_LATE, 0, seen);
    rounds++;
    tb_top.u_tests_step_head.report(rounds);
  endtask

  // CARRIER CHANGE AT THE SLOT EDGE
  // Rounds of one CAR_CFG0 write each, with PREADY placed against the time-base boundary into slot
  // s + 1, and a probe of the pending state at the boundary that ends the change.
  localparam int EDGE_FIRST_SLOT = 2600;
  localparam int EDGE_CUT = 8;  // PRBs taken off the carrier by each round
  localparam int EDGE_CAL = -2000;  // PREADY of the first round, which finds the write length
  localparam int PROBE_READ = 0;
  localparam int PROBE_WRITE = 1;

  typedef struct {
    int ready_offset;  // PREADY less the strobe of symbol 0 of s + 1
    int probe;
    int probe_offset;  // sample cycle of the probe less the first cycle with the bit clear
  } edge_case_t;

  edge_case_t edge_plan[$] = '{
      '{EDGE_CAL, PROBE_READ, -1},
      '{-1, PROBE_WRITE, -1},
      '{0, PROBE_READ, 0},
      '{-2, PROBE_READ, 1},
      '{1, PROBE_WRITE, 0}
  };
  localparam int EDGE_JUMP_LEAD = 40000;  // forward steps land this long before a boundary

  int edge_write_length = -1;  // CAR_CFG0 write, setup cycle to PREADY

  // Cycle of the symbol strobe of sym_idx, waiting for it
  task automatic wait_strobe(int sym_idx, output longint strobe_cyc);
    longint limit;
    /*verilator no_inline_task*/
    limit = cyc_now() + SLOT_CYC;
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.sym_strobe === 1'b1 && int'(tb_top.sym_slot) * 14 + int'(tb_top.sym_num) == sym_idx)
        break;
      if (cyc_now() > limit) tb_fail($sformatf("no strobe of symbol %0d", sym_idx));
    end
    strobe_cyc = cyc_now() - 1;
  endtask

  // APB access whose setup phase is in cycle start_cyc
  task automatic access_at(longint start_cyc, bit write, logic [APB_ADDR_W-1:0] addr,
                           logic [31:0] wdata, string what, output logic [31:0] rdata,
                           output bit err, output longint ready_cyc);
    /*verilator no_inline_task*/
    if (start_cyc <= cyc_now()) tb_fail({what, ": access planned too late"});
    tb_top.u_env.wait_cycles(start_cyc - cyc_now());
    if (tb_top.u_apb.busy) tb_fail({what, ": APB busy at the planned access"});
    tb_top.u_apb.access_here(write, addr, wdata, write ? 4'hF : 4'h0, rdata, err);
    ready_cyc = cyc_now() - 1;
  endtask

  // Forward step between two DL play-outs to pos, or to EDGE_JUMP_LEAD before a boundary when
  // that is ahead
  task automatic jump_to_pos(longint pos, string what);
    bit step;
    /*verilator no_inline_task*/
    tb_top.u_tests_pop_race.wait_quiet();
    if (tdiff(pos, now_tb()) < 2 * MARGIN) return;
    tb_top.u_timing.pps_at(pos, 0, step);
    if (!step) tb_fail({what, ": forward step not seen by the testbench"});
  endtask

  task automatic jump_before(longint boundary_pos, string what);
    /*verilator no_inline_task*/
    jump_to_pos(tadd(boundary_pos, P - EDGE_JUMP_LEAD), what);
  endtask

  // Mirror and model follow an accepted CAR_CFG0 write taken in time-base slot slot_w
  function automatic void edge_follow(int slot_w, int prb);
    /*verilator no_inline_task*/
    car_old[0] = car_at(0, slot_w);
    car_new[0] = '{prb: prb, layers: 1, width: 9};
    car_eff[0] = (slot_w + 2) % SLOT_PER_PERIOD;
    car_pending[0] = 1;
    gfh_dpi_cfg_carrier(0, prb, 1, 9, car_eff[0]);
  endfunction

  // One round. The write takes EDGE_CUT PRBs off carrier 0 with PREADY ready_offset cycles from the
  // strobe of symbol 0 of s + 1, the cycle in which "now" enters s + 1. PREADY in slot s makes it
  // apply from s + 2, and PREADY in s + 1 from s + 3. In slot s + 1, sections of symbol 0 of s + 2
  // arrive, one over the PRBs that both sizes hold and one over the EDGE_CUT PRBs that only the old
  // size holds, with their U-plane. Where the write applies to s + 2 the second section and its
  // U-plane are malformed, and symbol 0 plays the new size. Otherwise both are accepted and play at
  // the old size. The change is pending until one cycle after "now" enters s_w + 3. A STATUS read
  // or a second CAR_CFG0 write, which take the pending state in the second cycle of their access
  // phase, probe that cycle: a write that samples the bit set ends with PSLVERR and reason 14.
  task automatic edge_round(int s, int old_prb, edge_case_t plan, output int slot_w);
    string what;
    longint strobe_cyc;
    longint edge_cyc;
    longint ready_cyc;
    longint clear_cyc;
    longint sample_cyc;
    logic [31:0] word;
    logic [31:0] rdata;
    logic [31:0] status;
    bit err;
    int new_prb;
    int y;
    int seen;
    bit pending_seen;
    /*verilator no_inline_task*/
    new_prb = old_prb - EDGE_CUT;
    y = s + 2;
    what = $sformatf("slot %0d, PREADY planned %0d cycles from the boundary", s, plan.ready_offset);
    word = tb_top.u_env.car_cfg_word(new_prb, 1, 8, 9);

    // The write against the boundary into s + 1
    jump_before(air_of((s + 1) * 14), what);
    wait_strobe(s * 14 + 13, strobe_cyc);
    edge_cyc = strobe_cyc + (air_of((s + 1) * 14) - air_of(s * 14 + 13));
    if (plan.ready_offset == EDGE_CAL) begin
      access_at(edge_cyc + plan.ready_offset - 30, 1'b1, A_CAR_CFG0, word, what, rdata, err,
                ready_cyc);
      edge_write_length = int'(ready_cyc - (edge_cyc + plan.ready_offset - 30));
    end else begin
      access_at(edge_cyc + plan.ready_offset - edge_write_length, 1'b1, A_CAR_CFG0, word, what,
                rdata, err, ready_cyc);
    end
    if (err) tb_fail({what, ": CAR_CFG0 write ended with PSLVERR"});
    seen = int'(ready_cyc - edge_cyc);
    slot_w = seen < 0 ? s : s + 1;
    edge_follow(slot_w, new_prb);
    tb_info($sformatf("%s: PREADY %0d cycles from it, so written in slot %0d", what, seen, slot_w));
    if (plan.ready_offset != EDGE_CAL && seen != plan.ready_offset)
      tb_fail($sformatf("%s: PREADY came %0d cycles from the boundary", what, seen));
    tb_top.u_env.expect_reason(RSN_NONE, what);

    // Sections and U-plane of symbol 0 of s + 2, sent in s + 1 after a step that stays in s + 1
    jump_to_pos(tadd(air_of(y * 14), P - dl_open_cyc() + MARGIN), what);
    tb_top.u_env.send_cplane(M_DL, 0, 0, y, 0, 1, 1, 0, new_prb, DL_BEAM);
    tb_top.u_env.send_cplane(M_DL, 0, 0, y, 0, 1, 2, new_prb, EDGE_CUT, DL_BEAM);
    for (int p = 0; p < new_prb; p += 100)
      tb_top.u_env.send_uplane(0, 0, y * 14, p, new_prb - p < 100 ? new_prb - p : 100);
    tb_top.u_env.send_uplane(0, 0, y * 14, new_prb, EDGE_CUT);
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.check_model_counters({what, ", sections of s + 2"});
    tb_top.u_env.expect_counter(C_DL_REJ_RANGE, 0, {what, ", range rejects"});
    tb_top.u_env.wait_played(y * 14);
    tb_top.u_env.check_model_counters({what, ", symbol 0 of s + 2 played"});

    // The pending state at the boundary into s_w + 3. Nothing else is allocated in the slots,
    // and a step that stays before s_w + 3 keeps the change pending.
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    jump_before(air_of((slot_w + 3) * 14), what);
    wait_strobe((slot_w + 2) * 14 + 13, strobe_cyc);
    clear_cyc = strobe_cyc + (air_of((slot_w + 3) * 14) - air_of((slot_w + 2) * 14 + 13)) + 1;
    sample_cyc = clear_cyc + plan.probe_offset;
    if (plan.probe == PROBE_READ) begin
      access_at(sample_cyc - 2, 1'b0, A_STATUS, '0, what, status, err, ready_cyc);
      if (err) tb_fail({what, ": STATUS read ended with PSLVERR"});
      pending_seen = status[STATUS_CAR_PENDING_LSB];
      if (pending_seen != (plan.probe_offset < 0))
        tb_fail($sformatf(
                "%s: a STATUS read that takes the pending state %0d cycles from the first cycle with the change ended shows CAR_PENDING %0d",
                what,
                plan.probe_offset,
                pending_seen
                ));
    end else begin
      access_at(sample_cyc - 2, 1'b1, A_CAR_CFG0, word, what, rdata, err, ready_cyc);
      tb_top.u_env.reg_read(A_STATUS, status);
      if (err != (plan.probe_offset < 0))
        tb_fail($sformatf(
                "%s: a second CAR_CFG0 write that takes the pending state %0d cycles from the first cycle with the change ended ended with PSLVERR %0d",
                what,
                plan.probe_offset,
                err
                ));
      if (err) begin
        if (status[STATUS_REASON_LSB+:8] != 8'(RSN_CAR_PENDING))
          tb_fail($sformatf("%s: STATUS %08h after the refused write", what, status));
        tb_top.u_env.reg_read(A_IRQ_STATUS, rdata);
        if (!rdata[IRQ_CAR_PENDING])
          tb_fail({what, ": IRQ_STATUS.CAR_PENDING clear after the refused write"});
      end else begin
        // The same value again, taken in slot s_w + 3
        if (status[STATUS_REASON_LSB+:8] != 8'(RSN_NONE))
          tb_fail($sformatf("%s: STATUS %08h after the accepted write", what, status));
        slot_w = slot_w + 3;
        edge_follow(slot_w, new_prb);
      end
    end
    tb_info($sformatf("%s: %s probe %0d cycles from the end of the change, %s", what,
                      plan.probe == PROBE_READ ? "STATUS" : "CAR_CFG0", plan.probe_offset,
                      plan.probe == PROBE_READ ? (pending_seen ? "pending" : "clear") :
                      (err ? "refused" : "accepted")));
  endtask

  task automatic car_slot_edge();
    int s;
    int prb;
    int slot_w;
    /*verilator no_inline_task*/
    watchdog_cycles = 6_000_000;
    s = EDGE_FIRST_SLOT;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, PRB, 1, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.weight_row_random(M_DL, 0, DL_BEAM);
    tb_top.u_env.commit(M_DL, s + 1);
    tb_top.u_env.lock_before((s + 1) * 14, EDGE_JUMP_LEAD + MARGIN);
    prb = PRB;
    foreach (edge_plan[i]) begin
      edge_round(s, prb, edge_plan[i], slot_w);
      prb -= EDGE_CUT;
      // The next write comes once this change has ended
      s = slot_w + 3;
    end
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.check_time_steps();
    if (tb_top.u_phy.dl_nonzero_packets < edge_plan.size())
      tb_fail("the rounds played too little signal");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
  endtask

endmodule
