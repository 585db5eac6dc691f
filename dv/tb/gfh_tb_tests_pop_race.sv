`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_pop_race;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int PLANE_DL_C = 0;  // sequence planes of the environment
  localparam int PLANE_UL_C = 2;
  localparam int MARGIN = 1229;  // 2 us
  localparam int SLOT_GAP = 4;  // slots between the target slots of two rounds
  localparam int PLAN_LEAD = 200;  // cycles from planning a round to its first frame
  // Core and MAC clocks come back to the same phase every 640 core cycles (407 MAC cycles), so
  // frames queued on that grid reach the core at the same cycle relative to the queueing.
  localparam int PHASE = 640;
  localparam int SETTLE = 4000;  // a section is in the table this long after its arrival
  localparam int RISE_WAIT = 8000;  // longest wait for o_irq after the frames
  localparam int PRB_STEP = 2;  // PRBs taken off the carrier by each round
  localparam int TARGET_PRBS = 4;  // the target's top PRB_STEP PRBs are past the new size
  localparam int OFFSET_MIN = -3;
  localparam int OFFSET_MAX = 3;
  localparam int EXTRA_ROUNDS = 4;  // rounds allowed beyond one per offset
  localparam int FIRST_SECT_ID = 40;
  // A forward step is not taken while a DL carrier-symbol plays, because the PHY model would see it
  // finish after its new deadline. A 273-PRB carrier-symbol plays in 6,552 beats and the pipeline.
  localparam int PLAY_SPAN = 7000;
  localparam int QUIET_SPAN = 2000;  // and no play-out starts this soon after a step is planned

  // Downlink round: a 14-symbol section of BUSY_PRBS PRBs holds the stream, a one-symbol section
  // on its first PRBs overlaps it, and the target follows, all for slot x.
  localparam int BUSY_PRBS = 200;
  localparam int DL_ROUND_LEAD = 68000;  // forward step of a round, before air(x)
  localparam int DL_SEND_LEAD = 60000;  // frames queued, before air(x)
  localparam int DL_STEP_LEAD = 9000;  // the backward step lands this long before air(x - 1)
  localparam int DL_EDGE_AFTER = 70;  // backward-step PPS edge after the first frame is queued
  // The target's last MAC beat comes this long before that edge, so its arrival time, a few cycles
  // after the beat, is taken before the step.
  localparam int ARRIVAL_GUARD = 20;
  localparam int RECEIVE_AFTER = 30;  // the receive checks end within this after the last MAC beat
  localparam int CHUNK = 100;  // U-plane PRBs per frame, so that a 16-bit frame fits 9,022 bytes
  localparam int DL_CAL_WRITE = 480;  // PREADY of the calibration round's write, after queueing
  localparam int DL_EARLY = 40;  // an early round's PREADY this long before the target leaves
  localparam int DL_PLAY_AFTER = 7000;  // play-out step this long after the backward step

  // Uplink round: a 14-symbol section of slot x and a 12-symbol one of slot x - 1, each the first
  // in its layer-symbols, and then FILLERS sections of slot x - 1 over the same 12 symbols hold
  // the stream, a one-symbol section overlaps the last of them, and the target for slot x follows.
  localparam int UL_BUSY_PRBS = 20;
  localparam int FILLERS = 60;
  localparam int FILL_PRBS = 3;
  localparam int FILL_FIRST = 2;
  localparam int UL_ROUND_AT = 5000;  // forward step of a round, after air(x - 1)
  localparam int UL_SEND_AT = 23400;  // frames queued after air(x - 1), past the target's open
  localparam int UL_BACK_TO = -30000;  // backward step lands here, from air(x - 1)
  // The forward step lands this long after air of symbol FILL_FIRST of x - 1. The sections still
  // queued then start in a symbol that has not ended, so the UL late test rejects none of them.
  localparam int UL_FORWARD_AFTER = 2000;
  localparam int UL_EDGE_AFTER = 100;  // backward-step PPS edge after the target's last MAC beat
  localparam int UL_WRITE_AFTER = 400;  // PREADY of the write after that edge
  localparam int UL_PPS_SPACING = 1366;  // closest second PPS edge the timing model can drive
  localparam int UL_LATE = 20;  // the last round's forward step, after the target leaves
  // Packets of slot x - 1 have left by air(x) plus this, and the next round's step then falls
  // between two DL play-outs.
  localparam int UL_SENT_AT = 12000;
  // The UL table takes the consumer's slot after a step from cycle N + 2 on, N being the first
  // cycle whose "now" holds the stepped time, so a target due to leave its queue in N + 2 or later
  // meets the new table. UL_CUT is N - T of the last target that does. TIME_CYCLE returns "now" of
  // the cycle before PREADY, which can read one off the testbench's time, so N is taken from the
  // measured step latency less that skew.
  localparam int UL_CUT = -2;
  localparam int UL_CAL_MIN = -15;  // the calibration step must come at least this early

  localparam int OUT_ACCEPTED = 0;
  localparam int OUT_RANGE = 1;
  localparam int OUT_SLOT = 2;

  int beams[$] = '{17, 100, 511, 1023};

  // Timing learnt while the test runs
  int write_length = 25;  // CAR_CFG0 write, setup cycle to PREADY
  int time_skew;  // TIME_CYCLE less the testbench's "now" of the cycle before PREADY
  int take_rel = -1;  // target due to leave its queue, cycles after the first frame is queued
  int rounds_at[int];  // rounds run, per offset
  bit pps_step;

  // COMMON STEPS
  task automatic wait_after(longint pos);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), pos) < 0) tb_top.u_env.wait_now(pos);
  endtask

  // Waits until no DL carrier-symbol is owed on radio TX and none starts within QUIET_SPAN cycles
  task automatic wait_quiet();
    longint start_pos;
    longint limit;
    int sym;
    bit clear;
    /*verilator no_inline_task*/
    limit = cyc_now() + 4 * PLAY_SPAN;
    do begin
      while (play_list.size() != 0) begin
        if (cyc_now() > limit) tb_fail("no gap between DL play-outs for a step");
        tb_top.u_env.wait_cycles(16);
      end
      clear = 1;
      sym = sym_at(now_tb());
      for (int i = 0; i <= 2; i++) begin
        start_pos = tadd(air_of(sym_wrap(sym + i)), P - dl_playout_cyc());
        if (tdiff(start_pos, now_tb()) >= 0 && tdiff(start_pos, now_tb()) < QUIET_SPAN) begin
          tb_top.u_env.wait_now(tadd(start_pos, 16));
          clear = 0;
        end
      end
    end while (!clear);
  endtask

  // First cycle of the phase grid at least PLAN_LEAD cycles ahead
  function automatic longint grid_cycle();
    longint cyc;
    /*verilator no_inline_task*/
    cyc = cyc_now() + PLAN_LEAD;
    return ((cyc + PHASE - 1) / PHASE) * PHASE;
  endfunction

  function automatic rx_frame cplane(int dir, int layer, int slot, int start_sym, int num_sym,
                                     int section_id, int start_prb, int num_prb, int beam,
                                     bit to_model);
    /*verilator no_inline_task*/
    return tb_top.u_env.cplane_frame(dir, 0, layer, slot, start_sym, num_sym, section_id,
                                     start_prb, num_prb, beam, 0, -1, to_model);
  endfunction

  // CAR_CFG0 write with PREADY planned in cycle ready_plan; returns the PREADY cycle
  task automatic car_write(longint ready_plan, int prb, int width, string what,
                           output longint ready_cyc);
    longint start_cyc;
    logic [31:0] rdata;
    bit err;
    /*verilator no_inline_task*/
    start_cyc = ready_plan - write_length;
    if (start_cyc <= cyc_now()) tb_fail({what, ": write planned too early"});
    tb_top.u_env.wait_cycles(start_cyc - cyc_now());
    if (tb_top.u_apb.busy) tb_fail({what, ": APB busy at the planned write"});
    tb_top.u_apb.access_here(1'b1, A_CAR_CFG0, tb_top.u_env.car_cfg_word(prb, NLAYER, 8, width),
                             4'hF, rdata, err);
    ready_cyc = cyc_now() - 1;
    if (err) tb_fail({what, ": CAR_CFG0 write ended with PSLVERR"});
    write_length = int'(ready_cyc - start_cyc);
  endtask

  // Excess of the block's counter over the model's
  task automatic excess(input int index, output int value);
    /*verilator no_inline_task*/
    tb_top.u_tests_race.excess(index, value);
  endtask

  // Fate of the target from the counters, against a model that has not seen it
  task automatic read_outcome(int dir, string what, output int outcome);
    int range_delta;
    int slot_delta;
    int late_delta;
    int overlap_delta;
    int malformed_delta;
    /*verilator no_inline_task*/
    excess(dir == M_DL ? C_DL_REJ_RANGE : C_UL_REJ_RANGE, range_delta);
    excess(dir == M_DL ? C_DL_REJ_SLOT : C_UL_REJ_SLOT, slot_delta);
    excess(dir == M_DL ? C_DL_REJ_LATE : C_UL_REJ_LATE, late_delta);
    excess(dir == M_DL ? C_DL_REJ_OVERLAP : C_UL_REJ_OVERLAP, overlap_delta);
    excess(dir == M_DL ? C_DL_STREAM + CD_MALFORMED : C_UL_STREAM + CU_MALFORMED, malformed_delta);
    case ({
      range_delta, slot_delta, late_delta, overlap_delta, malformed_delta
    })
      {32'sd0, 32'sd0, 32'sd0, 32'sd0, 32'sd0} : outcome = OUT_ACCEPTED;
      {32'sd1, 32'sd0, 32'sd0, 32'sd0, 32'sd0} : outcome = OUT_RANGE;
      {32'sd0, 32'sd1, 32'sd0, 32'sd0, 32'sd0} : outcome = OUT_SLOT;
      default:
      tb_fail($sformatf(
              "%s: the target counted %0d range, %0d slot, %0d late, %0d overlap and %0d malformed",
              what,
              range_delta,
              slot_delta,
              late_delta,
              overlap_delta,
              malformed_delta
              ));
    endcase
  endtask

  function automatic string outcome_name(int outcome);
    /*verilator no_inline_task*/
    case (outcome)
      OUT_ACCEPTED: return "accepted";
      OUT_RANGE: return "range-rejected";
      default: return "slot-rejected";
    endcase
  endfunction

  // IRQ_STATUS.SECT_REJECT, set by the overlap, o_irq and STATUS after a round
  task automatic check_flags(string what);
    logic [31:0] rdata;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_read(A_IRQ_STATUS, rdata);
    if (!rdata[IRQ_SECT_REJECT])
      tb_fail({what, ": IRQ_STATUS.SECT_REJECT clear after the overlap"});
    if (tb_top.irq !== 1'b1) tb_fail({what, ": o_irq low with SECT_REJECT set and enabled"});
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    tb_top.u_env.wait_cycles(2);
    if (tb_top.irq !== 1'b0) tb_fail({what, ": o_irq still high after IRQ_STATUS was cleared"});
    tb_top.u_env.reg_read(A_STATUS, rdata);
    if (rdata[STATUS_REASON_LSB+:8] != 8'(RSN_NONE) || !rdata[STATUS_CAR_PENDING_LSB])
      tb_fail($sformatf("%s: STATUS %08h, expected reason 0 and carrier 0 pending", what, rdata));
  endtask

  // Every PRB of a range in frames of at most CHUNK PRBs, at the width of the slot
  task automatic send_range(int layer, int sym_idx, int first, int count);
    /*verilator no_inline_task*/
    for (int p = first; p < first + count; p += CHUNK)
      tb_top.u_env.send_uplane(0, layer, sym_idx, p, first + count - p < CHUNK ?
                               first + count - p : CHUNK);
  endtask

  // Offsets still to be run, nearest the pop first
  function automatic int next_offset();
    /*verilator no_inline_task*/
    for (int d = 0; d <= OFFSET_MAX - OFFSET_MIN; d++) begin
      int offset;
      offset = (d % 2 == 0) ? d / 2 : -(d + 1) / 2;
      if (offset < OFFSET_MIN || offset > OFFSET_MAX) continue;
      if (!rounds_at.exists(offset)) return offset;
    end
    return OFFSET_MAX + 1;
  endfunction

  // DOWNLINK ROUND
  // Around air(x) - 60,000 the three frames are queued, and a PPS then steps time back to 9,000
  // cycles before air(x - 1), so the DL table still holds x - 1 and x while play-out waits, and
  // a CAR_CFG0 write in slot x - 2 sets slot x to new_prb PRBs at new_width. Its PREADY is planned
  // at write_rel cycles after the first frame, after the target has entered the table, so the
  // target's first test always sees the old configuration. The target is due to leave its queue
  // 3 cycles before o_irq rises for the overlap, and the rule of the specification decides from
  // PREADY and that cycle whether its second test sees the write. It is range-rejected exactly
  // when the write is seen and cuts its PRBs, since the second test does not look at the width.
  // The model takes the target in the same order and must agree. Symbol 0 of x then plays the
  // busy section and the target's PRBs below the new size from U-plane at the new width, and a
  // changed width is also sent one frame at the old width, which is malformed.
  // due_rel is the due cycle that earlier rounds found, after the first frame, or -1.
  task automatic dl_round(int x, int layer, int old_prb, int new_prb, int new_width, int write_rel,
                          int due_rel, output int offset, output int outcome,
                          output int take_out);
    int target_id;
    int target_first;
    int old_width;
    int slot_w;
    int result;
    int expected;
    bit seen;
    longint push_cyc;
    longint edge_cyc;
    longint ready_cyc;
    longint take_cyc;
    longint due_cyc;
    longint pred_cyc;
    longint old_ref_cyc;
    longint old_ref_pos;
    longint arrival;
    longint sec;
    int unsigned ns;
    rx_frame busy;
    rx_frame overlap;
    rx_frame target;
    string what;
    /*verilator no_inline_task*/
    what = $sformatf("DL slot %0d", x);
    target_id = FIRST_SECT_ID + x % 100;
    target_first = old_prb - TARGET_PRBS;
    old_width = car_at(0, x).width;
    wait_quiet();
    tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - DL_ROUND_LEAD), 0, pps_step);
    if (!pps_step) tb_fail({what, ": forward step not seen by the testbench"});
    wait_after(tadd(air_of(x * 14), P - DL_SEND_LEAD));
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_irq_rise.arm(what);

    // Busy section, overlap and target, back to back on the phase grid
    busy = cplane(M_DL, layer, x, 0, 14, 1, 0, BUSY_PRBS, beams[layer], 1);
    overlap = cplane(M_DL, layer, x, 0, 1, 2, 0, TARGET_PRBS, beams[layer], 1);
    target = cplane(M_DL, layer, x, 0, 1, target_id, target_first, TARGET_PRBS,
                    beams[(layer + 1) % NLAYER], 0);
    push_cyc = grid_cycle();
    edge_cyc = push_cyc + DL_EDGE_AFTER;
    pos_tod(tadd(air_of((x - 1) * 14), P - DL_STEP_LEAD), 0, sec, ns);
    old_ref_cyc = ref_cyc;
    old_ref_pos = ref_pos;
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
    join_none
    tb_top.u_env.wait_cycles(push_cyc - cyc_now());
    tb_top.u_mac.send(busy);
    tb_top.u_mac.send(overlap);
    tb_top.u_mac.send(target);
    car_write(push_cyc + write_rel, new_prb, new_width, what, ready_cyc);
    tb_top.u_irq_rise.wait_rise(push_cyc, RISE_WAIT, what);
    if (!pps_step) tb_fail({what, ": backward step not seen by the testbench"});
    if (target.last_cyc == 0 || target.last_cyc + ARRIVAL_GUARD > edge_cyc)
      tb_fail({what, ": the target arrived too close to the backward step"});
    if (ready_cyc < edge_cyc + 100) tb_fail({what, ": the write came too close to the step"});
    if (ready_cyc < target.last_cyc + RECEIVE_AFTER)
      tb_fail({what, ": the write came before the target entered the table"});
    slot_w = slot_of_sym(sym_at(now_at(ready_cyc)));
    if (slot_w != x - 2)
      tb_fail($sformatf("%s: CAR_CFG0 written in slot %0d, expected %0d", what, slot_w, x - 2));

    // The target is due to leave its queue 3 cycles before o_irq rises for the overlap, as the
    // calibration round found it unless the write's PREADY came just before the overlap was due,
    // and it leaves a cycle later when it is due in the cycle after PREADY.
    due_cyc  = tb_top.u_irq_rise.rise_cyc - 3;
    pred_cyc = due_rel < 0 ? due_cyc : push_cyc + due_rel;
    if (due_cyc != pred_cyc && !(due_cyc == pred_cyc + 1 && ready_cyc + 1 < pred_cyc))
      tb_fail($sformatf(
              "%s: the target was due to leave its queue %0d cycles after the first frame, expected %0d with PREADY at %0d",
              what,
              due_cyc - push_cyc,
              pred_cyc - push_cyc,
              ready_cyc - push_cyc
              ));
    take_cyc = longint'(gfh_dpi_queue_take(int'(pmod(ready_cyc)), int'(pmod(due_cyc))));
    offset = int'(ready_cyc - due_cyc);
    take_out = int'(due_cyc - push_cyc);

    // The rule's judgement, then the block's outcome
    seen = gfh_dpi_change_seen(int'(pmod(ready_cyc + 1)), int'(pmod(take_cyc))) != 0;
    expected = seen && target_first + TARGET_PRBS > new_prb ? OUT_RANGE : OUT_ACCEPTED;
    tb_top.u_env.wait_cycles(SETTLE);
    read_outcome(M_DL, what, outcome);
    tb_info($sformatf(
            "%s: CAR_CFG0 width %0d to %0d, %0d to %0d PRBs, PREADY %0d cycles from the cycle the target was due to leave its queue, %0d cycles after the first frame: %s",
            what,
            old_width,
            new_width,
            old_prb,
            new_prb,
            offset,
            due_cyc - push_cyc,
            outcome_name(
            outcome
            )));
    if (outcome != expected)
      tb_fail($sformatf(
              "%s: the target was %s, but a write with PREADY %0d cycles from its pop must leave it %s",
              what,
              outcome_name(outcome),
              offset,
              outcome_name(expected)
              ));

    // The model takes the target's first test with the old configuration, then its queue exit
    arrival = pmod(old_ref_pos + target.last_cyc - old_ref_cyc);
    result = tb_top.u_tests_race.model_frame(target, arrival, 1);
    if (result != M_RX_HELD) tb_fail({what, ": the target fails the model's receive checks"});
    if (seen) tb_top.u_tests_race.follow_carrier(slot_w, new_prb, new_width);
    result = gfh_dpi_section_add(M_DL, layer, x, 0, 1, target_id, target_first, TARGET_PRBS,
                                 old_width, beams[(layer + 1) % NLAYER], int'(arrival));
    if (result != (expected == OUT_RANGE ? M_SECT_REJ_RANGE : M_SECT_ACCEPT))
      tb_fail($sformatf("%s: the model gives the target the section outcome %0d", what, result));
    if (!seen) tb_top.u_tests_race.follow_carrier(slot_w, new_prb, new_width);
    tb_top.u_env.check_model_counters(what);
    check_flags(what);

    // Symbol 0 of x at the new size and width
    if (cyc_now() < edge_cyc + DL_PLAY_AFTER)
      tb_top.u_env.wait_cycles(edge_cyc + DL_PLAY_AFTER - cyc_now());
    wait_quiet();
    tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - dl_open_cyc() + MARGIN), 0, pps_step);
    if (!pps_step) tb_fail({what, ": play-out step not seen by the testbench"});
    send_range(layer, x * 14, 0, BUSY_PRBS);
    send_range(layer, x * 14, target_first, (new_prb < old_prb ? new_prb : old_prb) - target_first);
    if (new_width != old_width)
      tb_top.u_env.send_uplane(0, (layer + 1) % NLAYER, x * 14, 0, 1, 0, old_width);
    tb_top.u_env.wait_played(x * 14);
  endtask

  // DL sweep: a calibration round with the write well after the target's pop, then one round per
  // offset from OFFSET_MIN to OFFSET_MAX and one well before the pop
  task automatic dl_pop_race();
    int x;
    int prb;
    int width;
    int layer;
    int offset;
    int outcome;
    int rounds;
    int take;
    int counts[OUT_SLOT+1];
    /*verilator no_inline_task*/
    watchdog_cycles = 3_000_000;
    x = 3800;
    tb_top.u_tests_dl.setup(273, NLAYER, 9, x * 14, 0, DL_ROUND_LEAD);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);
    tb_top.u_mac.rx_wire_pacing = 0;
    prb = 273;
    width = 9;
    rounds = 0;
    layer = 0;

    // Calibration
    x += SLOT_GAP;
    dl_round(x, layer, prb, prb - PRB_STEP, width, DL_CAL_WRITE, -1, offset, outcome, take_rel);
    counts[outcome]++;
    if (outcome != OUT_ACCEPTED) tb_fail("the calibration round's target was not accepted");
    prb -= PRB_STEP;

    // Every offset, then one early round
    forever begin
      int plan;
      plan = next_offset();
      if (plan > OFFSET_MAX) break;
      if (rounds == OFFSET_MAX - OFFSET_MIN + 1 + EXTRA_ROUNDS)
        tb_fail($sformatf("offset %0d not reached in %0d rounds", plan, rounds));
      x += SLOT_GAP;
      layer = (layer + 1) % NLAYER;
      dl_round(x, layer, prb, prb - PRB_STEP, width, take_rel + plan, take_rel, offset, outcome,
               take);
      rounds_at[offset]++;
      counts[outcome]++;
      rounds++;
      prb -= PRB_STEP;
    end
    x += SLOT_GAP;
    layer = (layer + 1) % NLAYER;
    dl_round(x, layer, prb, prb - PRB_STEP, width, take_rel - DL_EARLY, take_rel, offset, outcome,
             take);
    counts[outcome]++;
    tb_info($sformatf("DL rounds: %0d accepted, %0d range-rejected", counts[OUT_ACCEPTED],
                      counts[OUT_RANGE]));
    tb_top.u_tests_dl.finish(x * 14, 0);
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
    tb_top.u_env.expect_counter(C_CPLANE_DROP, 0, "C-plane drop");
  endtask

  // UPLINK ROUND
  // In symbol 1 of slot x - 1 the busy sections, the fillers, the overlap and the target are
  // queued. A PPS steps time back into slot x - 2, so the UL table holds x - 2 and x - 1, a
  // CAR_CFG0 write there takes PRB_STEP PRBs off slot x, and a second PPS steps forward into
  // symbol FILL_FIRST of x - 1. The first cycle in which TIME_CYCLE shows that step is planned at
  // step_rel cycles after the first frame, and the target is due to leave its queue 3 cycles
  // before o_irq rises for the overlap. A target due before the table takes the step meets x - 2
  // and x - 1 and is slot-rejected, one due later meets slot x with its new size and is
  // range-rejected.
  // The old size never applies, so no round accepts the target. The sections of slot x - 1 leave
  // as exact packets of every one of their symbols.
  task automatic ul_round(int x, int layer, int old_prb, int new_prb, int step_rel,
                          output int offset, output int outcome, output int take_out);
    int target_id;
    int target_first;
    int slot_w;
    int result;
    longint s_pos;
    longint push_cyc;
    longint edge1;
    longint edge2;
    longint step_cyc;
    longint ready_cyc;
    longint take_cyc;
    longint old_ref_cyc;
    longint old_ref_pos;
    longint back_ref_cyc;
    longint back_ref_pos;
    longint arrival;
    longint sec;
    int unsigned ns;
    rx_frame fillers[$];
    rx_frame overlap;
    rx_frame target;
    string what;
    /*verilator no_inline_task*/
    what = $sformatf("UL slot %0d", x);
    s_pos = air_of((x - 1) * 14);
    target_id = FIRST_SECT_ID + x % 100;
    target_first = old_prb - TARGET_PRBS;
    wait_quiet();
    tb_top.u_timing.pps_at(tadd(s_pos, UL_ROUND_AT), 0, pps_step);
    if (!pps_step) tb_fail({what, ": forward step not seen by the testbench"});
    wait_after(tadd(s_pos, UL_SEND_AT));
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_irq_rise.arm(what);

    // Fillers, overlap and target, back to back on the phase grid
    fillers.push_back(cplane(M_UL, layer, x, 0, 14, 1, 0, UL_BUSY_PRBS, beams[layer], 1));
    fillers.push_back(cplane(M_UL, layer, x - 1, FILL_FIRST, 14 - FILL_FIRST, 2, 0, UL_BUSY_PRBS,
                             beams[layer], 1));
    for (int i = 0; i < FILLERS; i++)
      fillers.push_back(cplane(M_UL, layer, x - 1, FILL_FIRST, 14 - FILL_FIRST, 3 + i,
                               UL_BUSY_PRBS + i * FILL_PRBS, FILL_PRBS, beams[layer], 1));
    overlap = cplane(M_UL, layer, x - 1, FILL_FIRST, 1, 3 + FILLERS,
                     UL_BUSY_PRBS + (FILLERS - 1) * FILL_PRBS, 1, beams[layer], 1);
    target = cplane(M_UL, layer, x, 0, 1, target_id, target_first, TARGET_PRBS, beams[layer], 0);
    push_cyc = grid_cycle();
    tb_top.u_env.wait_cycles(push_cyc - cyc_now());
    foreach (fillers[i]) tb_top.u_mac.send(fillers[i]);
    tb_top.u_mac.send(overlap);
    tb_top.u_mac.send(target);

    // Back into slot x - 2, carrier change, forward into slot x - 1
    while (target.last_cyc == 0) @(posedge tb_top.clk);
    edge1 = target.last_cyc + UL_EDGE_AFTER;
    edge2 = push_cyc + step_rel - tb_top.u_tests_race.step_latency;
    if (edge2 < edge1 + UL_PPS_SPACING)
      tb_fail($sformatf("%s: forward step planned %0d cycles after the backward one", what,
                        edge2 - edge1));
    old_ref_cyc = ref_cyc;
    old_ref_pos = ref_pos;
    pos_tod(tadd(s_pos, P + UL_BACK_TO), 0, sec, ns);
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge1);
      begin
        tb_top.u_env.wait_cycles(edge1 + 1 - cyc_now());
        back_ref_cyc = ref_cyc;
        back_ref_pos = ref_pos;
        car_write(edge1 + UL_WRITE_AFTER, new_prb, car_at(0, x).width, what, ready_cyc);
        gfh_dpi_ul_time(int'(now_at(ready_cyc)));
      end
    join
    if (!pps_step) tb_fail({what, ": backward step not seen by the testbench"});
    slot_w = slot_of_sym(sym_at(now_at(ready_cyc)));
    if (slot_w != x - 2)
      tb_fail($sformatf("%s: CAR_CFG0 written in slot %0d, expected %0d", what, slot_w, x - 2));
    pos_tod(tadd(air_of((x - 1) * 14 + FILL_FIRST), UL_FORWARD_AFTER), 0, sec, ns);
    tb_top.u_timing.pps(sec, ns, pps_step, edge2);
    if (!pps_step) tb_fail({what, ": forward step not seen by the testbench"});
    step_cyc = edge2 + tb_top.u_tests_race.step_latency - time_skew;
    tb_top.u_irq_rise.wait_rise(push_cyc, RISE_WAIT, what);
    take_cyc = tb_top.u_irq_rise.rise_cyc - 3;
    offset = int'(step_cyc - take_cyc);
    take_out = int'(take_cyc - push_cyc);

    // Slot or range, never accepted
    tb_top.u_env.wait_cycles(SETTLE);
    read_outcome(M_UL, what, outcome);
    tb_info($sformatf(
            "%s: CAR_CFG0 %0d to %0d PRBs, step taken %0d cycles from the target's pop (%0d after its first frame): %s",
            what,
            old_prb,
            new_prb,
            offset,
            step_cyc - push_cyc,
            outcome_name(
            outcome
            )));
    if (outcome != (offset <= UL_CUT ? OUT_RANGE : OUT_SLOT))
      tb_fail($sformatf(
              "%s: the target was %s, but a step taken %0d cycles from its pop must leave it %s",
              what,
              outcome_name(outcome),
              offset,
              outcome_name(offset <= UL_CUT ? OUT_RANGE : OUT_SLOT)
              ));

    // The model takes the target against the table of the outcome
    arrival = pmod(old_ref_pos + target.last_cyc - old_ref_cyc);
    result = tb_top.u_tests_race.model_frame(target, arrival, 1);
    if (result != M_RX_HELD) tb_fail({what, ": the target fails the model's receive checks"});
    tb_top.u_tests_race.follow_carrier(slot_w, new_prb, car_at(0, x - 1).width);
    if (outcome == OUT_SLOT) gfh_dpi_ul_time(int'(pmod(back_ref_pos + take_cyc - back_ref_cyc)));
    else gfh_dpi_ul_time(int'(now_at(take_cyc)));
    result = gfh_dpi_section_add(M_UL, layer, x, 0, 1, target_id, target_first, TARGET_PRBS,
                                 car_at(0, x - 1).width, beams[layer], int'(arrival));
    if (result != (outcome == OUT_RANGE ? M_SECT_REJ_RANGE : M_SECT_REJ_SLOT))
      tb_fail($sformatf("%s: the model gives the target the section outcome %0d", what, result));
    gfh_dpi_ul_time(int'(now_tb()));
    tb_top.u_env.check_model_counters(what);
    check_flags(what);

    // Packets of the fillers
    tb_top.u_env.wait_now(tadd(air_of(x * 14), UL_SENT_AT));
    for (int s = 0; s < NSTREAM; s++)
      if (tb_top.u_mac.tx_next_index[s] != gfh_dpi_ul_packets(s) || tb_top.u_mac.tx_skipped[s] != 0)
        tb_fail($sformatf(
                "%s: stream %0d sent %0d of the model's %0d packets, %0d skipped",
                what,
                s,
                tb_top.u_mac.tx_next_index[s],
                gfh_dpi_ul_packets(s),
                tb_top.u_mac.tx_skipped[s]
                ));
  endtask

  // Next round in the next slot group, on the next layer, with PRB_STEP PRBs fewer
  task automatic ul_next(inout int x, inout int layer, inout int prb, input int step_rel,
                         output int offset, output int outcome);
    int take;
    /*verilator no_inline_task*/
    x += SLOT_GAP;
    layer = (layer + 1) % NLAYER;
    ul_round(x, layer, prb, prb - PRB_STEP, step_rel, offset, outcome, take);
    if (take != take_rel)
      tb_fail($sformatf(
              "slot %0d: the target left its queue %0d cycles after the first frame, not %0d",
              x,
              take,
              take_rel
              ));
    prb -= PRB_STEP;
  endtask

  // Skew of TIME_CYCLE against the testbench's time, from a read away from any step
  task automatic measure_time_skew();
    logic [31:0] value;
    longint ready_cyc;
    bit err;
    /*verilator no_inline_task*/
    @(posedge tb_top.clk);
    tb_top.u_apb.access_here(1'b0, A_TIME_CYCLE, '0, 4'h0, value, err);
    ready_cyc = cyc_now() - 1;
    if (err) tb_fail("TIME_CYCLE read ended with PSLVERR");
    time_skew = int'(tdiff(longint'(value[30:0]), now_at(ready_cyc - 1)));
    if (time_skew > TIME_TOL || time_skew < -TIME_TOL)
      tb_fail($sformatf("TIME_CYCLE is %0d cycles off the testbench's time", time_skew));
    tb_info($sformatf("the block takes a step %0d cycles after the PPS edge, TIME_CYCLE skew %0d",
                      tb_top.u_tests_race.step_latency - time_skew, time_skew));
  endtask

  // UL sweep: a calibration round with the forward step as early as the PPS spacing allows, then
  // one round for each step from 3 cycles before to 3 cycles after UL_CUT, counted from the target's
  // pop, and one with the step well after the pop
  task automatic ul_pop_race();
    int x;
    int prb;
    int layer;
    int offset;
    int outcome;
    int first_step;
    int counts[OUT_SLOT+1];
    /*verilator no_inline_task*/
    watchdog_cycles = 4_000_000;
    x = 3900;
    tb_top.u_env.ul_bringup(0, 273, NLAYER, 9, UL_OPEN_MAX_NS, 0, 30000, 2000, beams, x);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(x * 14, 92160);
    tb_top.u_tests_race.measure_step_latency();
    measure_time_skew();
    tb_top.u_mac.rx_wire_pacing = 0;
    prb = 273;
    layer = 0;

    // Calibration: the earliest forward step the timing model can drive
    x += SLOT_GAP;
    first_step = int'(FILLERS + 4) * 13 + UL_EDGE_AFTER + UL_PPS_SPACING + 40 +
        tb_top.u_tests_race.step_latency;
    ul_round(x, layer, prb, prb - PRB_STEP, first_step, offset, outcome, take_rel);
    counts[outcome]++;
    if (offset > UL_CAL_MIN)
      tb_fail($sformatf("the calibration step came only %0d cycles from the target's pop", offset));
    prb -= PRB_STEP;

    // Steps around the cut, then one after the pop
    for (int plan = UL_CUT + OFFSET_MIN; plan <= UL_CUT + OFFSET_MAX; plan++) begin
      ul_next(x, layer, prb, take_rel + plan + time_skew, offset, outcome);
      counts[outcome]++;
      if (offset != plan)
        tb_fail($sformatf("a step planned %0d cycles from the pop came %0d cycles from it", plan,
                          offset));
    end
    ul_next(x, layer, prb, take_rel + UL_LATE + time_skew, offset, outcome);
    counts[outcome]++;
    tb_info($sformatf("UL rounds: %0d range-rejected, %0d slot-rejected", counts[OUT_RANGE],
                      counts[OUT_SLOT]));
    tb_top.u_tests_ul.finish(x * 14);
    tb_top.u_env.expect_counter(C_UL_CPLANE_DROP, 0, "UL C-plane drop");
  endtask

endmodule
