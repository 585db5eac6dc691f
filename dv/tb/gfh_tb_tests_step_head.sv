`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_step_head;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int PRB = 273;
  localparam int PACKET_BEATS = PRB * BEATS_PER_PRB;
  localparam int BEAM = 17;
  localparam int STREAM = 0;  // carrier 0, layer 0, the only layer enabled
  localparam int PLAN_LEAD = 200;  // cycles from planning a round to its first frame
  // Core and MAC clocks come back to the same phase every 640 core cycles, so frames queued on
  // that grid reach the core at the same cycle relative to the queueing.
  localparam int PHASE = 640;
  localparam int QUIET_SPAN = 2000;  // no play-out start this soon after a step is planned
  localparam int RISE_WAIT = 8000;  // longest wait for o_irq after the frames
  localparam int N_TOL = 3;  // N is known from TIME_CYCLE reads to a few cycles
  localparam int HEAD_WINDOW = 40;  // the head is chosen at the latest in cycle E + 40
  localparam int LATE_START = 128;  // a late head starts at most this long after E
  localparam int LAT_TOL = 2;
  localparam int HEAD_SETTLE = 600;
  localparam int LOCK_LEAD = 60000;  // lock, before air time of symbol 0 of the commit slot  // the new head takes effect in the ring at most 400 after D  // first radio TX beat against the start seen in normal play-out

  // Queued-section walk: a 14-symbol section of BUSY_PRBS PRBs, a one-symbol section on symbol
  // 2 that overlaps it, and the target on the PRBs above, all for slot x and back to back.
  localparam int BUSY_PRBS = 200;
  localparam int OVERLAP_SYM = 2;  // the last symbol whose window is open when the frames arrive
  localparam int TARGET_SYMS = 3;
  localparam int TARGET_PRBS = PRB - BUSY_PRBS;
  localparam int WALK_ROUND_LEAD = 68000;  // forward step of a round, before air(x)
  // Frames queued this long before air(x), once symbol 13 of x - 1 has left radio TX
  localparam int WALK_SEND_LEAD = 31000;
  // The step lands here after air(x), so symbols 0 and 1 are passed over and 2 is the new head
  localparam int WALK_LAND = 8000;
  localparam int WALK_CAL_EDGE = 900;  // PPS edge of the calibration round, after queueing
  // The target's last MAC beat comes at least this long before the edge, so its arrival time is
  // taken in the time before the step.
  localparam int ARRIVAL_GUARD = 20;

  // Head-window rounds: symbol OLD_SYM of the slot is on radio TX when the step comes
  localparam int OLD_SYM = 4;
  localparam int BACK_OLD_SYM = 12;
  localparam int BACK_DISTANCE = 10;  // a backward step makes this many symbols before the old one
  localparam int WIN_ROUND_LEAD = 20000;  // forward step of a round, before the old play-out start
  localparam int WIN_SEND_LEAD = 16500;  // sections and U-plane, before the old play-out start
  localparam int HOLD_TO_EDGE = 200;  // PPS edge after the PHY starts to hold tready low
  localparam int MANY_LEFT = 2000;  // beats left when the hold starts, the last 64 come after N
  localparam int FEW_LEFT = 32;  // or the last 64 have started before N
  localparam int HOLD_MANY = 1000;  // cycles held after N
  localparam int HOLD_FEW = 3000;

  // Late old symbol: held from 3,000 beats left until now passes air(m) + 12,000, then stepped
  // back by 5,000 cycles and released 3,000 cycles after N
  localparam int WIDE_OPEN_NS = 208334;  // 128,000 cycles, inside the DL_OPEN limit
  localparam int LATE_LEFT = 3000;
  localparam int LATE_EDGE = 12000;
  localparam int LATE_BACK = 5000;
  localparam int LATE_HOLD = 3000;

  // Where the candidate's play-out start is placed
  localparam int AT_BEFORE = 0;  // this many cycles before max(N, last 64 beats)
  localparam int AT_INSIDE = 1;  // this many cycles after max(N, last 64 beats)
  localparam int AT_AFTER = 2;  // this many cycles after E + 40

  typedef struct {
    int sym;  // symbol in slot, from tuser
    longint first_cyc;
    longint last_cyc;
    longint last64_cyc;  // first cycle with at most 64 beats of the packet left
    int beats;
    bit [PRB-1:0] signal;  // PRBs with a non-zero RE
  } packet_t;

  typedef struct {
    bit backward;
    int left;
    int hold;
    int place;
    int offset;
  } window_case_t;

  window_case_t window_plan[$] = '{
      '{0, MANY_LEFT, HOLD_MANY, AT_AFTER, 300},
      '{0, MANY_LEFT, HOLD_MANY, AT_BEFORE, 8},
      '{0, MANY_LEFT, HOLD_MANY, AT_INSIDE, 10},
      '{0, MANY_LEFT, HOLD_MANY, AT_INSIDE, 50},
      '{0, MANY_LEFT, HOLD_MANY, AT_INSIDE, 95},
      '{0, MANY_LEFT, HOLD_MANY, AT_AFTER, 8},
      '{0, FEW_LEFT, HOLD_FEW, AT_BEFORE, 100},
      '{0, FEW_LEFT, HOLD_FEW, AT_INSIDE, 1500},
      '{0, FEW_LEFT, HOLD_FEW, AT_AFTER, 8},
      '{1, MANY_LEFT, HOLD_MANY, AT_BEFORE, 8},
      '{1, MANY_LEFT, HOLD_MANY, AT_INSIDE, 50},
      '{1, MANY_LEFT, HOLD_MANY, AT_AFTER, 8},
      '{1, FEW_LEFT, HOLD_FEW, AT_INSIDE, 1500}
  };

  packet_t packets[$];
  packet_t current;
  bit packet_open;
  bit monitor_on;

  bit pps_step;
  int step_latency;
  int first_beat_lat = -1;  // play-out start to first radio TX beat, from normal play-out
  int take_rel = -1;  // target due to leave its queue, after the first frame is queued
  int last_rel = -1;  // target's last MAC beat, after the first frame is queued
  string failures;
  string last_failed;
  int failed_rounds;

  // RADIO TX MONITOR
  task automatic rtx_monitor();
    /*verilator no_inline_task*/
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.rst_n !== 1'b1) begin
        packet_open = 0;
        continue;
      end
      if (tb_top.rtx_tvalid === 1'b1 && tb_top.rtx_tready === 1'b1) begin
        longint beat_cyc;
        beat_cyc = cyc_now() - 1;
        if (!packet_open) begin
          packet_open = 1;
          current = '{sym: int'(tb_top.rtx_tuser[7:4]), first_cyc: beat_cyc, last_cyc: -1,
                      last64_cyc: -1, beats: 0, signal: '0};
        end
        if (tb_top.rtx_tuser[0] !== 1'b0) tb_fail("radio TX beat of carrier 1, which is disabled");
        if (tb_top.rtx_tdata != '0 && current.beats < PACKET_BEATS)
          current.signal[current.beats/BEATS_PER_PRB] = 1'b1;
        current.beats++;
        if (PACKET_BEATS - current.beats == 64) current.last64_cyc = beat_cyc + 1;
        if (tb_top.rtx_tlast === 1'b1) begin
          current.last_cyc = beat_cyc;
          packets.push_back(current);
          packet_open = 0;
          if (current.beats != PACKET_BEATS)
            tb_fail($sformatf("radio TX packet of symbol %0d with %0d beats, expected %0d",
                              current.sym, current.beats, PACKET_BEATS));
        end
      end
    end
  endtask

  // COMMON STEPS
  // Carrier 0 alone at 273 PRBs and one layer. Its beam is committed for the slot before the first
  // round, whose symbol 0 then plays, because a step that passed over the boundary of the target
  // would leave the commit pending. The test follows radio TX itself, so the model's play-out is
  // off.
  task automatic setup(int first_slot);
    int slot;
    logic [31:0] status;
    /*verilator no_inline_task*/
    slot = first_slot - 1;
    tb_top.u_timing.play_off = 1;
    tb_top.u_phy.dl_observe_only = 1;
    tb_top.u_phy.tx_ready_mode = 2;
    tb_top.u_env.power_on();
    tb_top.u_env.bringup(0, PRB, 1, 9);
    tb_top.u_env.weight_row_random(M_DL, 0, BEAM);
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);
    tb_top.u_env.lock_before(slot * 14, LOCK_LEAD);
    tb_top.u_mac.rx_wire_pacing = 0;
    if (!monitor_on) begin
      monitor_on = 1;
      fork
        rtx_monitor();
        tb_top.u_irq_rise.run();
      join_none
    end
    tb_top.u_tests_race.measure_step_latency();
    step_latency = tb_top.u_tests_race.step_latency;
    wait_after(tadd(start_pos_of(slot * 14), 100));
    tb_top.u_env.reg_read(A_STATUS, status);
    if (status[STATUS_DL_PENDING_BIT]) tb_fail("DL commit still pending after its boundary");
    failures = "";
    failed_rounds = 0;
  endtask

  task automatic wait_after(longint pos);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), pos) < 0) tb_top.u_env.wait_now(pos);
  endtask

  function automatic longint start_pos_of(int sym_idx);
    /*verilator no_inline_task*/
    return longint'(tadd(air_of(sym_idx), P - dl_playout_cyc()));
  endfunction

  // Waits until no packet is open on radio TX and no play-out starts within QUIET_SPAN cycles
  task automatic wait_quiet();
    longint start_pos;
    int sym;
    bit clear;
    /*verilator no_inline_task*/
    do begin
      while (packet_open || tb_top.rtx_tvalid === 1'b1) tb_top.u_env.wait_cycles(16);
      clear = 1;
      sym = sym_at(now_tb());
      for (int i = 0; i <= 2; i++) begin
        start_pos = start_pos_of(sym_wrap(sym + i));
        if (tdiff(start_pos, now_tb()) >= -200 && tdiff(start_pos, now_tb()) < QUIET_SPAN) begin
          tb_top.u_env.wait_now(tadd(start_pos, 200));
          clear = 0;
        end
      end
    end while (!clear);
  endtask

  // Forward step between two play-outs, so that it lands at pos
  task automatic jump_to(longint pos, string what);
    /*verilator no_inline_task*/
    wait_quiet();
    tb_top.u_timing.pps_at(pos, 0, pps_step);
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});
  endtask

  function automatic longint grid_cycle();
    longint cyc;
    /*verilator no_inline_task*/
    cyc = cyc_now() + PLAN_LEAD;
    return ((cyc + PHASE - 1) / PHASE) * PHASE;
  endfunction

  function automatic int count_ones(bit [PRB-1:0] bits, int first, int count);
    int total;
    /*verilator no_inline_task*/
    total = 0;
    for (int p = first; p < first + count; p++) total += int'(bits[p]);
    return total;
  endfunction

  // First packet of a symbol in slot whose first beat comes in [from, to), or -1
  function automatic int find_packet(int sym, longint from, longint to);
    /*verilator no_inline_task*/
    foreach (packets[i])
    if (packets[i].sym == sym && packets[i].first_cyc >= from && packets[i].first_cyc < to)
      return i;
    return -1;
  endfunction

  function automatic void round_fail(string what, string reason);
    /*verilator no_inline_task*/
    tb_info({"FAILED ", what, ": ", reason});
    failures = {failures, "\n  ", what, ": ", reason};
    if (what != last_failed) failed_rounds++;
    last_failed = what;
  endfunction

  task automatic report(int rounds);
    /*verilator no_inline_task*/
    if (failed_rounds > 0)
      tb_fail($sformatf("%0d of %0d rounds failed:%s", failed_rounds, rounds, failures));
  endtask

  // DL SECTION QUEUED WHILE PLAY-OUT PASSES ITS SYMBOL
  // Around air(x) - 31,000 the busy section, the overlap on symbol 2 and the target are queued
  // back to back.
  // The target covers PRBs 200 to 272 of symbols 0 to 2 and arrives in time. A PPS then steps time
  // forward to air(x) + 8,000, so symbols 0 and 1 are passed over and symbol 2 is the new head.
  // With no old symbol on radio TX the head is chosen in [N, N + 40]. The target leaves its queue
  // in T, 3 cycles before o_irq rises for the overlap. One that leaves before N is in the table
  // when its symbols are passed over, and one that leaves after N + 40 finds its first symbol
  // passed over and is rejected late. In between either is right. The U-plane of symbol 2 is sent
  // after the step. Every PRB that a section allocates is played or counted missing, exactly once.
  task automatic walk_round(int x, int delta_plan, bit calibrate);
    string what;
    longint air_x;
    longint push_cyc;
    longint edge_cyc;
    longint take_cyc;
    longint n_cyc;
    longint limit_cyc;
    longint sec;
    int unsigned ns;
    int delta;
    int index;
    int played_busy;
    int played_target;
    bit rejected;
    longint expected_missing;
    longint expected_unscheduled;
    dl_counts_t opening;
    dl_counts_t closing;
    rx_frame busy;
    rx_frame overlap;
    rx_frame target;
    /*verilator no_inline_task*/
    what = $sformatf("slot %0d", x);
    air_x = air_of(x * 14);
    jump_to(tadd(air_x, P - WALK_ROUND_LEAD), what);
    wait_after(tadd(air_x, P - WALK_SEND_LEAD));
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_env.read_dl_counts(STREAM, opening);
    tb_top.u_irq_rise.arm(what);

    busy = tb_top.u_env.cplane_frame(M_DL, 0, 0, x, 0, 14, 1, 0, BUSY_PRBS, BEAM);
    overlap = tb_top.u_env.cplane_frame(M_DL, 0, 0, x, OVERLAP_SYM, 1, 2, 0, 4, BEAM);
    target = tb_top.u_env.cplane_frame(M_DL, 0, 0, x, 0, TARGET_SYMS, 3, BUSY_PRBS, TARGET_PRBS,
                                       BEAM);
    push_cyc = grid_cycle();
    if (calibrate) begin
      edge_cyc = push_cyc + WALK_CAL_EDGE;
    end else begin
      delta = delta_plan;
      if (take_rel - delta - (step_latency - 1) < last_rel + ARRIVAL_GUARD)
        delta = take_rel - (step_latency - 1) - last_rel - ARRIVAL_GUARD;
      edge_cyc = push_cyc + take_rel - delta - (step_latency - 1);
    end
    pos_tod(tadd(air_x, WALK_LAND), 0, sec, ns);
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
    join_none
    tb_top.u_env.wait_cycles(push_cyc - cyc_now());
    tb_top.u_mac.send(busy);
    tb_top.u_mac.send(overlap);
    tb_top.u_mac.send(target);
    tb_top.u_irq_rise.wait_rise(push_cyc, RISE_WAIT, what);
    take_cyc = tb_top.u_irq_rise.rise_cyc - 3;
    while (cyc_now() < edge_cyc + 1400) @(posedge tb_top.clk);
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});
    if (target.last_cyc == 0 || target.last_cyc + ARRIVAL_GUARD > edge_cyc)
      tb_fail({what, ": the target arrived too close to the step"});
    if (calibrate) begin
      if (take_cyc > edge_cyc - 100) tb_fail({what, ": the calibration round's target left too late"});
      take_rel = int'(take_cyc - push_cyc);
      last_rel = int'(target.last_cyc - push_cyc);
    end
    n_cyc = edge_cyc + step_latency - 1;
    delta = int'(take_cyc - n_cyc);

    // U-plane of symbol 2, then the slot plays out
    tb_top.u_env.send_uplane(0, 0, x * 14 + 2, 0, BUSY_PRBS);
    tb_top.u_env.send_uplane(0, 0, x * 14 + 2, BUSY_PRBS, TARGET_PRBS);
    wait_after(tadd(start_pos_of((x + 1) * 14), 1000));
    tb_top.u_env.read_dl_counts(STREAM, closing);
    rejected = closing.rej_late != opening.rej_late;
    limit_cyc = cyc_now() - 1000;

    // Symbols 0 and 1 are never played, symbol 2 is, and 3 to 13 carry nothing received
    if (find_packet(0, edge_cyc, limit_cyc) >= 0 || find_packet(1, edge_cyc, limit_cyc) >= 0)
      round_fail(what, "a symbol that the step passed over reached radio TX");
    index = find_packet(2, edge_cyc, limit_cyc);
    played_busy = 0;
    played_target = 0;
    if (index < 0) begin
      round_fail(what, "symbol 2, the new head, never reached radio TX");
    end else begin
      played_busy   = count_ones(packets[index].signal, 0, BUSY_PRBS);
      played_target = count_ones(packets[index].signal, BUSY_PRBS, TARGET_PRBS);
    end
    for (int k = 3; k < 14; k++) begin
      int other;
      other = find_packet(k, edge_cyc, limit_cyc);
      if (other < 0) round_fail(what, $sformatf("symbol %0d never reached radio TX", k));
      else if (packets[other].signal != '0)
        round_fail(what, $sformatf("symbol %0d, with no U-plane, played signal", k));
    end

    // Per-PRB accounting of both sections, and the target's own outcome
    expected_missing = 14 * BUSY_PRBS - played_busy;
    expected_unscheduled = 0;
    if (rejected) expected_unscheduled = TARGET_PRBS - played_target;
    else expected_missing += TARGET_SYMS * TARGET_PRBS - played_target;
    tb_info($sformatf(
            "%s: target left its queue %0d cycles after N (%0d after the first frame), %s; symbol 2 played %0d busy and %0d target PRBs, MISSING +%0d, UNSCHEDULED +%0d",
            what,
            delta,
            take_cyc - push_cyc,
            rejected ? "rejected late" : "accepted",
            played_busy,
            played_target,
            closing.missing - opening.missing,
            closing.unscheduled - opening.unscheduled
            ));
    if (closing.rej_overlap - opening.rej_overlap != 1)
      round_fail(what, $sformatf("%0d overlap rejections, expected 1",
                                 closing.rej_overlap - opening.rej_overlap));
    if (closing.rej_late - opening.rej_late > 1 || closing.rej_slot != opening.rej_slot)
      round_fail(what, $sformatf("%0d late and %0d slot rejections, expected at most one late",
                                 closing.rej_late - opening.rej_late,
                                 closing.rej_slot - opening.rej_slot));
    if (delta < -N_TOL && rejected)
      round_fail(what, $sformatf("target left its queue %0d cycles before N but was rejected late",
                                 -delta));
    if (delta > HEAD_WINDOW + N_TOL && !rejected)
      round_fail(what, $sformatf(
                 "target left its queue %0d cycles after N, once its first symbol was passed over, but was accepted",
                 delta));
    if (played_busy != BUSY_PRBS)
      round_fail(what, $sformatf("symbol 2 played %0d of the busy section's %0d PRBs", played_busy,
                                 BUSY_PRBS));
    if (rejected && played_target != 0)
      round_fail(what, $sformatf("the rejected target played %0d PRBs", played_target));
    if (!rejected && played_target != TARGET_PRBS)
      round_fail(what, $sformatf("the accepted target played %0d of its %0d PRBs in symbol 2",
                                 played_target, TARGET_PRBS));
    if (closing.missing - opening.missing != expected_missing)
      round_fail(what, $sformatf(
                 "MISSING of stream 0 rose by %0d, expected %0d for the PRBs allocated and not played (target %s)",
                 closing.missing - opening.missing,
                 expected_missing,
                 rejected ? "rejected" : "accepted"
                 ));
    if (closing.unscheduled - opening.unscheduled != expected_unscheduled)
      round_fail(what, $sformatf("UNSCHEDULED of stream 0 rose by %0d, expected %0d",
                                 closing.unscheduled - opening.unscheduled, expected_unscheduled));
    if (closing.underrun != opening.underrun || closing.early != opening.early ||
        closing.late != opening.late || closing.duplicate != opening.duplicate)
      round_fail(what, "UNDERRUN, EARLY, LATE or DUPLICATE changed");
  endtask

  task automatic dl_step_queued_walk();
    int deltas[$] = '{-200, -20, 0, 15, 30, 45, 80, 150};
    int x;
    /*verilator no_inline_task*/
    watchdog_cycles = 5_000_000;
    x = 3000;
    setup(x);
    walk_round(x, 0, 1);
    foreach (deltas[i]) begin
      x += 4;
      walk_round(x, deltas[i], 0);
    end
    report(deltas.size() + 1);
  endtask

  // HEAD CHOICE AFTER A STEP WITH AN OLD SYMBOL ON RADIO TX
  // The old symbol m plays with the PHY holding tready low from the cycle in which left beats of
  // it remain, and the PPS edge comes during the hold. tready is released hold cycles after N, so
  // E follows. The step lands so that the play-out start of the candidate c falls at the planned
  // place. A forward step makes c = m + 2, so m + 1 is always passed over, and m, m + 1 and c have
  // a full-band section and their U-plane. A backward step makes c = m - 10, with nothing
  // allocated. The candidate is passed over when its start is before max(N, last 64 beats), played
  // at its start when that is after E + 40, and either in between. The symbol after it is then
  // the head or follows it, and plays at its own start.
  task automatic window_round(int y, bit backward, int left, int hold, int place, int offset);
    string what;
    int m;
    int cand;
    int index;
    int next_index;
    int old_index;
    longint old_start;
    longint old_start_cyc;
    longint hold_cyc;
    longint edge_cyc;
    longint n_cyc;
    longint e_cyc;
    longint low_cyc;
    longint cand_cyc;
    longint plan_e;
    longint plan_low;
    longint plan_cand;
    longint land;
    longint sec;
    int unsigned ns;
    bit played;
    longint expected_missing;
    longint expected_underrun;
    dl_counts_t opening;
    dl_counts_t closing;
    logic [31:0] irq_status;
    /*verilator no_inline_task*/
    m = y * 14 + (backward ? BACK_OLD_SYM : OLD_SYM);
    cand = backward ? m - BACK_DISTANCE : m + 2;
    what = $sformatf("%s step, symbol %0d of slot %0d on radio TX with %0d beats left, %s %0d",
                     backward ? "backward" : "forward", m % 14, y, left,
                     place == AT_BEFORE ? "start before the lower bound by" :
                     place == AT_INSIDE ? "start after the lower bound by" :
                     "start after E + 40 by", offset);
    old_start = start_pos_of(m);
    jump_to(tadd(old_start, P - WIN_ROUND_LEAD), what);
    wait_after(tadd(old_start, P - WIN_SEND_LEAD));
    old_start_cyc = cyc_of(old_start, cyc_now());
    if (!backward) begin
      tb_top.u_env.send_cplane(M_DL, 0, 0, y, m % 14, 3, 7, 0, PRB, BEAM);
      for (int k = 0; k < 3; k++) tb_top.u_env.send_uplane(0, 0, m + k, 0, PRB);
    end
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    tb_top.u_env.read_dl_counts(STREAM, opening);

    // Hold once left beats remain, step during the hold
    while (!(packet_open && current.sym == m % 14 && current.beats >= PACKET_BEATS - left)) begin
      if (cyc_now() > old_start_cyc + 2 * PACKET_BEATS)
        tb_fail({what, ": the old symbol never reached radio TX"});
      @(posedge tb_top.clk);
    end
    tb_top.u_phy.tx_hold = 1;
    hold_cyc = cyc_now();
    edge_cyc = hold_cyc + HOLD_TO_EDGE;
    n_cyc = edge_cyc + step_latency - 1;

    // The beats taken before the hold reaches the port are counted from the monitor later, so the
    // plan takes the left figure. It is checked against what happened before the round is judged.
    plan_e = n_cyc + hold + left;
    plan_low = left > 64 ? plan_e - 64 : n_cyc;
    if (plan_low < n_cyc) plan_low = n_cyc;
    case (place)
      AT_BEFORE: plan_cand = plan_low - offset;
      AT_INSIDE: plan_cand = plan_low + offset;
      default: plan_cand = plan_e + HEAD_WINDOW + offset;
    endcase
    land = pmod(start_pos_of(cand) - (plan_cand - edge_cyc));
    pos_tod(land, 0, sec, ns);
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
    join_none
    tb_top.u_env.wait_cycles(n_cyc + hold - cyc_now());
    tb_top.u_phy.tx_hold = 0;
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});

    // Past the symbol after the candidate
    cand_cyc = edge_cyc + tdiff(start_pos_of(cand), land);
    tb_top.u_env.wait_cycles(cand_cyc + 21920 + PACKET_BEATS + 2000 - cyc_now());
    tb_top.u_env.read_dl_counts(STREAM, closing);
    tb_top.u_env.reg_read(A_IRQ_STATUS, irq_status);

    old_index = -1;
    foreach (packets[i]) if (packets[i].first_cyc < edge_cyc && packets[i].last_cyc > edge_cyc)
      old_index = i;
    if (old_index < 0 || packets[old_index].sym != m % 14)
      tb_fail({what, ": the old symbol's packet was not open at the step"});
    e_cyc   = packets[old_index].last_cyc;
    low_cyc = packets[old_index].last64_cyc;
    if (low_cyc < n_cyc) low_cyc = n_cyc;
    if (first_beat_lat < 0)
      first_beat_lat = int'(packets[old_index].first_cyc - old_start_cyc);
    if (packets[old_index].first_cyc - old_start_cyc != first_beat_lat)
      round_fail(what, $sformatf("the old symbol's first beat came %0d cycles after its start",
                                 packets[old_index].first_cyc - old_start_cyc));
    if (e_cyc - plan_e > 3 || plan_e - e_cyc > 3 || low_cyc - plan_low > 3 || plan_low - low_cyc > 3)
      tb_fail($sformatf("%s: E came %0d and the lower bound %0d cycles from the plan", what,
                        e_cyc - plan_e, low_cyc - plan_low));

    index = find_packet(cand % 14, n_cyc, cand_cyc + 21920);
    played = index >= 0;
    next_index = find_packet((cand + 1) % 14, n_cyc, cyc_now());
    tb_info($sformatf(
            "%s: candidate start %0d cycles after N, lower bound %0d, E %0d; %s",
            what,
            cand_cyc - n_cyc,
            low_cyc - n_cyc,
            e_cyc - n_cyc,
            played ? $sformatf("played from %0d", packets[index].first_cyc - n_cyc) : "passed over"
            ));

    // Head choice
    if (cand_cyc < low_cyc - N_TOL && played)
      round_fail(what, $sformatf(
                 "symbol %0d, whose play-out start came %0d cycles before max(N, last 64 beats), was played",
                 cand % 14,
                 low_cyc - cand_cyc
                 ));
    if (cand_cyc > e_cyc + HEAD_WINDOW + N_TOL && !played)
      round_fail(what, $sformatf(
                 "symbol %0d, whose play-out start came %0d cycles after E + 40, was passed over",
                 cand % 14,
                 cand_cyc - e_cyc - HEAD_WINDOW
                 ));
    if (played) begin
      longint latest;
      latest = (cand_cyc > e_cyc + LATE_START ? cand_cyc : e_cyc + LATE_START) + first_beat_lat;
      if (packets[index].first_cyc < cand_cyc + first_beat_lat - LAT_TOL ||
          packets[index].first_cyc > latest + LAT_TOL)
        round_fail(what, $sformatf(
                   "the head's first beat came %0d cycles after its play-out start, allowed %0d to %0d",
                   packets[index].first_cyc - cand_cyc,
                   first_beat_lat - LAT_TOL,
                   latest + LAT_TOL - cand_cyc
                   ));
    end
    if (next_index < 0) begin
      round_fail(what, $sformatf("symbol %0d never reached radio TX", (cand + 1) % 14));
    end else if (packets[next_index].first_cyc - (cand_cyc + tdiff(start_pos_of(cand + 1),
                                                                  start_pos_of(cand)))
                 - first_beat_lat > LAT_TOL ||
                 packets[next_index].first_cyc - (cand_cyc + tdiff(start_pos_of(cand + 1),
                                                                  start_pos_of(cand)))
                 - first_beat_lat < -LAT_TOL) begin
      round_fail(what, $sformatf("symbol %0d did not start at its play-out start", (cand + 1) % 14));
    end

    // Old symbol whole, and the candidate whole or counted missing
    if (!backward && count_ones(packets[old_index].signal, 0, PRB) != PRB)
      round_fail(what, "the old symbol did not play all its PRBs");
    if (!backward && played && count_ones(packets[index].signal, 0, PRB) != PRB)
      round_fail(what, $sformatf("symbol %0d played %0d of its %0d PRBs", cand % 14, count_ones(
                                 packets[index].signal, 0, PRB), PRB));
    if (find_packet((m + 1) % 14, n_cyc, cyc_now()) >= 0 && !backward)
      round_fail(what, $sformatf("symbol %0d, passed over, reached radio TX", (m + 1) % 14));
    expected_missing = backward ? 0 : PRB + (played ? 0 : PRB);
    if (closing.missing - opening.missing != expected_missing)
      round_fail(what, $sformatf("MISSING of stream 0 rose by %0d, expected %0d (candidate %s)",
                                 closing.missing - opening.missing, expected_missing,
                                 played ? "played" : "passed over"));

    // The old packet meets its deadline in the stepped time
    expected_underrun = 0;
    if (e_cyc >= n_cyc + 2 &&
        tdiff(now_at(e_cyc), tadd(air_of(m), P - DEADLINE_LEAD_CYC)) >= 0)
      expected_underrun = 1;
    if (closing.underrun - opening.underrun != expected_underrun)
      round_fail(what, $sformatf("UNDERRUN rose by %0d, expected %0d", closing.underrun -
                                 opening.underrun, expected_underrun));
    if (irq_status[IRQ_UNDERRUN] != (expected_underrun != 0))
      round_fail(what, $sformatf("IRQ_STATUS.UNDERRUN is %0d", irq_status[IRQ_UNDERRUN]));
    if (closing.early != opening.early || closing.late != opening.late ||
        closing.duplicate != opening.duplicate || closing.unscheduled != opening.unscheduled)
      round_fail(what, "EARLY, LATE, DUPLICATE or UNSCHEDULED changed");
  endtask

  task automatic dl_step_head_window();
    int y;
    int rounds;
    /*verilator no_inline_task*/
    watchdog_cycles = 5_000_000;
    y = 3300;
    setup(y);
    rounds = 0;
    foreach (window_plan[i]) begin
      window_round(y, window_plan[i].backward, window_plan[i].left, window_plan[i].hold,
                   window_plan[i].place, window_plan[i].offset);
      y += 3;
      rounds++;
    end
    report(rounds);
  endtask


  // EARLY AGAINST THE OLD SYMBOL AFTER A BACKWARD STEP
  // The DL window is opened to 128,000 cycles, so the U-plane of symbol m + 6 is in its window from
  // air(m) + 3,520 on. Symbol m (2 of slot z) plays late: the PHY holds tready low with 3,000
  // beats of it left until "now" is past air(m) + 12,000, and a PPS steps time back by 5,000
  // cycles during the hold. The section of m + 6 and a U-plane frame of its PRB 0 then arrive while
  // m is still read from the ring, so the head is still m and PRB 0 is early. Once m has left radio
  // TX and the new head m + 2 has taken effect, PRB 1 of m + 6 is kept. Symbol m + 6 plays PRB 1 and counts
  // PRB 0 missing.
  task automatic dl_step_back_early();
    string what;
    int z;
    int m;
    int index;
    longint old_start;
    longint old_start_cyc;
    longint edge_cyc;
    longint n_cyc;
    longint sec;
    int unsigned ns;
    dl_counts_t opening;
    dl_counts_t closing;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_000_000;
    z = 3700;
    m = z * 14 + 2;
    what = $sformatf("symbol %0d of slot %0d late on radio TX", m % 14, z);
    setup(z);
    tb_top.u_env.cfg_win_dl(WIDE_OPEN_NS, 40000, 30000);
    old_start = start_pos_of(m);
    jump_to(tadd(old_start, P - WIN_ROUND_LEAD), what);
    wait_after(tadd(old_start, P - WIN_SEND_LEAD));
    old_start_cyc = cyc_of(old_start, cyc_now());
    tb_top.u_env.send_cplane(M_DL, 0, 0, z, m % 14, 1, 7, 0, PRB, BEAM);
    tb_top.u_env.send_uplane(0, 0, m, 0, PRB);
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    tb_top.u_env.read_dl_counts(STREAM, opening);

    // m held past its air time, then the step back
    while (!(packet_open && current.sym == m % 14 && current.beats >= PACKET_BEATS - LATE_LEFT)) begin
      if (cyc_now() > old_start_cyc + 2 * PACKET_BEATS)
        tb_fail({what, ": the old symbol never reached radio TX"});
      @(posedge tb_top.clk);
    end
    tb_top.u_phy.tx_hold = 1;
    edge_cyc = cyc_of(tadd(air_of(m), LATE_EDGE), cyc_now());
    n_cyc = edge_cyc + step_latency - 1;
    pos_tod(tadd(air_of(m), LATE_EDGE - LATE_BACK), 0, sec, ns);
    tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
    if (!pps_step) tb_fail({what, ": step not seen by the testbench"});

    // Section of m + 6 and its PRB 0 while m is held
    tb_top.u_env.send_cplane(M_DL, 0, 0, z, (m + 6) % 14, 1, 8, 0, 2, BEAM);
    tb_top.u_env.send_uplane(0, 0, m + 6, 0, 1);
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_env.wait_cycles(200);
    if (!packet_open || current.sym != m % 14)
      tb_fail({what, ": the old symbol left radio TX before PRB 0 of the symbol 6 after it arrived"});
    tb_top.u_env.wait_cycles(n_cyc + LATE_HOLD - cyc_now());
    tb_top.u_phy.tx_hold = 0;
    while (packet_open) @(posedge tb_top.clk);
    tb_top.u_env.wait_cycles(HEAD_WINDOW + HEAD_SETTLE);
    tb_top.u_env.send_uplane(0, 0, m + 6, 1, 1);
    tb_top.u_env.wait_now(tadd(start_pos_of(m + 7), 1000));
    tb_top.u_env.read_dl_counts(STREAM, closing);

    index = find_packet((m + 6) % 14, n_cyc, cyc_now());
    if (index < 0) tb_fail({what, ": the symbol 6 after it never reached radio TX"});
    tb_info($sformatf("%s: symbol %0d played PRB 0 %0d and PRB 1 %0d, EARLY +%0d, MISSING +%0d",
                      what, (m + 6) % 14, packets[index].signal[0], packets[index].signal[1],
                      closing.early - opening.early, closing.missing - opening.missing));
    if (closing.early - opening.early != 1)
      round_fail(what, $sformatf(
                 "EARLY rose by %0d, expected 1 for PRB 0 of symbol %0d, which arrived while the old symbol was still read",
                 closing.early - opening.early, (m + 6) % 14));
    if (packets[index].signal[0] != 1'b0)
      round_fail(what, "PRB 0 of the symbol 6 after the old one was played");
    if (packets[index].signal[1] != 1'b1)
      round_fail(what, "PRB 1 of the symbol 6 after the old one, sent once the old one had left, was not played");
    if (count_ones(packets[index].signal, 2, PRB - 2) != 0)
      round_fail(what, "the symbol 6 after the old one played PRBs that nothing allocated");
    if (closing.missing - opening.missing != 1)
      round_fail(what, $sformatf("MISSING rose by %0d, expected 1 for PRB 0",
                                 closing.missing - opening.missing));
    if (closing.underrun - opening.underrun != 1)
      round_fail(what, $sformatf("UNDERRUN rose by %0d, expected 1 for the old symbol",
                                 closing.underrun - opening.underrun));
    if (closing.late != opening.late || closing.duplicate != opening.duplicate ||
        closing.unscheduled != opening.unscheduled || closing.rej_slot != opening.rej_slot ||
        closing.rej_late != opening.rej_late)
      round_fail(what, "LATE, DUPLICATE, UNSCHEDULED or a section rejection changed");
    report(1);
  endtask

endmodule
