`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_race;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int PLANE_DL_C = 0;  // sequence planes of the environment
  localparam int PLANE_UL_C = 2;
  localparam int MARGIN = 1229;  // 2 us
  localparam int SLOT_GAP = 4;  // slots between the target slots of two rounds
  localparam int ROUND_LEAD = 68000;  // forward step of a round, before air time of its slot
  localparam int SEND_LEAD = 60000;  // target sent, before that air time
  localparam int STEP_LEAD = 9000;  // the backward step lands this long before the slot before
  localparam int PLAN_LEAD = 100;  // cycles from planning a round to queueing its target
  localparam int PRB_STEP = 4;  // PRBs taken off the carrier by each round
  localparam int TIME_MATCH = 2;  // a TIME_CYCLE read this close to now shows the new time
  localparam int CAL_STEPS = 4;  // PPS events that measure when the block takes a step
  localparam int CAL_JUMP = 2000;  // forward step of each of them
  localparam int SETTLE = 4000;  // a section is in the table this long after its arrival
  // The arrival time is taken a few cycles after the last MAC beat, read here as at most 12. A DL
  // section whose last beat came longer before the step must not be rejected for its slot.
  localparam int ARRIVAL_MAX = 12;
  // The last MAC beat is timed in MAC cycles and crosses to the core, so outcomes of two writes
  // this close are not ordered.
  localparam int CROSSING_JITTER = 2;

  localparam int OUT_MALFORMED = 0;  // the write reached the receive checks first
  localparam int OUT_RANGE = 1;  // the write fell between the two checks
  localparam int OUT_ACCEPTED = 2;  // the write came after the section table
  localparam int OUT_SLOT = 3;  // the section met the consumer's slot after the step

  int beams[$] = '{17, 100, 511, 1023};

  // Step taken by the block, relative to the target's last MAC beat, and CAR_CFG0 PREADY relative
  // to that step. Every pair is one round.
  int step_after_last[$] = '{10, 13, 16, 19};
  int write_after_step[$] = '{2, 3, 4, 5, 6, 7, 9, 12};

  // Timing learnt while the test runs; each starts from a guess
  int step_latency = 20;  // PPS edge to the first cycle whose TIME_CYCLE shows the new time
  int mac_latency = 14;  // frame queued to its last MAC beat
  int write_length = 25;  // CAR_CFG0 write, setup cycle to PREADY
  bit pps_step;
  int outcomes[OUT_SLOT+1];

  // COMMON STEPS
  task automatic wait_after(longint pos);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), pos) < 0) tb_top.u_env.wait_now(pos);
  endtask

  function automatic int slot_counter(int dir);
    /*verilator no_inline_task*/
    return dir == M_DL ? C_DL_REJ_SLOT : C_UL_REJ_SLOT;
  endfunction

  function automatic int late_counter(int dir);
    /*verilator no_inline_task*/
    return dir == M_DL ? C_DL_REJ_LATE : C_UL_REJ_LATE;
  endfunction

  function automatic int range_counter(int dir);
    /*verilator no_inline_task*/
    return dir == M_DL ? C_DL_REJ_RANGE : C_UL_REJ_RANGE;
  endfunction

  function automatic int malformed_counter(int dir, int stream);
    /*verilator no_inline_task*/
    return dir == M_DL ? C_DL_STREAM + 8 * stream + CD_MALFORMED :
        C_UL_STREAM + 4 * stream + CU_MALFORMED;
  endfunction

  function automatic string outcome_name(int outcome);
    /*verilator no_inline_task*/
    case (outcome)
      OUT_MALFORMED: return "malformed at the receive checks";
      OUT_RANGE: return "range reject in the section table";
      OUT_ACCEPTED: return "accepted";
      default: return "slot reject after the step";
    endcase
  endfunction

  // Counter of the block less the model's
  task automatic excess(input int index, output int value);
    longint count;
    /*verilator no_inline_task*/
    tb_top.u_env.counter(index, count);
    value = int'(count) - int'(gfh_dpi_counter(index));
  endtask

  // Testbench mirror and model follow CAR_CFG0 written in slot slot_w
  function automatic void follow_carrier(int slot_w, int prb, int width);
    /*verilator no_inline_task*/
    car_old[0] = car_at(0, slot_w);
    car_new[0] = '{prb: prb, layers: NLAYER, width: width};
    car_eff[0] = (slot_w + 2) % SLOT_PER_PERIOD;
    car_pending[0] = 1;
    gfh_dpi_cfg_carrier(0, prb, NLAYER, width, car_eff[0]);
  endfunction

  function automatic int model_frame(rx_frame frame, longint arrival, bit hold);
    byte unsigned buffer[M_FRAME_BYTES];
    int result;
    /*verilator no_inline_task*/
    foreach (frame.data[i]) buffer[i] = frame.data[i];
    gfh_dpi_hold_sections(int'(hold));
    result = gfh_dpi_rx_frame(buffer, frame.data.size(), int'(arrival));
    gfh_dpi_hold_sections(0);
    return result;
  endfunction

  // STEP LATENCY
  // Small forward steps, each followed by back-to-back TIME_CYCLE reads from a later cycle. The
  // first read that shows the new time bounds the cycle in which the block takes a step. The
  // sample point inside a read comes from a read away from any step.
  task automatic measure_step_latency();
    logic [31:0] value;
    bit err;
    longint ready_cyc;
    longint edge_cyc;
    longint sec;
    int unsigned ns;
    int sample_offset;
    int seen_min;
    int unseen_max;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_read(A_TIME_CYCLE, value);
    sample_offset = int'(tdiff(longint'(value[30:0]), now_at(cyc_now() - 1)));
    seen_min = 1 << 30;
    unseen_max = -1;
    for (int phase = 0; phase < CAL_STEPS; phase++) begin
      @(posedge tb_top.clk);
      edge_cyc = cyc_now() + 80;
      pos_tod(tadd(now_at(edge_cyc), CAL_JUMP), 0, sec, ns);
      fork
        tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
        begin
          tb_top.u_env.wait_cycles(edge_cyc + phase - cyc_now());
          forever begin
            int sample;
            longint expected;
            tb_top.u_apb.access_here(1'b0, A_TIME_CYCLE, '0, 4'h0, value, err);
            ready_cyc = cyc_now() - 1;
            sample = int'(ready_cyc - edge_cyc) + sample_offset;
            expected = longint'(now_at(ready_cyc)) + sample_offset;
            if (tdiff(longint'(value[30:0]), expected) <= TIME_MATCH &&
                tdiff(longint'(value[30:0]), expected) >= -TIME_MATCH) begin
              if (sample < seen_min) seen_min = sample;
              break;
            end
            if (sample > unseen_max) unseen_max = sample;
            if (sample > 2000) tb_fail("TIME_CYCLE never showed the calibration step");
          end
        end
      join
      if (!pps_step) tb_fail("calibration step not seen by the testbench");
    end
    if (unseen_max >= seen_min) tb_fail("TIME_CYCLE showed the step before a later read missed it");
    step_latency = seen_min;
    tb_info($sformatf("the block takes a step %0d to %0d cycles after the PPS edge", unseen_max + 1,
                      seen_min));
  endtask

  // ONE ROUND
  // The target is one section of stream (0, layer) for symbols 0 to 13 of slot x, over PRBs new_prb
  // to old_prb - 1, which fit the carrier when it arrives. Around its last MAC beat a PPS steps
  // time back to the slot before x - 1, so a CAR_CFG0 write to new_prb applies to x. The DL table
  // still holds x - 1 and x, because play-out waits, but the UL table moves to x - 2 and x - 1 at
  // once. The block takes the step step_rel cycles after that beat and the write has PREADY
  // write_rel cycles later. The target is kept from the model until its fate is read from the
  // counters, and the model is then told in the order that gives that fate.
  task automatic round(int dir, int x, int layer, int old_prb, int new_prb, int step_rel,
                       int write_rel, output int outcome, output int write_actual);
    int stream;
    int width;
    int section_id;
    int slot_w;
    int result;
    int range_delta;
    int malformed_delta;
    int slot_delta;
    int late_delta;
    int step_actual;
    longint push_cyc;
    longint last_guess;
    longint edge_cyc;
    longint start_cyc;
    longint ready_cyc;
    longint arrival;
    longint old_ref_cyc;
    longint old_ref_pos;
    longint sec;
    int unsigned ns;
    bit [127:0] hdr;
    bytes_t no_payload;
    rx_frame target;
    logic [31:0] rdata;
    bit err;
    string what;
    /*verilator no_inline_task*/
    stream = layer;
    width = car_at(0, x).width;
    section_id = 100 + x % 100;
    what = $sformatf("%s slot %0d", dir == M_DL ? "DL" : "UL", x);
    hdr = make_hdr(
        dir == M_DL ? MSG_DL_C : MSG_UL_C,
        0,
        layer,
        tb_top.u_env.take_seq(
            dir == M_DL ? PLANE_DL_C : PLANE_UL_C, stream
        ),
        x,
        0,
        14,
        section_id,
        new_prb,
        old_prb - new_prb,
        width,
        beams[layer]
    );
    target = new(encode_frame(hdr, no_payload), 0, 0, 0);

    // Plan from the last round's timing
    wait_after(tadd(air_of(x * 14), P - SEND_LEAD));
    tb_top.u_mac.wait_rx_idle();
    tb_top.u_env.wait_cycles(50);
    @(posedge tb_top.clk);
    push_cyc = cyc_now() + PLAN_LEAD;
    last_guess = push_cyc + mac_latency;
    edge_cyc = last_guess + step_rel - step_latency;
    start_cyc = last_guess + step_rel + write_rel - write_length;
    pos_tod(tadd(air_of((x - 1) * 14), P - STEP_LEAD), 0, sec, ns);
    old_ref_cyc = ref_cyc;
    old_ref_pos = ref_pos;
    fork
      tb_top.u_timing.pps(sec, ns, pps_step, edge_cyc);
    join_none

    // Target, step and carrier change
    if (start_cyc <= cyc_now()) tb_fail({what, ": write planned too early"});
    fork
      begin
        tb_top.u_env.wait_cycles(push_cyc - cyc_now());
        tb_top.u_mac.send(target);
      end
      begin
        tb_top.u_env.wait_cycles(start_cyc - cyc_now());
        tb_top.u_apb.access_here(1'b1, A_CAR_CFG0, tb_top.u_env.car_cfg_word(
                                 new_prb, NLAYER, 8, width), 4'hF, rdata, err);
        ready_cyc = cyc_now() - 1;
      end
    join
    if (err) tb_fail({what, ": CAR_CFG0 write ended with PSLVERR"});
    write_length = int'(ready_cyc - start_cyc);
    while (target.last_cyc == 0) @(posedge tb_top.clk);
    mac_latency = int'(target.last_cyc - push_cyc);
    step_actual = int'(edge_cyc + step_latency - target.last_cyc);
    write_actual = int'(ready_cyc - target.last_cyc);
    if (edge_cyc + step_latency >= ready_cyc)
      tb_fail({what, ": the write ended before the block took the step"});
    slot_w = slot_of_sym(sym_at(now_at(ready_cyc)));
    if (slot_w != x - 2)
      tb_fail($sformatf("%s: CAR_CFG0 written in slot %0d, expected %0d", what, slot_w, x - 2));

    // Fate of the target from the block's counters, against the model that has not seen it
    tb_top.u_env.wait_cycles(SETTLE);
    excess(range_counter(dir), range_delta);
    excess(malformed_counter(dir, stream), malformed_delta);
    excess(slot_counter(dir), slot_delta);
    excess(late_counter(dir), late_delta);
    case ({
      range_delta, malformed_delta, slot_delta, late_delta
    })
      {32'sd1, 32'sd0, 32'sd0, 32'sd0} : outcome = OUT_RANGE;
      {32'sd0, 32'sd1, 32'sd0, 32'sd0} : outcome = OUT_MALFORMED;
      {32'sd0, 32'sd0, 32'sd1, 32'sd0} : outcome = OUT_SLOT;
      {32'sd0, 32'sd0, 32'sd0, 32'sd0} : outcome = OUT_ACCEPTED;
      default:
      tb_fail($sformatf(
              "%s: the target counted %0d range, %0d malformed, %0d slot and %0d late",
              what,
              range_delta,
              malformed_delta,
              slot_delta,
              late_delta
              ));
    endcase

    if (dir == M_DL && outcome == OUT_SLOT && step_actual > ARRIVAL_MAX)
      tb_fail($sformatf(
              "%s: slot reject of a section whose last MAC beat came %0d cycles before the step",
              what,
              step_actual
              ));

    // The model checks the receive checks against the old size, except where the write came first
    arrival = pmod(old_ref_pos + target.last_cyc - old_ref_cyc);
    if (outcome == OUT_SLOT) arrival = now_at(edge_cyc);
    if (outcome == OUT_MALFORMED) begin
      follow_carrier(slot_w, new_prb, width);
      result = model_frame(target, arrival, 0);
      if (result != M_RX_MALFORMED_STREAM)
        tb_fail({what, ": the model does not find the target malformed"});
    end else if (outcome == OUT_ACCEPTED) begin
      result = model_frame(target, arrival, 0);
      if (result != M_RX_ACCEPT) tb_fail({what, ": the model does not take the target"});
      follow_carrier(slot_w, new_prb, width);
      if (dir == M_UL) gfh_dpi_ul_time(int'(now_at(ready_cyc)));
    end else begin
      result = model_frame(target, arrival, 1);
      if (result != M_RX_HELD) tb_fail({what, ": the target fails the model's receive checks"});
      follow_carrier(slot_w, new_prb, width);
      if (dir == M_UL) gfh_dpi_ul_time(int'(now_at(ready_cyc)));
      result = gfh_dpi_section_add(dir, stream, x, 0, 14, section_id, new_prb, old_prb - new_prb,
                                   width, beams[layer], int'(arrival));
      if (result != (outcome == OUT_RANGE ? M_SECT_REJ_RANGE : M_SECT_REJ_SLOT))
        tb_fail($sformatf("%s: the model gives the section outcome %0d", what, result));
    end
    tb_top.u_env.check_model_counters(what);

    // Interrupt and status
    tb_top.u_env.reg_read(A_IRQ_STATUS, rdata);
    if (rdata[IRQ_SECT_REJECT] != (outcome == OUT_RANGE || outcome == OUT_SLOT))
      tb_fail($sformatf("%s: IRQ_STATUS.SECT_REJECT %0d after a target %s", what,
                        rdata[IRQ_SECT_REJECT], outcome_name(outcome)));
    if (tb_top.irq !== rdata[IRQ_SECT_REJECT])
      tb_fail($sformatf("%s: o_irq %0b with only SECT_REJECT enabled", what, tb_top.irq));
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    tb_top.u_env.wait_cycles(2);
    if (tb_top.irq !== 1'b0) tb_fail({what, ": o_irq still high after IRQ_STATUS was cleared"});
    tb_top.u_env.reg_read(A_STATUS, rdata);
    if (rdata[STATUS_REASON_LSB+:8] != 8'(RSN_NONE) || !rdata[STATUS_CAR_PENDING_LSB])
      tb_fail($sformatf("%s: STATUS %08h, expected reason 0 and carrier 0 pending", what, rdata));

    outcomes[outcome]++;
    tb_info($sformatf(
            "%s: CAR_CFG0 %0d to %0d PRBs, step %0d and PREADY %0d cycles after the target's last MAC beat: %s",
            what,
            old_prb,
            new_prb,
            step_actual,
            write_actual,
            outcome_name(outcome)
            ));
  endtask

  // SWEEP
  // Every pair of step and write offsets, each round in a slot of its own reached by a forward
  // step. With the step fixed, a later write must not give an earlier outcome in the order
  // malformed, range reject, accepted. At least one DL round must reach the range reject and at
  // least one UL round the slot reject.
  task automatic range_race(int dir, int x0, output int last_slot, output int prb);
    int x;
    int outcome;
    int write_actual;
    int last_outcome;
    int last_write;
    bit step;
    /*verilator no_inline_task*/
    if (dir == M_DL) tb_top.u_tests_dl.setup(273, NLAYER, 9, x0 * 14, 0, ROUND_LEAD);
    else tb_top.u_tests_ul.setup(273, NLAYER, 9, 0, x0 * 14, beams, 30000, ROUND_LEAD);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    measure_step_latency();

    prb = 273;
    x = x0;
    foreach (step_after_last[i]) begin
      last_outcome = -1;
      last_write = -1000;
      foreach (write_after_step[j]) begin
        x += SLOT_GAP;
        tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - ROUND_LEAD), 0, step);
        if (!step) tb_fail("forward step not seen by the testbench");
        round(dir, x, (i * write_after_step.size() + j) % NLAYER, prb, prb - PRB_STEP,
              step_after_last[i], write_after_step[j], outcome, write_actual);
        prb -= PRB_STEP;
        if (outcome != OUT_SLOT) begin
          if (outcome < last_outcome && write_actual > last_write + CROSSING_JITTER)
            tb_fail($sformatf("slot %0d: %s after %s with an earlier write", x, outcome_name(
                              outcome), outcome_name(last_outcome)));
          last_outcome = outcome;
          last_write = write_actual;
        end
      end
    end
    last_slot = x;
    tb_info($sformatf(
            "%s rounds: %0d malformed, %0d range rejects, %0d accepted, %0d slot rejects",
            dir == M_DL ? "DL" : "UL",
            outcomes[OUT_MALFORMED],
            outcomes[OUT_RANGE],
            outcomes[OUT_ACCEPTED],
            outcomes[OUT_SLOT]
            ));
    if (dir == M_DL && outcomes[OUT_RANGE] == 0)
      tb_fail("no round reached the range reject of the section table");
    // No UL range reject here, because the write follows the step and x has left the UL table
    if (dir == M_UL && outcomes[OUT_SLOT] == 0)
      tb_fail("no round reached the slot reject after the step");
  endtask

  // DOWNLINK
  // In the last round's slot, a new section of another layer plays with its U-plane, the target
  // layer's PRBs past the new size are malformed on receipt, and its PRBs below it are unscheduled
  // unless the target was accepted.
  task automatic dl_range_race();
    int x;
    int prb;
    int layer;
    int other;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_500_000;
    range_race(M_DL, 3500, x, prb);
    layer = ((step_after_last.size() * write_after_step.size()) - 1) % NLAYER;
    other = (layer + 1) % NLAYER;
    tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - dl_open_cyc() + MARGIN), 0, pps_step);
    if (!pps_step) tb_fail("forward step not seen by the testbench");
    tb_top.u_env.send_cplane(M_DL, 0, other, x, 0, 1, 7, 0, prb, beams[other]);
    tb_top.u_env.send_uplane(0, other, x * 14, 0, prb);
    tb_top.u_env.send_uplane(0, layer, x * 14, 0, prb);
    tb_top.u_env.send_uplane(0, layer, x * 14, prb, PRB_STEP, 0, car_at(0, x).width);
    tb_top.u_env.wait_played(x * 14);
    tb_top.u_env.wait_rx_idle();
    if (tb_top.u_phy.dl_nonzero_packets == 0)
      tb_fail("every radio TX packet was zero, so the check saw no signal");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
  endtask

  // UPLINK
  // In the last round's slot, a new section of another layer sends its packets at the new size.
  task automatic ul_range_race();
    int x;
    int prb;
    int other;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_500_000;
    range_race(M_UL, 3600, x, prb);
    other = (((step_after_last.size() * write_after_step.size()) - 1) % NLAYER + 1) % NLAYER;
    tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - ROUND_LEAD), 0, pps_step);
    if (!pps_step) tb_fail("forward step not seen by the testbench");
    wait_after(tadd(air_of(x * 14), P - SEND_LEAD));
    tb_top.u_env.send_cplane(M_UL, 0, other, x, 0, 1, 7, 0, prb, beams[other]);
    tb_top.u_tests_ul.finish(x * 14);
  endtask

endmodule
