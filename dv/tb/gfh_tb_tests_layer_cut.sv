`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_layer_cut;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int PLANE_DL_C = 0;  // sequence planes of the environment
  localparam int PLANE_UL_C = 2;
  localparam int WIDTH = 9;
  localparam int MARGIN = 1229;  // 2 us inside a window edge
  localparam int LOCK_LEAD = 92160;  // 150 us before slot x - 1
  localparam int SETTLE = 4000;  // a section is in the table this long after its arrival
  localparam int EDGE_LEAD = 66;  // PPS edge after the decision to step, past the ToD setup
  localparam int PENDING_POLL = 2000;  // STATUS reads while a carrier change is pending
  localparam int PENDING_WAIT = 700_000;

  // Downlink: the widest window, and a close that leaves symbols 9 to 13 of slot x - 1 open once
  // the window of slot x has opened. 128,409, 15,360 and 9,830 cycles.
  localparam int DL_PRB = 273;
  localparam int DL_KEPT = 2;  // layers left by the cut
  localparam int DL_OPEN_NS = 209000;
  localparam int DL_CLOSE_NS = 25000;
  localparam int DL_PLAYOUT_NS = 16000;
  localparam int DL_SYMBOLS = 2;  // symbols of slot x sent on the kept layers
  localparam int BUSY_FIRST = 9;  // busy section of slot x - 1, symbols 9 to 13
  localparam int STEP_BACK = 9000;  // the step lands this long before slot x - 1
  localparam int WRITE_AFTER_STEP = 5;  // PREADY of the cut, after the block takes the step
  // The arrival time is taken a few cycles after the last MAC beat, read here as at most 12, and
  // the receive checks end a few cycles later. The step and the cut must come after both.
  localparam int ARRIVAL_MAX = 12;
  localparam int RECEIVE_AFTER = 30;

  // Uplink: the queue-holding sections of the UL range test, on the layer that is cut
  localparam int UL_PRB = 80;
  localparam int UL_KEPT = 3;
  localparam int AHEAD = 56;  // sections of slot x, one PRB each, in front of the marker
  localparam int BEHIND = 64;  // sections of slot x - 1, the most one layer-symbol takes
  localparam int BEHIND_FIRST = 2;  // they cover symbols 2 to 13
  localparam int TARGET_ID = 100;
  localparam int MARKER_ID = 99;
  localparam int BURST_AT = 26000;  // after air(x - 1)
  localparam int BACK_TO = -30000;  // first step, to symbol 12 of slot x - 2
  localparam int FORWARD_TO = 30000;  // second step, back into slot x - 1
  localparam int WRITE_AFTER = 200;  // CAR_CFG0 write after the first edge
  localparam int MARKER_WAIT = 8000;

  int beams[$] = '{17, 100, 511, 1023};
  logic [31:0] rdata;
  bit err;
  bit step;
  longint irq_cyc;

  // COMMON STEPS
  task automatic check_plan(bit ok, string what);
    /*verilator no_inline_task*/
    if (!ok) tb_fail({"test plan not met: ", what});
  endtask

  // First cycle in which o_irq is high, from the cycle this starts
  task automatic watch_irq();
    /*verilator no_inline_task*/
    irq_cyc = -1;
    fork
      begin
        @(posedge tb_top.clk);
        while (tb_top.irq !== 1'b1) @(posedge tb_top.clk);
        irq_cyc = cyc_now() - 1;
      end
    join_none
  endtask

  // C-plane frame of carrier 0, which the model sees at its last beat when to_model is set
  task automatic send_section(output rx_frame frame, input int dir, int layer, int slot,
                              int start_sym, int num_sym, int section_id, int start_prb,
                              int num_prb, bit to_model);
    /*verilator no_inline_task*/
    frame = tb_top.u_env.cplane_frame(dir, 0, layer, slot, start_sym, num_sym, section_id,
                                      start_prb, num_prb, beams[layer], 0, WIDTH, to_model);
    tb_top.u_mac.send(frame);
  endtask

  // Held C-plane frame through the model's receive checks, at its arrival time
  task automatic model_receive(rx_frame frame, longint arrival, string what);
    byte unsigned buffer[M_FRAME_BYTES];
    int result;
    /*verilator no_inline_task*/
    foreach (frame.data[i]) buffer[i] = frame.data[i];
    gfh_dpi_hold_sections(1);
    result = gfh_dpi_rx_frame(buffer, frame.data.size(), int'(arrival));
    gfh_dpi_hold_sections(0);
    if (result != M_RX_HELD)
      tb_fail($sformatf("%s fails the model's receive checks with outcome %0d", what, result));
  endtask

  // Testbench mirror and model follow a CAR_CFG0 write with PREADY in slot slot_w
  function automatic void follow_cut(int slot_w, int prb, int layers);
    /*verilator no_inline_task*/
    car_old[0] = car_at(0, slot_w);
    car_new[0] = '{prb: prb, layers: layers, width: WIDTH};
    car_eff[0] = (slot_w + 2) % SLOT_PER_PERIOD;
    car_pending[0] = 1;
    gfh_dpi_cfg_carrier(0, prb, layers, WIDTH, car_eff[0]);
  endfunction

  task automatic expect_model(int index, longint expected, string what);
    /*verilator no_inline_task*/
    if (longint'(gfh_dpi_counter(index)) != expected)
      tb_fail($sformatf(
              "model %s is %0d, the test plans %0d", what, gfh_dpi_counter(index), expected));
  endtask

  // Interrupt after a rejection, cleared again, and the cut still pending
  task automatic check_reject_irq(string what);
    /*verilator no_inline_task*/
    tb_top.u_env.reg_read(A_IRQ_STATUS, rdata);
    if (!rdata[IRQ_SECT_REJECT]) tb_fail({what, ": IRQ_STATUS.SECT_REJECT clear"});
    if (tb_top.irq !== 1'b1) tb_fail({what, ": o_irq low with SECT_REJECT set and enabled"});
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    tb_top.u_env.wait_cycles(2);
    if (tb_top.irq !== 1'b0) tb_fail({what, ": o_irq still high after IRQ_STATUS was cleared"});
    tb_top.u_env.reg_read(A_STATUS, rdata);
    if (rdata[STATUS_REASON_LSB+:8] != 8'(RSN_NONE) || !rdata[STATUS_CAR_PENDING_LSB])
      tb_fail($sformatf("%s: STATUS %08h, expected reason 0 and carrier 0 pending", what, rdata));
  endtask

  // Waits for the cut to apply and end, then writes 4 layers again, which slot x + 3 gets
  task automatic restore_layers(int x, int prb);
    longint begin_cyc;
    /*verilator no_inline_task*/
    begin_cyc = cyc_now();
    do begin
      if (cyc_now() - begin_cyc > PENDING_WAIT) tb_fail("the cut never stopped pending");
      tb_top.u_env.wait_cycles(PENDING_POLL);
      tb_top.u_env.reg_read(A_STATUS, rdata);
    end while (rdata[STATUS_CAR_PENDING_LSB]);
    tb_top.u_env.cfg_carrier(0, prb, NLAYER, WIDTH);
    check_plan(car_eff[0] == (x + 3) % SLOT_PER_PERIOD, "4 layers written in slot x + 1");
  endtask

  // DOWNLINK
  // Carrier 0 at 273 PRBs and 4 layers. Once the window of slot x is open, sections of layers 0
  // and 1 for slot x arrive, then on each of layers 2 and 3 a section over the whole band of
  // symbols 9 to 13 of slot x - 1 and a 14-symbol target for slot x. The first section of those
  // layer-symbols keeps its stream busy for over 100 cycles, so each target waits in its record
  // queue. A PPS steps time back into slot x - 2, where a CAR_CFG0 write cuts the carrier to 2
  // layers from slot x on. The write's PREADY must come after the targets' receive checks and,
  // by o_irq, before the first of them leaves its queue. Both are rejected for their range, slot x
  // plays layers 0 and 1 exactly, layers 2 and 3 of slot x are not for us at the receive checks,
  // and 4 layers written again play in slot x + 3.
  task automatic dl_layer_cut();
    int x;
    int slot_w;
    int result;
    int step_latency;
    int write_length;
    longint s_pos;
    longint edge_cyc;
    longint start_cyc;
    longint ready_cyc;
    longint first_beat;
    longint sec;
    int unsigned ns;
    longint arrival[NLAYER];
    rx_frame busy[NLAYER];
    rx_frame target[NLAYER];
    /*verilator no_inline_task*/
    watchdog_cycles = 2_000_000;
    x = 3900;
    s_pos = air_of((x - 1) * 14);

    // Carrier 0 with 4 layers, the windows above, weights of every layer committed for slot x
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, DL_PRB, NLAYER, WIDTH);
    tb_top.u_env.cfg_win_dl(DL_OPEN_NS, DL_CLOSE_NS, DL_PLAYOUT_NS);
    for (int l = 0; l < NLAYER; l++) tb_top.u_env.weight_row_random(M_DL, 0, beams[l]);
    tb_top.u_env.commit(M_DL, x);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);

    // Length of a CAR_CFG0 write, taken before lock, where it applies at once
    @(posedge tb_top.clk);
    start_cyc = cyc_now();
    tb_top.u_apb.access_here(1'b1, A_CAR_CFG0, tb_top.u_env.car_cfg_word(DL_PRB, NLAYER, 8, WIDTH),
                             4'hF, rdata, err);
    write_length = int'(cyc_now() - 1 - start_cyc);
    if (err) tb_fail("CAR_CFG0 write before lock ended with PSLVERR");

    tb_top.u_env.lock_before((x - 1) * 14, LOCK_LEAD);
    tb_top.u_tests_race.measure_step_latency();
    step_latency = tb_top.u_tests_race.step_latency;
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);

    // Sections of the kept layers, busy sections and targets, back to back once slot x is open
    tb_top.u_env.wait_now(tadd(air_of(x * 14), P - dl_open_cyc() + MARGIN));
    check_plan(tdiff(tadd(air_of((x - 1) * 14 + BUSY_FIRST), P - dl_close_cyc() - MARGIN), now_tb()
               ) > 0, "symbol 9 of slot x - 1 still open");
    tb_top.u_mac.rx_wire_pacing = 0;
    for (int l = 0; l < DL_KEPT; l++)
      tb_top.u_env.send_cplane(M_DL, 0, l, x, 0, DL_SYMBOLS, 10 + l, 0, DL_PRB, beams[l]);
    for (int l = DL_KEPT; l < NLAYER; l++)
      send_section(busy[l], M_DL, l, x - 1, BUSY_FIRST, 14 - BUSY_FIRST, 20 + l, 0, DL_PRB, 1);
    for (int l = DL_KEPT; l < NLAYER; l++)
      send_section(target[l], M_DL, l, x, 0, 14, 30 + l, 0, DL_PRB, 0);
    watch_irq();

    // Back into slot x - 2, and the cut there. The step is planned from the first busy section's
    // last MAC beat, which puts PREADY after the targets' receive checks and ahead of the first
    // target leaving its queue with some margin either side.
    while (busy[DL_KEPT].last_cyc == 0) @(posedge tb_top.clk);
    first_beat = busy[DL_KEPT].last_cyc;
    edge_cyc   = cyc_now() + EDGE_LEAD;
    start_cyc  = edge_cyc + step_latency + WRITE_AFTER_STEP - write_length;
    pos_tod(tadd(s_pos, P - STEP_BACK), 0, sec, ns);
    fork
      tb_top.u_timing.pps(sec, ns, step, edge_cyc);
      begin
        tb_top.u_env.wait_cycles(start_cyc - cyc_now());
        tb_top.u_apb.access_here(1'b1, A_CAR_CFG0, tb_top.u_env.car_cfg_word(
                                 DL_PRB, DL_KEPT, 8, WIDTH), 4'hF, rdata, err);
        ready_cyc = cyc_now() - 1;
      end
      begin
        // The model's receive checks see each target at its arrival, with 4 layers
        for (int l = DL_KEPT; l < NLAYER; l++) begin
          while (target[l].last_cyc == 0) @(posedge tb_top.clk);
          check_plan(target[l].last_cyc + ARRIVAL_MAX < edge_cyc + step_latency,
                     "targets' arrival before the step");
          arrival[l] = now_at(target[l].last_cyc);
          model_receive(target[l], arrival[l], $sformatf("target of layer %0d", l));
        end
      end
    join
    tb_top.u_mac.rx_wire_pacing = 1;
    if (!step) tb_fail("backward step not seen by the testbench");
    if (err) tb_fail("CAR_CFG0 write ended with PSLVERR");
    check_plan(ready_cyc > edge_cyc + step_latency, "PREADY after the block took the step");
    check_plan(ready_cyc >= target[NLAYER-1].last_cyc + RECEIVE_AFTER,
               "PREADY after the targets' receive checks");
    slot_w = slot_of_sym(sym_at(now_at(ready_cyc)));
    check_plan(slot_w == x - 2, $sformatf("CAR_CFG0 written in slot %0d", slot_w));
    follow_cut(slot_w, DL_PRB, DL_KEPT);

    // Both targets are tested against 2 layers as they leave their queues
    tb_top.u_env.wait_cycles(SETTLE);
    tb_info($sformatf(
            "after the first busy section's last MAC beat: last target %0d, step %0d, PREADY %0d, o_irq %0d",
            target[NLAYER-1].last_cyc - first_beat,
            edge_cyc + step_latency - first_beat,
            ready_cyc - first_beat,
            irq_cyc < 0 ? -1 : irq_cyc - first_beat
            ));
    if (irq_cyc < 0) tb_fail("no target was rejected, so o_irq never rose");
    if (ready_cyc > irq_cyc - 5)
      tb_fail($sformatf(
              "the first target left its queue in cycle %0d, not after PREADY in %0d",
              irq_cyc - 4,
              ready_cyc
              ));
    for (int l = DL_KEPT; l < NLAYER; l++) begin
      result = gfh_dpi_section_add(M_DL, l, x, 0, 14, 30 + l, 0, DL_PRB, WIDTH, beams[l],
                                   int'(arrival[l]));
      if (result != M_SECT_REJ_RANGE)
        tb_fail($sformatf("the model gives the target of layer %0d the outcome %0d", l, result));
    end
    expect_model(C_DL_REJ_RANGE, NLAYER - DL_KEPT, "DL_REJ_RANGE");
    tb_top.u_env.check_model_counters("targets checked");
    check_reject_irq("DL cut");

    // U-plane of slot x on every layer, and a late section of a cut layer
    tb_top.u_tests_dl.wait_open(x * 14 + DL_SYMBOLS - 1);
    tb_top.u_env.send_cplane(M_DL, 0, NLAYER - 1, x, 0, 1, 40, 0, DL_PRB, beams[NLAYER-1]);
    for (int k = 0; k < DL_SYMBOLS; k++)
      for (int l = 0; l < NLAYER; l++) tb_top.u_env.send_uplane(0, l, x * 14 + k, 0, DL_PRB);
    tb_top.u_tests_dl.finish(x * 14 + DL_SYMBOLS - 1, 0);
    expect_model(C_NOT_FOR_US, 1 + DL_SYMBOLS * (NLAYER - DL_KEPT), "NOT_FOR_US");
    for (int l = 0; l < NLAYER; l++) begin
      expect_model(C_DL_STREAM + 8 * l + CD_MISSING, l < DL_KEPT ? 0 : DL_PRB * (14 - BUSY_FIRST),
                   $sformatf("MISSING of stream %0d", l));
      expect_model(C_DL_STREAM + 8 * l + CD_UNSCHEDULED, 0, $sformatf("UNSCHEDULED of stream %0d", l
                   ));
    end

    // The cut layers' streams still take sections once the carrier has 4 layers again
    restore_layers(x, DL_PRB);
    tb_top.u_tests_dl.wait_open((x + 3) * 14);
    for (int l = 0; l < NLAYER; l++) begin
      tb_top.u_env.send_cplane(M_DL, 0, l, x + 3, 0, 1, 50 + l, 0, DL_PRB, beams[l]);
      tb_top.u_env.send_uplane(0, l, (x + 3) * 14, 0, DL_PRB);
    end
    tb_top.u_tests_dl.finish((x + 3) * 14, 0);
    expect_model(C_DL_REJ_RANGE, NLAYER - DL_KEPT, "DL_REJ_RANGE at the end");
    for (int c = C_DL_REJ_SLOT; c <= C_DL_REJ_FULL; c++)
      tb_top.u_env.expect_counter(c, 0, "other DL section rejects");
    tb_top.u_env.expect_counter(C_CPLANE_DROP, 0, "C-plane drops");
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underruns");
  endtask

  // UPLINK
  // Carrier 0 at 80 PRBs and 4 layers, with the queue of layer 3 held as in the UL range test: 56
  // sections of slot x, a marker that overlaps one of them, 64 sections of slot x - 1 over 12
  // symbols and the target, a 14-symbol section of slot x whose PRBs fit. Once the marker's
  // overlap is counted, a PPS steps time back into slot x - 2, a CAR_CFG0 write there cuts the
  // carrier to 3 layers from slot x on, and a second PPS steps forward into slot x - 1 while the
  // sections of slot x - 1 still hold the queue. The target is rejected for its range, the
  // sections of slot x - 1 leave, sections of layers 0 to 2 for slot x sent after the steps leave
  // exactly, a later section of layer 3 is not for us, and 4 layers written again let a section
  // of layer 3 leave in slot x + 3.
  task automatic ul_layer_cut();
    int x;
    int cut;
    int slot_w;
    int result;
    int packets;
    longint s_pos;
    longint sec;
    int unsigned ns;
    longint edge1;
    longint edge2;
    longint ready_cyc;
    longint begin_cyc;
    longint marker_cyc;
    longint overlap_base;
    longint overlap_count;
    longint arrival;
    rx_frame target;
    /*verilator no_inline_task*/
    watchdog_cycles = 2_000_000;
    x = 3960;
    cut = NLAYER - 1;
    s_pos = air_of((x - 1) * 14);

    // Carrier 0 with 4 layers, the widest UL window, weights committed for slot x - 1
    tb_top.u_env.ul_bringup(0, UL_PRB, NLAYER, WIDTH, UL_OPEN_MAX_NS, 0, 30000, 2000, beams, x - 1);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_timing.pps_at(tadd(s_pos, P - LOCK_LEAD), 0, step);
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);

    // Queue of layer 3, back to back
    tb_top.u_env.wait_now(tadd(s_pos, BURST_AT));
    tb_top.u_env.counter(C_UL_REJ_OVERLAP, overlap_base);
    tb_top.u_mac.rx_wire_pacing = 0;
    for (int i = 0; i < AHEAD; i++)
      tb_top.u_env.send_cplane(M_UL, 0, cut, x, 0, 14, i, i, 1, beams[cut]);
    tb_top.u_env.send_cplane(M_UL, 0, cut, x, 0, 1, MARKER_ID, 0, 1, beams[cut]);
    for (int i = 0; i < BEHIND; i++)
      tb_top.u_env.send_cplane(M_UL, 0, cut, x - 1, BEHIND_FIRST, 14 - BEHIND_FIRST, i, i, 1,
                               beams[cut]);
    send_section(target, M_UL, cut, x, 0, 14, TARGET_ID, AHEAD, UL_PRB - AHEAD, 0);

    // The marker's overlap shows the sections of slot x in the table and those of slot x - 1 still
    // in the queue. The target has passed the receive checks with 4 layers by then.
    begin_cyc = cyc_now();
    do begin
      if (cyc_now() - begin_cyc > MARKER_WAIT) tb_fail("the marker's overlap was never counted");
      tb_top.u_env.counter(C_UL_REJ_OVERLAP, overlap_count);
    end while (overlap_count == overlap_base);
    marker_cyc = cyc_now();
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << IRQ_SECT_REJECT);
    if (target.last_cyc == 0) tb_fail("the target had not arrived when the marker was rejected");
    tb_top.u_mac.rx_wire_pacing = 1;
    arrival = now_at(target.last_cyc);
    model_receive(target, arrival, "target");
    tb_info($sformatf(
            "target arrived %0d cycles after air(x - 1), %0d cycles before the marker",
            tdiff(
                arrival, s_pos
            ),
            marker_cyc - target.last_cyc
            ));
    tb_top.u_env.wait_cycles(2);
    if (tb_top.irq !== 1'b0) tb_fail("o_irq high after IRQ_STATUS was cleared");
    watch_irq();

    // Back into slot x - 2, the cut, forward into slot x - 1
    edge1 = cyc_now() + EDGE_LEAD;
    pos_tod(tadd(s_pos, P + BACK_TO), 0, sec, ns);
    fork
      tb_top.u_timing.pps(sec, ns, step, edge1);
      begin
        tb_top.u_env.wait_cycles(edge1 + WRITE_AFTER - cyc_now());
        gfh_dpi_ul_time(int'(now_tb()));
        tb_top.u_apb.write_err(A_CAR_CFG0, tb_top.u_env.car_cfg_word(UL_PRB, UL_KEPT, 8, WIDTH),
                               4'hF, err);
        ready_cyc = cyc_now() - 1;
      end
    join
    if (!step) tb_fail("backward step not seen by the testbench");
    if (err) tb_fail("CAR_CFG0 write ended with PSLVERR");
    slot_w = slot_of_sym(sym_at(now_at(ready_cyc)));
    check_plan(slot_w == x - 2, $sformatf("CAR_CFG0 written in slot %0d", slot_w));
    follow_cut(slot_w, UL_PRB, UL_KEPT);
    edge2 = cyc_now() + EDGE_LEAD;
    pos_tod(tadd(s_pos, FORWARD_TO), 0, sec, ns);
    tb_top.u_timing.pps(sec, ns, step, edge2);
    if (!step) tb_fail("forward step not seen by the testbench");
    gfh_dpi_ul_time(int'(now_tb()));
    tb_info($sformatf(
            "PPS edges %0d and %0d cycles after the marker was rejected",
            edge1 - marker_cyc,
            edge2 - marker_cyc
            ));

    // The target leaves its queue after both steps and meets 3 layers
    tb_top.u_env.wait_cycles(SETTLE);
    if (irq_cyc < 0) tb_fail("the target was not rejected, so o_irq never rose");
    tb_info($sformatf(
            "PREADY %0d cycles and the second edge %0d cycles before the target left",
            irq_cyc - 4 - ready_cyc,
            irq_cyc - 4 - edge2
            ));
    if (irq_cyc - 4 <= edge2)
      tb_fail("the target left its queue before the second step, so its queue drained too early");
    result = gfh_dpi_section_add(M_UL, cut, x, 0, 14, TARGET_ID, AHEAD, UL_PRB - AHEAD, WIDTH,
                                 beams[cut], int'(arrival));
    if (result != M_SECT_REJ_RANGE)
      tb_fail($sformatf("the model gives the target the section outcome %0d", result));
    expect_model(C_UL_REJ_RANGE, 1, "UL_REJ_RANGE");
    tb_top.u_env.check_model_counters("target checked");
    check_reject_irq("UL cut");

    // Sections of slot x on the kept layers leave, one of layer 3 is not for us
    for (int l = 0; l < UL_KEPT; l++)
      tb_top.u_env.send_cplane(M_UL, 0, l, x, 0, 2, 40 + l, 0, UL_PRB, beams[l]);
    tb_top.u_env.send_cplane(M_UL, 0, cut, x, 0, 1, 43, 0, UL_PRB, beams[cut]);
    tb_top.u_tests_ul.finish(x * 14 + 1);
    expect_model(C_NOT_FOR_US, 1, "NOT_FOR_US");
    packets = (UL_PRB + 52) / 53;
    for (int l = 0; l < NLAYER; l++) begin
      int expected;
      expected = l < UL_KEPT ? 2 * packets : BEHIND * (14 - BEHIND_FIRST);
      if (tb_top.u_mac.tx_sent[l] != expected)
        tb_fail($sformatf(
                "stream %0d sent %0d frames, expected %0d", l, tb_top.u_mac.tx_sent[l], expected));
    end

    // The cut layer's stream still takes sections once the carrier has 4 layers again
    restore_layers(x, UL_PRB);
    tb_top.u_tests_ul.wait_ul_open((x + 3) * 14);
    tb_top.u_env.send_cplane(M_UL, 0, 0, x + 3, 0, 1, 50, 0, UL_PRB, beams[0]);
    tb_top.u_env.send_cplane(M_UL, 0, cut, x + 3, 0, 1, 51, 0, UL_PRB, beams[cut]);
    tb_top.u_tests_ul.finish((x + 3) * 14);
    if (tb_top.u_mac.tx_sent[cut] != BEHIND * (14 - BEHIND_FIRST) + packets)
      tb_fail($sformatf(
              "stream %0d sent %0d frames, expected %0d",
              cut,
              tb_top.u_mac.tx_sent[cut],
              BEHIND * (14 - BEHIND_FIRST) + packets
              ));
    expect_model(C_UL_REJ_RANGE, 1, "UL_REJ_RANGE at the end");
    for (int c = C_UL_REJ_SLOT; c <= C_UL_REJ_FULL; c++)
      if (c != C_UL_REJ_OVERLAP) tb_top.u_env.expect_counter(c, 0, "other UL section rejects");
    tb_top.u_env.expect_counter(C_UL_REJ_OVERLAP, 1, "UL overlaps");
    tb_top.u_env.expect_counter(C_UL_CPLANE_DROP, 0, "UL C-plane drops");
  endtask

endmodule
