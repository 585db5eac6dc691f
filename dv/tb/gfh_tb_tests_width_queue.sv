`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_width_queue;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int MARGIN = 1229;  // 2 us
  localparam int SLOT_GAP = 4;  // slots between the target slots of two rounds
  localparam int SETTLE = 4000;  // a section is in the table this long after its arrival
  localparam int TARGET_PRBS = 4;
  localparam int CHUNK = 100;  // U-plane PRBs per frame, so that a 16-bit frame fits 9,022 bytes
  localparam int FIRST_SECT_ID = 60;

  // Rounds as in the DL pop race: a 14-symbol section of BUSY_PRBS PRBs, a one-symbol section
  // that overlaps it and the target, back to back for slot x, then a backward step so that a
  // CAR_CFG0 write in slot x - 2 reaches slot x while the target waits in its record queue.
  localparam int BUSY_PRBS = 200;
  localparam int DL_ROUND_LEAD = 68000;  // forward step of a round, before air(x)
  localparam int DL_SEND_LEAD = 60000;  // frames queued, before air(x)
  localparam int DL_STEP_LEAD = 9000;  // the backward step lands this long before air(x - 1)
  localparam int DL_EDGE_AFTER = 70;  // backward-step PPS edge after the first frame is queued
  localparam int ARRIVAL_GUARD = 20;
  localparam int RECEIVE_AFTER = 30;  // the receive checks end within this after the last MAC beat
  localparam int DL_CAL_WRITE = 480;  // PREADY of the calibration round's write, after queueing
  localparam int DL_PLAY_AFTER = 7000;  // play-out step this long after the backward step

  localparam int OUT_ACCEPTED = 0;
  localparam int OUT_RANGE = 1;

  int beams[$] = '{17, 100, 511, 1023};

  // Rounds after the calibration: new width, PRBs taken off the carrier, and PREADY in cycles
  // from the cycle the target is due to leave its queue. Every write comes after the target
  // entered the table, so its first test saw the old width.
  int round_width[$] = '{12, 8, 16, 11, 13};
  int round_cut[$] = '{0, 0, 0, 0, 2};
  int round_offset[$] = '{-1, -3, -40, 0, -2};

  int take_rel = -1;  // target due to leave its queue, cycles after the first frame is queued
  bit pps_step;

  task automatic wait_after(longint pos);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), pos) < 0) tb_top.u_env.wait_now(pos);
  endtask

  function automatic string outcome_name(int outcome);
    /*verilator no_inline_task*/
    return outcome == OUT_ACCEPTED ? "accepted" : "range-rejected";
  endfunction

  // Every PRB of a range in frames of at most CHUNK PRBs, at the width of the slot
  task automatic send_range(int layer, int sym_idx, int first, int count);
    /*verilator no_inline_task*/
    for (int p = first; p < first + count; p += CHUNK)
      tb_top.u_env.send_uplane(0, layer, sym_idx, p, first + count - p < CHUNK ?
                               first + count - p : CHUNK);
  endtask

  // ONE ROUND
  // The write sets the width of slot x to new_width and its size to new_prb. The block's outcome,
  // read from the counters, must be the model's, which sees the target's first test before the
  // write and its queue exit before or after the write as the specification's rule for PREADY
  // and that cycle says. Symbol 0 of x then plays the busy section and an accepted target from
  // U-plane at the new width, while a U-plane frame at the old width is malformed.
  task automatic round(int x, int layer, int old_prb, int new_prb, int new_width, int write_rel,
                       output int outcome);
    int target_id;
    int target_first;
    int old_width;
    int slot_w;
    int result;
    int expected;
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
    tb_top.u_tests_pop_race.wait_quiet();
    tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - DL_ROUND_LEAD), 0, pps_step);
    if (!pps_step) tb_fail({what, ": forward step not seen by the testbench"});
    wait_after(tadd(air_of(x * 14), P - DL_SEND_LEAD));
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_tests_pop_race.arm_rise(what);

    // Busy section, overlap and target on the phase grid, then the step back and the write
    busy = tb_top.u_tests_pop_race.cplane(M_DL, layer, x, 0, 14, 1, 0, BUSY_PRBS, beams[layer], 1);
    overlap = tb_top.u_tests_pop_race.cplane(M_DL, layer, x, 0, 1, 2, 0, TARGET_PRBS,
                                             beams[layer], 1);
    target = tb_top.u_tests_pop_race.cplane(M_DL, layer, x, 0, 1, target_id, target_first,
                                            TARGET_PRBS, beams[(layer + 1) % NLAYER], 0);
    push_cyc = tb_top.u_tests_pop_race.grid_cycle();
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
    tb_top.u_tests_pop_race.car_write(push_cyc + write_rel, new_prb, new_width, what, ready_cyc);
    tb_top.u_tests_pop_race.wait_rise(push_cyc, what);
    if (!pps_step) tb_fail({what, ": backward step not seen by the testbench"});
    if (target.last_cyc == 0 || target.last_cyc + ARRIVAL_GUARD > edge_cyc)
      tb_fail({what, ": the target arrived too close to the backward step"});
    if (ready_cyc < edge_cyc + 100) tb_fail({what, ": the write came too close to the step"});
    if (ready_cyc < target.last_cyc + RECEIVE_AFTER)
      tb_fail({what, ": the write came before the target entered the table"});
    slot_w = slot_of_sym(sym_at(now_at(ready_cyc)));
    if (slot_w != x - 2)
      tb_fail($sformatf("%s: CAR_CFG0 written in slot %0d, expected %0d", what, slot_w, x - 2));

    // The target is due 3 cycles before o_irq rises for the overlap. A write whose PREADY comes
    // just before the overlap was due delays both by a cycle.
    due_cyc  = tb_top.u_tests_pop_race.rise_cyc - 3;
    pred_cyc = take_rel < 0 ? due_cyc : push_cyc + take_rel;
    if (due_cyc != pred_cyc && !(due_cyc == pred_cyc + 1 && ready_cyc + 1 < pred_cyc))
      tb_fail($sformatf(
              "%s: the target was due to leave its queue %0d cycles after the first frame, expected %0d with PREADY at %0d",
              what,
              due_cyc - push_cyc,
              pred_cyc - push_cyc,
              ready_cyc - push_cyc
              ));
    if (take_rel < 0) take_rel = int'(due_cyc - push_cyc);
    take_cyc = longint'(gfh_dpi_queue_take(int'(pmod(ready_cyc)), int'(pmod(due_cyc))));

    // Fate of the target from the counters, against a model that has not seen it
    tb_top.u_env.wait_cycles(SETTLE);
    tb_top.u_tests_pop_race.read_outcome(M_DL, what, outcome);

    // The model takes the target's first test with the old width, then its queue exit
    arrival = pmod(old_ref_pos + target.last_cyc - old_ref_cyc);
    result = tb_top.u_tests_race.model_frame(target, arrival, 1);
    if (result != M_RX_HELD) tb_fail({what, ": the target fails the model's receive checks"});
    if (gfh_dpi_change_seen(int'(pmod(ready_cyc + 1)), int'(pmod(take_cyc))) != 0) begin
      tb_top.u_tests_race.follow_carrier(slot_w, new_prb, new_width);
      result = gfh_dpi_section_add(M_DL, layer, x, 0, 1, target_id, target_first, TARGET_PRBS,
                                   old_width, beams[(layer + 1) % NLAYER], int'(arrival));
    end else begin
      result = gfh_dpi_section_add(M_DL, layer, x, 0, 1, target_id, target_first, TARGET_PRBS,
                                   old_width, beams[(layer + 1) % NLAYER], int'(arrival));
      tb_top.u_tests_race.follow_carrier(slot_w, new_prb, new_width);
    end
    if (result == M_SECT_ACCEPT) expected = OUT_ACCEPTED;
    else if (result == M_SECT_REJ_RANGE) expected = OUT_RANGE;
    else tb_fail($sformatf("%s: the model gives the target the section outcome %0d", what, result));

    tb_info($sformatf(
            "%s: CAR_CFG0 width %0d to %0d, %0d to %0d PRBs, PREADY %0d cycles from the target's due cycle: %s",
            what,
            old_width,
            new_width,
            old_prb,
            new_prb,
            ready_cyc - due_cyc,
            outcome_name(
            outcome
            )));
    if (outcome != expected)
      tb_fail($sformatf(
              "%s: the target was %s, the model has it %s",
              what,
              outcome_name(outcome),
              outcome_name(expected)
              ));
    tb_top.u_env.check_model_counters(what);
    tb_top.u_tests_pop_race.check_flags(what);

    // Symbol 0 of x at the new width, and one frame at the old width
    if (cyc_now() < edge_cyc + DL_PLAY_AFTER)
      tb_top.u_env.wait_cycles(edge_cyc + DL_PLAY_AFTER - cyc_now());
    tb_top.u_tests_pop_race.wait_quiet();
    tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - dl_open_cyc() + MARGIN), 0, pps_step);
    if (!pps_step) tb_fail({what, ": play-out step not seen by the testbench"});
    send_range(layer, x * 14, 0, BUSY_PRBS);
    send_range(layer, x * 14, target_first, (new_prb < old_prb ? new_prb : old_prb) - target_first);
    tb_top.u_env.send_uplane(0, (layer + 1) % NLAYER, x * 14, 0, 1, 0, old_width);
    tb_top.u_env.wait_played(x * 14);
  endtask

  // DOWNLINK WIDTH CHANGE AGAINST A QUEUED SECTION
  task automatic dl_width_queue();
    int x;
    int prb;
    int layer;
    int outcome;
    int counts[OUT_RANGE+1];
    /*verilator no_inline_task*/
    watchdog_cycles = 3_000_000;
    x = 4100;
    tb_top.u_tests_dl.setup(273, NLAYER, 9, x * 14, 0, DL_ROUND_LEAD);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);
    tb_top.u_mac.rx_wire_pacing = 0;
    prb = 273;
    layer = 0;

    // Calibration with the write long after the pop, then the planned rounds
    x += SLOT_GAP;
    round(x, layer, prb, prb, 10, DL_CAL_WRITE, outcome);
    counts[outcome]++;
    if (outcome != OUT_ACCEPTED) tb_fail("the calibration round's target was not accepted");
    foreach (round_width[i]) begin
      x += SLOT_GAP;
      layer = (layer + 1) % NLAYER;
      round(x, layer, prb, prb - round_cut[i], round_width[i], take_rel + round_offset[i], outcome);
      counts[outcome]++;
      prb -= round_cut[i];
    end
    tb_info($sformatf("rounds: %0d accepted, %0d range-rejected", counts[OUT_ACCEPTED],
                      counts[OUT_RANGE]));
    if (counts[OUT_RANGE] != 1) tb_fail("only the round that cuts the target's PRBs may reject it");
    tb_top.u_tests_dl.finish(x * 14, 0);
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
    tb_top.u_env.expect_counter(C_CPLANE_DROP, 0, "C-plane drop");
  endtask

endmodule
