`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_reset_ports;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LEAD = 92160;
  localparam int UL_BEAM_BASE = 40;
  localparam int CORE_RESET = 300;  // cycles, about 190 MAC cycles
  localparam int TLAST_HOLD = 240;  // MAC cycles, inside the 256 allowed after a first beat
  localparam int RESET_SETTLE = 20;  // MAC cycles into a reset before frames start
  localparam int MAC_RESET = 300;  // MAC cycles
  localparam int RRX_BEATS = 48;
  localparam int PPS_RESET = 200;

  // HELPERS
  task automatic wait_mac_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge tb_top.mac_clk);
  endtask

  // Every counter reads 0 except UL_SYM_DISCARD, which reads sym_discards
  task automatic expect_counters_cleared(int sym_discards, string what);
    longint value;
    string  wrong;
    /*verilator no_inline_task*/
    wrong = "";
    for (int i = 0; i < NCNT; i++) begin
      tb_top.u_env.counter(i, value);
      if (value != (i == C_UL_SYM_DISCARD ? sym_discards : 0))
        wrong = {wrong, $sformatf(" counter %0d is %0d;", i, value)};
    end
    if (wrong != "") tb_fail({what, ":", wrong});
  endtask

  task automatic expect_rx_frames(longint expected, string what);
    /*verilator no_inline_task*/
    tb_top.u_env.expect_counter(C_RX_FRAMES, expected, {what, ", RX_FRAMES"});
  endtask

  // Carrier 0 at 100 PRBs, 2 layers and 9 bits, uplink only, with a slow shaper so that frames wait
  task automatic ul_setup(int first_sym);
    /*verilator no_inline_task*/
    tb_top.u_tests_ul.setup(100, 2, 9, 0, first_sym, '{UL_BEAM_BASE, UL_BEAM_BASE + 1}, 55000);
    tb_top.u_env.cfg_shaper(2000, 1600);
  endtask

  // Ten sections of 10 PRBs per layer over the symbols, 20 frames per symbol
  task automatic ul_sections(int first_sym, int num_sym);
    /*verilator no_inline_task*/
    tb_top.u_tests_ul.wait_ul_open(first_sym);
    for (int l = 0; l < 2; l++)
      for (int i = 0; i < 10; i++)
        tb_top.u_env.send_cplane(M_UL, 0, l, slot_of_sym(first_sym), first_sym % 14, num_sym,
                                 16 * l + i, 10 * i, 10, UL_BEAM_BASE + l);
  endtask

  // CORE RESET AGAINST BOTH MAC PORTS
  // A core reset starts while the MAC holds tready low on the tlast beat of an uplink frame and
  // more frames wait in the block. Received frames start during the reset, the last of them ending
  // after it, and radio RX beats run from 24 cycles before the end of the reset to 24 after it.
  // The held frame must complete with tuser low and take its sequence ID, but it is not in
  // TX_FRAMES, and no other stored frame may follow it. Every frame that started during the reset
  // must be dropped, and the radio RX beats after the reset are no packet, so all counters read 0.
  // A radio RX packet after an idle cycle then counts once in UL_SYM_DISCARD, because the block is
  // unlocked. Frames that start after the MAC side has seen the reset end are committed and
  // counted as the model says. After a second bring-up the uplink IDs go on from the held frame's,
  // every packet leaves exact, and TX_FRAMES and RX_FRAMES count only what came after the reset.
  task automatic reset_core_mac_side();
    int first;
    int second;
    int frames_before;
    int errors_before;
    int core_frames_before;
    int rx_base;
    int tx_base;
    int during;
    /*verilator no_inline_task*/
    watchdog_cycles = 900_000;
    first = 2600 * 14 + 3;
    ul_setup(first);
    ul_sections(first, 2);

    // Radio RX of the first symbol has ended and its frames wait for tokens
    tb_top.u_env.wait_now(tadd(air_of(first + 1), 3000));
    if (tb_top.u_phy.ul_busy) tb_fail("radio RX still busy before the core reset");
    tb_top.u_env.wait_rx_idle();
    tb_top.u_tests_probe.hold_last_beat(TLAST_HOLD);
    frames_before = tb_top.u_mac.tx_frames;
    errors_before = tb_top.u_mac.tx_error_frames;
    core_frames_before = tb_top.u_mac.rx_core_reset_frames;
    tb_top.u_mac.tx_check_model = 0;
    fork
      tb_top.core_reset(CORE_RESET);
      begin
        while (tb_top.rst_n !== 1'b0) @(posedge tb_top.mac_clk);
        wait_mac_cycles(RESET_SETTLE);
        if (!(tb_top.mac_tx_tvalid === 1'b1 && tb_top.mac_tx_tlast === 1'b1 &&
              tb_top.mac_tx_tready === 1'b0))
          tb_fail("the tlast beat is not waiting at the MAC TX port during the core reset");

        // Three C-plane frames, then a U-plane frame of 40 PRBs that outlasts the reset
        tb_top.u_env.send_cplane(M_DL, 0, 0, slot_of_sym(first) + 1, 2, 1, 3, 0, 20, 7);
        tb_top.u_env.send_cplane(M_DL, 0, 1, slot_of_sym(first) + 1, 2, 1, 4, 0, 20, 7);
        tb_top.u_env.send_cplane(M_UL, 0, 0, slot_of_sym(first) + 1, 2, 1, 5, 0, 20, 7);
        tb_top.u_env.send_uplane(0, 0, first + 14, 0, 40);
      end
      begin
        while (tb_top.rst_n !== 1'b0) @(posedge tb_top.clk);
        repeat (CORE_RESET - RRX_BEATS / 2) @(posedge tb_top.clk);
        tb_top.u_phy.stray_here(RRX_BEATS);
      end
    join
    tb_top.u_mac.wait_rx_idle();
    during = tb_top.u_mac.rx_core_reset_frames - core_frames_before;
    if (during != 4)
      tb_fail($sformatf("%0d of the 4 received frames started during the core reset", during));

    // The held frame completes, and nothing follows it
    while (tb_top.u_mac.tx_frames + tb_top.u_mac.tx_error_frames == frames_before + errors_before)
      @(posedge tb_top.mac_clk);
    tb_top.u_env.wait_cycles(2000);
    if (tb_top.u_mac.tx_error_frames != errors_before)
      tb_fail("a MAC TX frame ended with tuser after the core reset, whose tlast beat was waiting");
    if (tb_top.u_mac.tx_frames != frames_before + 1)
      tb_fail($sformatf(
              "%0d frames completed at MAC TX after the core reset, expected only the held one",
              tb_top.u_mac.tx_frames - frames_before
              ));
    tb_top.u_mac.tx_check_model = 1;
    expect_counters_cleared(0, "after the core reset");
    tb_top.u_phy.stray_here(RRX_BEATS);
    tb_top.u_env.wait_cycles(200);
    expect_counters_cleared(1, "after a radio RX packet");

    // Frames after the reset are taken
    rx_base = tb_top.u_mac.rx_sent;
    tx_base = tb_top.u_mac.tx_frames;
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot_of_sym(first) + 2, 2, 1, 6, 0, 20, 7);
    tb_top.u_env.send_cplane(M_UL, 0, 1, slot_of_sym(first) + 2, 2, 1, 7, 0, 20, 7);
    tb_top.u_env.send_uplane(0, 1, first + 28, 0, 10);
    tb_top.u_env.wait_rx_idle();
    if (tb_top.u_mac.rx_core_reset_frames - core_frames_before != during)
      tb_fail("a frame after the core reset started too early");
    expect_rx_frames(tb_top.u_mac.rx_sent - rx_base, "frames after the core reset");
    tb_top.u_env.check_model_counters("frames after the core reset");

    // Second bring-up with uplink traffic
    second = 2700 * 14 + 3;
    ul_setup(second);
    ul_sections(second, 2);
    tb_top.u_tests_ul.finish(second + 1);
    if (tb_top.u_mac.tx_frames - tx_base != tb_top.u_tests_ul.expected_packets())
      tb_fail($sformatf(
              "%0d frames left after the core reset, the model made %0d",
              tb_top.u_mac.tx_frames - tx_base,
              tb_top.u_tests_ul.expected_packets()
              ));
    tb_top.u_env.expect_counter(C_TX_FRAMES, tb_top.u_mac.tx_frames - tx_base,
                                "TX_FRAMES after the core reset");
    expect_rx_frames(tb_top.u_mac.rx_sent - rx_base, "end of test");
  endtask

  // PPS AT THE END OF A CORE RESET
  // Locked and running, a core reset ends while i_pps is high, so that PPS must be ignored: no lock,
  // no strobe and TIME_CYCLE 0 for more than a slot. A PPS after it locks. A second core reset then
  // ends one cycle before a PPS edge, so the first clock edge that takes the reset as ended also
  // takes i_pps low. That PPS must lock at the position of its ToD. An edge at the same clock edge
  // as the reset's end is left out, because the block may take i_pps as already high there.
  task automatic reset_core_pps();
    longint edge_cyc;
    logic [31:0] value;
    bit step;
    longint sec;
    int unsigned ns;
    int strobes;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_200_000;
    tb_top.u_env.power_on();
    tb_top.u_env.lock_before(500 * 14 + 3, 20000);
    tb_top.u_tests_time.wait_strobes(2);

    // PPS high across the end of the reset
    fork
      tb_top.core_reset(PPS_RESET);
      begin
        while (tb_top.rst_n !== 1'b0) @(posedge tb_top.clk);
        repeat (PPS_RESET / 2) @(posedge tb_top.clk);
        tb_top.u_timing.o_tod <= {48'(7), 32'(250_000_000), 16'h0};
        repeat (64) @(posedge tb_top.clk);
        tb_top.u_timing.o_pps <= 1'b1;
      end
    join
    repeat (40) @(posedge tb_top.clk);
    tb_top.u_timing.o_pps <= 1'b0;
    strobes = tb_top.u_timing.strobes;
    tb_top.u_env.wait_cycles(320_000);
    if (tb_top.u_timing.strobes != strobes) tb_fail("symbol strobes after a PPS high at reset end");
    tb_top.u_tests_time.expect_irq_bit(IRQ_LOCK, 0, "PPS high as the core reset ended");
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[8]) tb_fail("STATUS.locked set by a PPS high as the core reset ended");
    tb_top.u_env.reg_read(A_TIME_CYCLE, value);
    if (value != 0) tb_fail($sformatf("TIME_CYCLE %0d while unlocked", value));

    // The next PPS locks
    tb_top.u_env.lock_before(900 * 14 + 5, 20000, 2);
    tb_top.u_tests_time.expect_irq_bit(IRQ_LOCK, 1, "PPS after the ignored one");
    tb_top.u_tests_time.check_time_cycle("PPS after the ignored one");
    tb_top.u_tests_time.wait_strobes(2);

    // PPS edge one cycle after a second reset
    @(posedge tb_top.clk);
    edge_cyc = cyc_now() + 2 + PPS_RESET;
    pos_tod(tadd(air_of(1300 * 14 + 2), P - 20000), 4, sec, ns);
    fork
      tb_top.core_reset(PPS_RESET);
      begin
        tb_top.u_timing.pps(sec, ns, step, edge_cyc);
      end
    join
    tb_top.u_tests_time.expect_irq_bit(IRQ_LOCK, 1, "PPS edge one cycle after reset");
    tb_top.u_env.reg_read(A_STATUS, value);
    if (!value[8]) tb_fail("STATUS.locked clear after a PPS edge one cycle after reset");
    tb_top.u_tests_time.check_time_cycle("PPS edge one cycle after reset");
    tb_top.u_tests_time.wait_strobes(3);
    tb_top.u_env.check_time_steps();
  endtask

  // MAC RX DURING A MAC-DOMAIN RESET
  // Carrier 0 at 100 PRBs, one layer and 9 bits. Symbol m plays while the MAC domain is reset for
  // 300 MAC cycles, and the MAC keeps sending: a section of m + 1 over PRBs 0 to 49 and its
  // U-plane start and end inside the reset. The block must drop both. In the first MAC cycle after
  // the reset a section of m + 1 over PRBs 0 to 99 arrives, then its U-plane, so the section must
  // be accepted and play exactly, with no duplicate. RX_FRAMES counts only the frames that started
  // outside the reset, and every counter matches the model.
  task automatic reset_mac_rx_drop();
    int m;
    int during;
    int frames_before;
    int reset_frames_before;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    m = 2200 * 14;
    tb_top.u_tests_dl.setup(100, 1, 9, m);
    tb_top.u_tests_dl.wait_open(m + 1);
    tb_top.u_tests_dl.send_sections(m, 1, 1, 100);
    tb_top.u_tests_dl.send_symbol(m, 1, 100, 50);
    tb_top.u_env.wait_rx_idle();

    // Reset while m plays
    tb_top.u_env.wait_now(tadd(air_of(m), P - dl_playout_cyc() + 500));
    frames_before = tb_top.u_mac.rx_sent;
    reset_frames_before = tb_top.u_mac.rx_mac_reset_frames;
    tb_top.u_mac.rx_in_reset = 1;
    fork
      tb_top.u_mac.reset_domain(MAC_RESET);
      begin
        while (tb_top.mac_rst_n !== 1'b0) @(posedge tb_top.mac_clk);
        wait_mac_cycles(RESET_SETTLE);
        tb_top.u_env.send_cplane(M_DL, 0, 0, slot_of_sym(m + 1), (m + 1) % 14, 1, 8, 0, 50,
                                 tb_top.u_tests_dl.beam_of_layer[0]);
        tb_top.u_env.send_uplane(0, 0, m + 1, 0, 50);
        tb_top.u_mac.wait_rx_idle();

        // The next section starts in the first MAC cycle after the reset
        forever begin
          @(negedge tb_top.mac_clk);
          if (tb_top.u_mac.reset_cycles_left == 0) break;
        end
        tb_top.u_env.send_cplane(M_DL, 0, 0, slot_of_sym(m + 1), (m + 1) % 14, 1, 9, 0, 100,
                                 tb_top.u_tests_dl.beam_of_layer[0]);
        @(negedge tb_top.mac_clk);
        if (!(tb_top.mac_rst_n === 1'b1 && tb_top.mac_rx_tvalid === 1'b1 &&
              tb_top.u_mac.rx_mac_reset_frames - reset_frames_before == 2))
          tb_fail("the section did not start in the first MAC cycle after the reset");
      end
    join
    tb_top.u_mac.rx_in_reset = 0;
    during = tb_top.u_mac.rx_mac_reset_frames - reset_frames_before;
    if (during != 2) tb_fail($sformatf("%0d of the 2 frames started during the MAC reset", during));
    if (tb_top.u_mac.rx_cut != 0) tb_fail("a received frame was open as the MAC reset started");

    tb_top.u_tests_dl.send_symbol(m + 1, 1, 100, 50);
    tb_top.u_tests_dl.finish(m + 1);
    tb_top.u_env.expect_counter(C_RX_RESET_LOSS, 0, "RX_RESET_LOSS");
    expect_rx_frames(tb_top.u_mac.rx_sent - tb_top.u_mac.rx_mac_reset_frames, "end of test");
  endtask

endmodule
