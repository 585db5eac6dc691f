`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LEAD = 92160;  // 150 us
  localparam int MARGIN = 1229;  // 2 us

  // COMMON STEPS
  // Carrier 0 with uplink windows, shaper and MTU, UL weights committed, locked and capturing
  task automatic setup(int prb, int layers, int width, bit jumbo_mtu, int first_sym, int beams[$],
                       int unsigned txwin_ns = 30000, int lead = LEAD);
    /*verilator no_inline_task*/
    tb_top.u_env.ul_bringup(0, prb, layers, width, 125000, 40000, txwin_ns, 1000, beams,
                            slot_of_sym(first_sym), jumbo_mtu);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first_sym, lead);
  endtask

  // Waits until the UL C-plane window of a symbol is open and capture has moved on
  task automatic wait_ul_open(int sym_idx);
    longint open_pos;
    /*verilator no_inline_task*/
    open_pos = tadd(air_of(sym_idx), P - int'(ns2cyc(ul_open_ns)) + MARGIN);
    if (tdiff(now_tb(), open_pos) < 0) tb_top.u_env.wait_now(open_pos);
  endtask

  // Waits for the transmit windows of a symbol to close, then checks every packet left or was
  // counted as a drop
  task automatic finish(int last_sym, bit drops_allowed = 0);
    longint deadline;
    int total_skipped;
    /*verilator no_inline_task*/
    deadline = tadd(air_of(sym_wrap(last_sym + 1)), ns2cyc(ul_txwin_ns));
    tb_top.u_env.wait_now(tadd(deadline, 2000));
    // A first beat held by a long MAC stall is cut only when the MAC takes it, and the frames
    // stored behind it reach their release check after that, so their drops are counted once the
    // stall has ended (1,280 MAC cycles are 2,000 core cycles).
    tb_top.u_mac.wait_tx_stall_clear(1280);
    total_skipped = 0;
    for (int s = 0; s < NSTREAM; s++) begin
      int packets;
      int unsent;
      int unfit;
      int sym;
      int section;
      int start;
      int num;
      int width;
      int dl;
      longint drops;
      longint value;
      packets = gfh_dpi_ul_packets(s);
      unsent  = tb_top.u_mac.tx_skipped[s];
      for (int k = tb_top.u_mac.tx_next_index[s]; k < packets; k++)
      if (gfh_dpi_ul_packet_info(s, k, sym, section, start, num, width, dl) == 0) unsent++;
      // Sections outside the captured configuration make no packets in the model
      unfit = int'(gfh_dpi_counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT));
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, drops);
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, value);
      drops += value;
      if (unsent + unfit != drops)
        tb_fail($sformatf(
                "stream %0d: %0d packets of the model never left and %0d sections did not fit, %0d counted as drops (%0d error frames at the MAC)",
                s,
                unsent,
                unfit,
                drops,
                tb_top.u_mac.tx_error_frames
                ));
      if (!drops_allowed && drops != unfit)
        tb_fail($sformatf("stream %0d dropped %0d packets", s, drops - unfit));
      total_skipped += unsent;
    end
    if (expected_packets() == 0 || tb_top.u_mac.tx_frames == 0)
      tb_fail($sformatf(
              "model made %0d packets and %0d frames left, so the check saw no traffic",
              expected_packets(),
              tb_top.u_mac.tx_frames
              ));
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
    tb_info($sformatf(
            "uplink: %0d frames, largest %0d bytes, %0d dropped, burst peak %0.0f bytes",
            tb_top.u_mac.tx_frames,
            tb_top.u_mac.tx_max_frame,
            total_skipped,
            tb_top.u_mac.bucket_peak
            ));
  endtask

  // UL sections of one layer over symbols: a list of {start, count, beam}
  task automatic send_sections(int layer, int first_sym, int num_sym, int sections[$], int gap = 0);
    /*verilator no_inline_task*/
    for (int i = 0; i < sections.size(); i += 3)
      tb_top.u_env.send_cplane(M_UL, 0, layer, slot_of_sym(first_sym), first_sym % 14, num_sym,
                               16 * layer + i / 3, sections[i], sections[i+1], sections[i+2], gap);
  endtask

  function automatic int total_drops();
    int total;
    /*verilator no_inline_task*/
    total = 0;
    for (int s = 0; s < NSTREAM; s++) total += tb_top.u_mac.tx_skipped[s];
    return total;
  endfunction

  // Packets a step flushed that never left
  function automatic int flushed_unsent();
    int total;
    int sym;
    int section;
    int start;
    int num;
    int width;
    int dl;
    /*verilator no_inline_task*/
    total = 0;
    for (int s = 0; s < NSTREAM; s++) begin
      total += tb_top.u_mac.tx_skipped_flushed[s];
      for (int k = tb_top.u_mac.tx_next_index[s]; k < gfh_dpi_ul_packets(s); k++)
      if (gfh_dpi_ul_packet_info(s, k, sym, section, start, num, width, dl) == 1) total++;
    end
    return total;
  endfunction

  function automatic int expected_packets();
    int total;
    /*verilator no_inline_task*/
    total = 0;
    for (int s = 0; s < NSTREAM; s++) total += gfh_dpi_ul_packets(s);
    return total;
  endfunction

  // C-PLANE, WEIGHTS, CAPTURE AND PACKETS
  task automatic ul_basic();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 1800 * 14 + 3;
    setup(8, 2, 9, 0, first, '{17, 100, 101});
    wait_ul_open(first + 1);
    send_sections(0, first, 2, '{0, 8, 17});
    send_sections(1, first, 2, '{0, 4, 100, 4, 4, 101});
    finish(first + 1);
    if (tb_top.u_mac.tx_frames != 6)
      tb_fail($sformatf("%0d uplink frames, expected 6", tb_top.u_mac.tx_frames));
  endtask

  // UL COMMIT AT THE FIRST SYMBOL CAPTURED AFTER LOCK
  // Lock falls just after the air time of symbol 0, so symbol 0 is the first symbol captured and
  // its capture is the boundary of the commit aimed at its slot.
  task automatic ul_commit_first_symbol();
    int first;
    logic [31:0] value;
    /*verilator no_inline_task*/
    watchdog_cycles = 300_000;
    first = 1900 * 14;
    setup(8, 1, 9, 0, first, '{17}, 55000, P - 6144);
    tb_top.u_env.wait_now(tadd(air_of(first + 1), 4096 + 500));
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[10]) begin
      longint discards;
      tb_top.u_env.counter(23, discards);
      tb_fail($sformatf(
              "UL commit still pending after its slot's symbol 0 (UL_SYM_DISCARD %0d)", discards));
    end

    // Sections once capture has started, so the table has a slot
    send_sections(0, first + 3, 1, '{0, 8, 17});
    finish(first + 3);
  endtask

  // SEQUENCE IDS THROUGH 256, FROM 64 SECTIONS PER LAYER-SYMBOL
  task automatic ul_seq_wrap();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    first = 2050 * 14 + 1;
    setup(273, 1, 9, 0, first, '{30, 31});
    wait_ul_open(first);
    for (int i = 0; i < 65; i++) begin
      tb_top.u_env.send_cplane(M_UL, 0, 0, slot_of_sym(first), first % 14, 5, i, 4 * i, 4,
                               30 + i % 2);
    end
    finish(first + 4);
    tb_top.u_env.expect_counter(C_UL_REJ_FULL, 1, "65th section");
    if (tb_top.u_mac.tx_sent[0] != 320)
      tb_fail($sformatf("stream 0 sent %0d frames, expected 320", tb_top.u_mac.tx_sent[0]));
  endtask

  // THE BURST BOUND WITH A SLOW SHAPER AND A SMALL BUCKET
  task automatic ul_shaper();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 2150 * 14 + 2;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 24, 4, 9);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 1000);
    tb_top.u_env.cfg_shaper(1000, 1600);
    tb_top.u_env.cfg_mtu(0);
    tb_top.u_env.weight_row_random(M_UL, 0, 50);
    tb_top.u_env.commit(M_UL, slot_of_sym(first));
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);
    wait_ul_open(first);
    for (int l = 0; l < 4; l++) send_sections(l, first, 3, '{0, 24, 50});
    finish(first + 2);
    if (tb_top.u_mac.bucket_peak < 700.0)
      tb_fail(
          $sformatf(
          "burst peak %0.0f bytes never came near the 1,600-byte bucket", tb_top.u_mac.bucket_peak
          ));
  endtask

  // WIDTH CHANGE AT RUN TIME
  // Mant 9 to 12 written in slot s_w: the last symbol of slot s_w + 1 leaves at width 9, the first
  // of slot s_w + 2 at width 12.
  task automatic ul_width_change();
    int slot_w;
    int old_sym;
    int new_sym;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    slot_w = 2250;
    old_sym = (slot_w + 1) * 14 + 13;
    new_sym = (slot_w + 2) * 14;
    setup(20, 2, 9, 0, slot_w * 14 + 5, '{60}, 55000, 20000);
    tb_top.u_env.wait_now(tadd(air_of(slot_w * 14 + 5), 2000));
    tb_top.u_env.cfg_carrier(0, 20, 2, 12);
    wait_ul_open(old_sym);
    for (int l = 0; l < 2; l++) send_sections(l, old_sym, 1, '{0, 20, 60});
    wait_ul_open(new_sym);
    for (int l = 0; l < 2; l++) send_sections(l, new_sym, 1, '{0, 20, 60});
    finish(new_sym);
    if (tb_top.u_mac.tx_frames != 4)
      tb_fail($sformatf("%0d frames, expected 4", tb_top.u_mac.tx_frames));
  endtask

  // UPLINK ACROSS THE FRAME-ID WRAP
  task automatic ul_frame_wrap();
    int last_old;
    bit step;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    last_old = NSYM - 2;
    setup(8, 2, 9, 0, last_old, '{70, 71});
    wait_ul_open(last_old);
    for (int l = 0; l < 2; l++) send_sections(l, last_old, 2, '{0, 8, 70 + l});
    tb_top.u_env.wait_now(tadd(air_of(last_old), 100));
    wait_ul_open(0);
    for (int l = 0; l < 2; l++) send_sections(l, 0, 2, '{0, 4, 70, 4, 4, 71});
    tb_top.u_timing.pps(64, 0, step, cyc_of(0, cyc_now()));
    if (step) tb_fail("testbench saw the wrap PPS as a step");
    finish(1);
    tb_top.u_env.expect_counter(C_UL_REJ_SLOT, 0, "UL sections rejected for their slot");
    tb_top.u_env.expect_counter(C_UL_REJ_LATE, 0, "UL sections rejected late");
    if (tb_top.u_mac.tx_frames != 12)
      tb_fail($sformatf("%0d frames, expected 12", tb_top.u_mac.tx_frames));
  endtask

  // BOTH CARRIERS AT FULL SIZE
  // Full-band sections of 2 symbols on all 8 streams, with the reset windows and the bring-up
  // shaper. Each symbol's completion is the time from its last RE on radio RX to the end of its last
  // frame on MAC TX.
  task automatic ul_two_carriers();
    localparam int COMPLETION_MAX = 18432;  // 30 us
    int first;
    int slot;
    int beam  [NCARRIER][NLAYER];
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 2500 * 14 + 2;
    slot = slot_of_sym(first);
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 273, 4, 9);
    tb_top.u_env.cfg_carrier(1, 273, 4, 9);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < NLAYER; l++) begin
        beam[c][l] = 300 + 10 * c + l;
        tb_top.u_env.weight_row_random(M_UL, c, beam[c][l]);
      end
    end
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);
    wait_ul_open(first);
    for (int c = 0; c < NCARRIER; c++)
      for (int l = 0; l < NLAYER; l++)
        tb_top.u_env.send_cplane(M_UL, c, l, slot, first % 14, 2, 16 * (c * NLAYER + l), 0, 273,
                                 beam[c][l]);
    finish(first + 1);

    if (expected_packets() != 96 || tb_top.u_mac.tx_frames != 96)
      tb_fail($sformatf(
              "model made %0d packets and %0d frames left, expected 96",
              expected_packets(),
              tb_top.u_mac.tx_frames
              ));

    // Uplink completion per symbol
    for (int k = 0; k < 2; k++) begin
      longint completion;
      if (!tb_top.u_phy.ul_last_beat_cyc.exists(
              first + k
          ) || !tb_top.u_mac.tx_sym_last_cyc.exists(
              first + k
          ))
        tb_fail($sformatf("symbol %0d has no capture or no frame", first + k));
      completion = tb_top.u_mac.tx_sym_last_cyc[first+k] - tb_top.u_phy.ul_last_beat_cyc[first+k];
      tb_info($sformatf(
              "symbol %0d: last RE to last frame %0d cycles (%0.2f us)",
              first + k,
              completion,
              real'(completion) / 614.4
              ));
      if (completion > COMPLETION_MAX)
        tb_fail(
            $sformatf(
            "symbol %0d completed %0d cycles after its last RE, over 30 us", first + k, completion
            ));
    end
  endtask

  // SECTIONS SPLIT AT A 1,500-BYTE MTU
  task automatic ul_mtu_split();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 2100 * 14 + 9;
    setup(120, 2, 9, 0, first, '{5, 6});
    wait_ul_open(first);
    send_sections(0, first, 1, '{0, 120, 5});
    send_sections(1, first, 1, '{10, 60, 6, 70, 50, 5});
    finish(first);
    if (expected_packets() != 6)
      tb_fail($sformatf("model made %0d packets, expected 6", expected_packets()));
    if (tb_top.u_mac.tx_max_frame > 1514) tb_fail("frame over the 1,500-byte MTU");
  endtask

  // SECTIONS SPLIT AT A 9,000-BYTE MTU, UNCOMPRESSED
  task automatic ul_jumbo();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 2300 * 14 + 1;
    setup(273, 1, 16, 1, first, '{40});
    wait_ul_open(first);
    send_sections(0, first, 1, '{0, 273, 40});
    finish(first);
    if (expected_packets() != 2)
      tb_fail($sformatf("model made %0d packets, expected 2", expected_packets()));
    if (tb_top.u_mac.tx_jumbo_frames == 0) tb_fail("no jumbo frame sent");
  endtask

  // BACKPRESSURE INSIDE FRAMES AND 50 US STALLS BETWEEN THEM, UNDER LOAD
  task automatic ul_mac_stall();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 900_000;
    first = 2400 * 14 + 2;
    setup(273, 4, 9, 0, first, '{1, 2, 3, 4});
    tb_top.u_mac.tx_mode = 2;
    tb_top.u_mac.tx_between_stall_pct = 25;
    wait_ul_open(first);
    for (int l = 0; l < 4; l++) send_sections(l, first, 4, '{0, 273, l + 1});
    finish(first + 3, 1);
    tb_info($sformatf(
            "%0d long stalls, %0d frames", tb_top.u_mac.tx_long_stalls, tb_top.u_mac.tx_frames));
    if (tb_top.u_mac.tx_long_stalls == 0) tb_fail("no long stall happened");
  endtask

  // PACKETS DROPPED AT GRANT WHEN THE WINDOW IS TOO SHORT FOR THE LOAD
  task automatic ul_window_drop();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    first = 2600 * 14 + 4;
    setup(273, 4, 16, 0, first, '{7}, 15000);
    tb_top.u_mac.tx_mode = 1;
    wait_ul_open(first + 1);
    for (int l = 0; l < 4; l++) send_sections(l, first, 2, '{0, 273, 7});
    finish(first + 1, 1);
    if (total_drops() == 0) tb_fail("a 15 us window dropped nothing");
  endtask

  // BACKWARD TIME STEP WHILE PACKETS ARE QUEUED
  task automatic ul_step_backward();
    int first;
    bit step;
    longint discards;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    first = 2700 * 14 + 2;
    setup(273, 4, 9, 0, first, '{9});
    wait_ul_open(first + 1);
    for (int l = 0; l < 4; l++) send_sections(l, first, 2, '{0, 273, 9});

    // Step back 20 us while the first symbol's packets are leaving
    tb_top.u_env.wait_now(tadd(air_of(first + 1), 6000));
    tb_top.u_timing.pps_at(tadd(now_tb(), P - 12288 + 65), 0, step);
    if (!step) tb_fail("backward step not seen by the testbench");
    tb_top.u_env.wait_cycles(3 * SYM_CYC);
    tb_top.u_env.counter(C_STEP_DISCARD, discards);
    tb_info($sformatf(
            "step discards %0d, flushed packets sent %0d, not sent %0d",
            discards,
            tb_top.u_mac.tx_sent_flushed,
            flushed_unsent()
            ));
    if (flushed_unsent() > 0 && discards == 0)
      tb_fail("queued packets vanished at the step, none counted");
    if (flushed_unsent() == 0 && tb_top.u_mac.tx_sent_flushed == 0)
      tb_fail("no packet was queued at the step, so the test saw nothing");
    tb_top.u_env.check_model_counters("after the step");
    tb_top.u_env.check_time_steps();
  endtask

endmodule
