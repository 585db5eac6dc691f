`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_edges;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int MARGIN = 1229;  // 2 us

  // CORE RESET IN A RADIO RX PACKET
  localparam int RESET_PRBS = 10;
  localparam int RESET_LAYERS = 2;
  localparam int RESET_LEAD = 40000;  // lock, before air time of the first symbol of a run
  localparam int RESET_ROUNDS = 9;
  localparam int RESET_MIN = 16;
  localparam int RESET_MAX = 24;
  localparam int IDLE_MIN = 1;  // beats after the reset ends before the idle cycle
  localparam int IDLE_MAX = 8;
  localparam int TAIL_MIN = 24;  // beats of the remainder at least
  localparam int COUNT_WAIT = 300;  // a discarded packet is counted within this after its tlast

  // UL SECTIONS AT THE LARGEST UL OPEN
  // The UL_OPEN rule of the register map: open_ul at most a slot less the long symbol 0
  localparam int UL_OPEN_MAX_CYC = SLOT_CYC - 22240;
  localparam int EDGE_PRBS = 24;
  localparam int EDGE_LAYERS = 2;
  localparam int EDGE_ROUNDS = 6;
  localparam int EDGE_LOCK_LEAD = 20000;  // before symbol 0 of the first slot
  localparam int CLOSE_MAX_CYC = 1000;
  localparam int NEAR_MIN = 1;  // last byte of the first section after air(s, 0) - open
  localparam int NEAR_MAX = 20;
  localparam int FAR_MIN = 20;  // and of the others
  localparam int FAR_MAX = 270;
  localparam int FAR_SECTIONS = 4;
  localparam int MAC_LEAD = 13;  // core cycles from a send to the tlast of a C-plane frame
  localparam int TABLE_WAIT = 4000;  // an accepted section is in the table by then

  int reset_beams[$] = '{41, 42};
  int edge_beams [$] = '{51, 52};

  // Largest ns setting that converts to at most cyc cycles, by floor(ns × 384 / 625)
  function automatic int unsigned ns_for_cyc(int cyc);
    /*verilator no_inline_task*/
    return int'(((longint'(cyc) + 1) * 625 - 1) / 384);
  endfunction

  // CORE RESET IN A RADIO RX PACKET, HELPERS
  // Bring-up, lock and a normal uplink run of two symbols, checked against the model
  task automatic normal_run(int first, string what);
    int frames_before;
    /*verilator no_inline_task*/
    frames_before = tb_top.u_mac.tx_frames;
    tb_top.u_phy.ul_last_captured = -1;
    tb_top.u_tests_ul.setup(RESET_PRBS, RESET_LAYERS, 9, 0, first, reset_beams, 30000, RESET_LEAD);
    tb_top.u_tests_ul.wait_ul_open(first);
    tb_top.u_tests_ul.send_sections(0, first, 2, '{0, RESET_PRBS, reset_beams[0]});
    tb_top.u_tests_ul.send_sections(1, first, 2,
                                    '{0, 4, reset_beams[1], 4, RESET_PRBS - 4, reset_beams[0]});
    tb_top.u_tests_ul.finish(first + 1);
    if (tb_top.u_tests_ul.expected_packets() != 6 ||
        tb_top.u_mac.tx_frames - frames_before != tb_top.u_tests_ul.expected_packets())
      tb_fail($sformatf(
              "%s: model made %0d packets and %0d frames left, expected 6",
              what,
              tb_top.u_tests_ul.expected_packets(),
              tb_top.u_mac.tx_frames - frames_before
              ));
  endtask

  // One round: a radio RX packet of a captured symbol is cut by a core reset of reset_len cycles
  // that starts at beat cut. The PHY goes on with it, leaves one idle cycle idle_after beats after
  // the reset and sends the rest to its tlast. Two whole packets follow, the second right after the
  // tlast of the first. The block is unlocked and its carrier disabled, so the beats before the
  // idle cycle are ignored and the remainder and each whole packet count once in UL_SYM_DISCARD.
  // The model is told of the three discards.
  task automatic reset_round(int cut, int reset_len, int idle_after);
    int beats;
    int m;
    longint strobe_cyc;
    longint start_cyc;
    longint seen_cyc;
    string what;
    /*verilator no_inline_task*/
    beats = RESET_PRBS * BEATS_PER_PRB;
    what = $sformatf("reset of %0d cycles at beat %0d, idle cycle %0d beats after it", reset_len,
                     cut, idle_after);

    // The packet of the symbol that ends at the next strobe, at the PHY's usual latency
    tb_top.u_phy.ul_active = 0;
    tb_top.u_env.wait_cycles(tb_top.u_phy.ul_latency + 50);
    while (tb_top.u_phy.ul_busy) @(posedge tb_top.clk);
    m = sym_at(now_tb());
    strobe_cyc = cyc_of(air_of(sym_wrap(m + 1)), cyc_now());
    start_cyc = strobe_cyc + tb_top.u_phy.ul_latency;
    tb_top.u_env.wait_cycles(start_cyc - cyc_now());
    fork
      tb_top.u_phy.stray_here(beats, cut + reset_len + idle_after, m % 14);
      begin
        repeat (cut - 1) @(posedge tb_top.clk);
        tb_top.core_reset(reset_len);
      end
    join

    // The monitor takes the first beat after the reset as a packet start, which shows that the
    // beats went on through the end of the reset
    seen_cyc = tb_top.u_rx_first.at[0][m%14];
    if (seen_cyc < start_cyc + cut + reset_len || seen_cyc > start_cyc + cut + reset_len + 2)
      tb_fail($sformatf(
              "%s: first radio RX beat taken after the reset in cycle %0d of the packet, planned %0d",
              what,
              seen_cyc - start_cyc,
              cut + reset_len
              ));
    tb_top.u_env.wait_cycles(COUNT_WAIT);
    tb_top.u_tests_reset_ports.expect_counters_cleared(1, {what, ", after the remainder"});

    tb_top.u_env.wait_cycles(5);
    tb_top.u_phy.stray_here(beats, -1, (m + 1) % 14);
    tb_top.u_phy.stray_here(beats, -1, (m + 2) % 14);
    tb_top.u_env.wait_cycles(COUNT_WAIT);
    tb_top.u_tests_reset_ports.expect_counters_cleared(3, {what, ", after two whole packets"});
    repeat (3) gfh_dpi_ul_rx_discard();
    tb_info($sformatf("%s: UL_SYM_DISCARD 1 after the remainder, 3 after two packets", what));
  endtask

  // CORE RESET IN A RADIO RX PACKET
  // Rounds sweep the reset length over 16 to 24 cycles, the idle position over 1 to 8 beats after
  // the reset and the cut over the packet, with the first beat of the remainder on antennas 0 to 3
  // in even rounds and 4 to 7 in odd ones. A normal run after every round's new bring-up must
  // leave exact against the model with consecutive sequence IDs.
  task automatic ul_reset_mid_rx();
    int beats;
    int first;
    int reset_len;
    int idle_after;
    int cut;
    /*verilator no_inline_task*/
    watchdog_cycles = 3_000_000;
    beats = RESET_PRBS * BEATS_PER_PRB;
    fork
      tb_top.u_rx_first.run();
    join_none
    for (int r = 0; r < RESET_ROUNDS; r++) begin
      first = (1000 + 40 * r) * 14 + 1;
      normal_run(first, $sformatf("run before round %0d", r));
      reset_len = RESET_MIN + r % (RESET_MAX - RESET_MIN + 1);
      idle_after = IDLE_MIN + (5 * r) % (IDLE_MAX - IDLE_MIN + 1);
      cut = int'($urandom_range(beats - RESET_MAX - IDLE_MAX - TAIL_MIN, 2));
      if ((cut + reset_len + idle_after) % 2 != r % 2) cut++;
      reset_round(cut, reset_len, idle_after);
    end
    normal_run((1000 + 40 * RESET_ROUNDS) * 14 + 1, "run after the last round");
  endtask

  // UL SECTIONS AT THE LARGEST UL OPEN, HELPERS
  // Sends a frame so that its tlast comes near a cycle
  task automatic send_at(rx_frame frame, longint last_cyc);
    /*verilator no_inline_task*/
    if (last_cyc - MAC_LEAD < cyc_now()) tb_fail("a C-plane frame is planned too late");
    tb_top.u_env.wait_cycles(last_cyc - MAC_LEAD - cyc_now());
    tb_top.u_mac.send(frame);
  endtask

  // Sections of symbol 0 of slot s, one whose last byte comes NEAR_MIN to NEAR_MAX cycles after
  // air(s, 0) - open and the others FAR_MIN to FAR_MAX cycles after it. The near one covers half
  // the band of one layer, and the far ones the rest of both layers.
  task automatic edge_round(int s, int round, output string wrong);
    longint edge_cyc;
    longint near_target;
    longint offset;
    int near_layer;
    int far_layer;
    int close_ns;
    int half;
    int id;
    longint before_slot;
    longint before_late;
    longint value;
    rx_frame near_frame;
    rx_frame far_frames[$];
    longint targets[$];
    string what;
    /*verilator no_inline_task*/
    what = $sformatf("slot %0d", s);
    wrong = "";
    half = EDGE_PRBS / 2;
    near_layer = round % 2;
    far_layer = 1 - near_layer;
    id = 100 * round;

    // A close of 0 to 1,000 cycles for the round
    close_ns = int'($urandom_range(ns_for_cyc(CLOSE_MAX_CYC), 0));
    tb_top.u_env.cfg_win_ul(ul_open_ns, close_ns, ul_txwin_ns, ul_guard_ns);
    tb_top.u_env.counter(C_UL_REJ_SLOT, before_slot);
    tb_top.u_env.counter(C_UL_REJ_LATE, before_late);

    edge_cyc = cyc_of(tadd(air_of(s * 14), P - int'(ns2cyc(ul_open_ns))), cyc_now());
    near_frame = tb_top.u_env.cplane_frame(M_UL, 0, near_layer, s, 0, 1, id, 0, half,
                                           edge_beams[near_layer]);
    far_frames.push_back(
        tb_top.u_env.cplane_frame(
        M_UL, 0, near_layer, s, 0, 1, id + 1, half, EDGE_PRBS - half, edge_beams[far_layer]));
    far_frames.push_back(tb_top.u_env.cplane_frame(
                         M_UL, 0, far_layer, s, 0, 1, id + 2, 0, 6, edge_beams[far_layer]));
    far_frames.push_back(tb_top.u_env.cplane_frame(
                         M_UL, 0, far_layer, s, 0, 1, id + 3, 6, 9, edge_beams[near_layer]));
    far_frames.push_back(
        tb_top.u_env.cplane_frame(
        M_UL, 0, far_layer, s, 0, 1, id + 4, 15, EDGE_PRBS - 15, edge_beams[far_layer]));

    // The tlast of a frame comes one or two cycles before its target. The near frame of the first
    // round aims at the first cycles after the open. The far targets are spread over their range
    // and at least a frame time and its gap apart.
    for (int i = 0; i < FAR_SECTIONS; i++)
      targets.push_back(FAR_MIN + 2 + i * 62 + longint'($urandom_range(44, 0)));
    near_target = NEAR_MIN + 2;
    if (round > 0) near_target += longint'($urandom_range(NEAR_MAX - NEAR_MIN - 2, 0));
    send_at(near_frame, edge_cyc + near_target);
    foreach (far_frames[i]) send_at(far_frames[i], edge_cyc + targets[i]);
    tb_top.u_mac.wait_rx_idle();

    // The stimulus must have met its ranges
    offset = near_frame.last_cyc - edge_cyc;
    if (offset < NEAR_MIN || offset > NEAR_MAX)
      tb_fail($sformatf(
              "%s: the near section's last byte came %0d cycles after the open", what, offset));
    foreach (far_frames[i]) begin
      offset = far_frames[i].last_cyc - edge_cyc;
      if (offset < FAR_MIN || offset > FAR_MAX)
        tb_fail($sformatf(
                "%s: a far section's last byte came %0d cycles after the open", what, offset));
    end

    tb_top.u_env.wait_cycles(TABLE_WAIT);
    tb_top.u_env.counter(C_UL_REJ_SLOT, value);
    if (value != before_slot) wrong = {wrong, $sformatf(" UL_REJ_SLOT +%0d;", value - before_slot)};
    tb_top.u_env.counter(C_UL_REJ_LATE, value);
    if (value != before_late) wrong = {wrong, $sformatf(" UL_REJ_LATE +%0d;", value - before_late)};
    tb_info($sformatf(
            "%s: close %0d ns, near section %0d cycles after the open, far ones %0d to %0d%s",
            what,
            close_ns,
            near_frame.last_cyc - edge_cyc,
            far_frames[0].last_cyc - edge_cyc,
            far_frames[FAR_SECTIONS-1].last_cyc - edge_cyc,
            wrong == "" ? "" : {", wrong:", wrong}
            ));
    if (wrong != "") wrong = {what, ":", wrong};
  endtask

  // A write of the UL group that the check must refuse for UL_OPEN, with nothing changed
  task automatic open_rejected(int unsigned open_ns, string what);
    logic [31:0] value;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << IRQ_CFG_REJECT);
    tb_top.u_env.reg_write(A_WIN_UL_OPEN, open_ns);
    tb_top.u_env.reg_write(A_WIN_UL_GUARD, ul_guard_ns);
    tb_top.u_env.expect_reason(RSN_UL_OPEN, what);
    tb_top.u_env.reg_read(A_IRQ_STATUS, value);
    if (!value[IRQ_CFG_REJECT]) tb_fail({what, ": IRQ_STATUS.CFG_REJECT clear"});
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << IRQ_CFG_REJECT);
    tb_top.u_tests_time.expect_reg(A_WIN_UL_OPEN, ul_open_ns, {what, ", WIN_UL_OPEN"});
    tb_top.u_tests_time.expect_reg(A_WIN_UL_CLOSE, ul_close_ns, {what, ", WIN_UL_CLOSE"});
    tb_top.u_tests_time.expect_reg(A_WIN_UL_TXWIN, ul_txwin_ns, {what, ", WIN_UL_TXWIN"});
    tb_top.u_tests_time.expect_reg(A_WIN_UL_GUARD, ul_guard_ns, {what, ", WIN_UL_GUARD"});

    // The staged open persists, so the active one is written back
    tb_top.u_env.reg_write(A_WIN_UL_OPEN, ul_open_ns);
    tb_top.u_env.reg_write(A_WIN_UL_GUARD, ul_guard_ns);
    tb_top.u_env.expect_reason(RSN_NONE, {what, ", active open written back"});
  endtask

  // UL SECTIONS AT THE LARGEST UL OPEN
  // With open_ul at the largest value the UL_OPEN rule accepts, a section of symbol 0 of slot s
  // opens at the strobe that ends symbol 0 of slot s - 1, which makes s the next slot of the
  // table. Sections that arrive from then on must be accepted and make their packets. Half way
  // through, a write of open_ul at 285,280 cycles and one at the largest value plus one cycle are
  // refused for UL_OPEN, and the rounds after them show the windows unchanged. +ul_open_ns runs
  // the rounds at another open.
  task automatic ul_open_max_edge();
    int x;
    int unsigned open_ns;
    string wrong;
    /*verilator no_inline_task*/
    watchdog_cycles = 3_000_000;
    x = 3000;
    open_ns = ns_for_cyc(UL_OPEN_MAX_CYC);
    void'($value$plusargs("ul_open_ns=%d", open_ns));
    tb_info($sformatf("UL open %0d ns, %0d cycles", open_ns, ns2cyc(open_ns)));
    tb_top.u_env.ul_bringup(0, EDGE_PRBS, EDGE_LAYERS, 9, open_ns, 0, 30000, 2000, edge_beams, x);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(x * 14, EDGE_LOCK_LEAD);

    for (int r = 0; r < EDGE_ROUNDS; r++) begin
      if (r == EDGE_ROUNDS / 2) begin
        open_rejected(ns_for_cyc(285280), "UL open of 285,280 cycles");
        open_rejected(ns_for_cyc(UL_OPEN_MAX_CYC + 1), "UL open one cycle past the largest");
      end
      edge_round(x + 1 + r, r, wrong);
      if (wrong != "") tb_fail({"section at the open rejected, ", wrong});
    end
    tb_top.u_tests_ul.finish((x + EDGE_ROUNDS) * 14);
    if (tb_top.u_tests_ul.expected_packets() != 5 * EDGE_ROUNDS ||
        tb_top.u_mac.tx_frames != tb_top.u_tests_ul.expected_packets())
      tb_fail($sformatf(
              "model made %0d packets and %0d frames left, expected %0d",
              tb_top.u_tests_ul.expected_packets(),
              tb_top.u_mac.tx_frames,
              5 * EDGE_ROUNDS
              ));
  endtask

endmodule
