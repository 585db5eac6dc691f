`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_sect;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int MARGIN = 1229;  // 2 us inside a window edge
  localparam int SECT_SETTLE = 4000;  // a section is in the table this long after its arrival
  localparam int PLANE_DL_C = 0;  // sequence planes of the environment
  localparam int PLANE_UL_C = 2;
  localparam int COMMIT_ACCESS = 3;  // access-phase cycles of a register write, PREADY included
  localparam int PRE_OPEN = 3000;  // a step lands this long before the next window opens
  localparam int LOCK_LEAD = 21504;  // 35 us, so the first boundary comes right after lock

  // COUNTERS WATCHED BY THE SECTION TESTS
  int watched[$];
  int unsigned snapshot[NCNT];

  function automatic void watch_init();
    /*verilator no_inline_task*/
    watched = '{C_NOT_FOR_US, C_MALFORMED, C_DL_REJ_SLOT, C_DL_REJ_LATE, C_DL_REJ_OVERLAP,
                C_DL_REJ_FULL, C_DL_REJ_RANGE, C_UL_REJ_SLOT, C_UL_REJ_LATE, C_UL_REJ_OVERLAP,
                C_UL_REJ_FULL, C_UL_REJ_RANGE};
    for (int s = 0; s < 2; s++) begin
      watched.push_back(C_DL_STREAM + 8 * s + CD_MALFORMED);
      watched.push_back(C_DL_STREAM + 8 * s + CD_SEQ_GAP_C);
      watched.push_back(C_UL_STREAM + 4 * s + CU_MALFORMED);
      watched.push_back(C_UL_STREAM + 4 * s + CU_SEQ_GAP_C);
    end
  endfunction

  function automatic void take_snapshot();
    /*verilator no_inline_task*/
    for (int i = 0; i < NCNT; i++) snapshot[i] = gfh_dpi_counter(i);
  endfunction

  function automatic bit is_reject_counter(int index);
    /*verilator no_inline_task*/
    return (index >= C_DL_REJ_SLOT && index <= C_UL_REJ_FULL) || index == C_DL_REJ_RANGE ||
        index == C_UL_REJ_RANGE;
  endfunction

  // Waits for the sections sent since the last snapshot to be taken, checks that the model counted
  // them where the stimulus aims (planned, or -1 for accepted), then compares the watched counters
  // and IRQ_STATUS.SECT_REJECT with the model. Any model reject count sets the flag.
  task automatic section_step(string what, int planned);
    longint value;
    logic [31:0] irq;
    bit rejected;
    string wrong;
    /*verilator no_inline_task*/
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.wait_cycles(SECT_SETTLE);

    rejected = 0;
    foreach (watched[i]) begin
      int index;
      int unsigned delta;
      index = watched[i];
      delta = gfh_dpi_counter(index) - snapshot[index];
      if (delta != ((index == planned) ? 1 : 0))
        tb_fail($sformatf(
                "%s: the model counted %0d in counter %0d, the stimulus aims at counter %0d",
                what,
                delta,
                index,
                planned
                ));
      if (delta != 0 && is_reject_counter(index)) rejected = 1;
    end

    wrong = "";
    foreach (watched[i]) begin
      tb_top.u_env.counter(watched[i], value);
      if (value != longint'(gfh_dpi_counter(watched[i])))
        wrong = {
          wrong,
          $sformatf(" counter %0d is %0d, model %0d;", watched[i], value, gfh_dpi_counter(watched[i]))
        };
    end
    if (wrong != "") tb_fail({what, ":", wrong});

    tb_top.u_env.reg_read(A_IRQ_STATUS, irq);
    if (irq[IRQ_SECT_REJECT] != rejected)
      tb_fail($sformatf("%s: IRQ_STATUS.SECT_REJECT %0d, model %0d", what, irq[IRQ_SECT_REJECT],
                        rejected));
    if (irq[IRQ_SECT_REJECT]) tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << IRQ_SECT_REJECT);
    tb_info($sformatf("%s: counters and SECT_REJECT (%0d) match the model", what, rejected));
    take_snapshot();
  endtask

  // WINDOW EDGES OF A DIRECTION
  function automatic int open_cyc(int dir);
    /*verilator no_inline_task*/
    return dir == M_DL ? dl_open_cyc() : int'(ns2cyc(ul_open_ns));
  endfunction

  function automatic int close_cyc(int dir);
    /*verilator no_inline_task*/
    return dir == M_DL ? dl_close_cyc() : int'(ns2cyc(ul_close_ns));
  endfunction

  task automatic wait_after(longint pos);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), pos) < 0) tb_top.u_env.wait_now(pos);
  endtask

  // SECTIONS REJECTED AMONG GOOD ONES
  // Layer 0 holds section A over three symbols, PRBs 20 to 29, and layer 1 the same PRBs. Sections
  // sharing one PRB at either edge of A, inside A, around A, and overlapping it in only one of two
  // symbols are rejected, those next to A are taken. A PRB range past the carrier, slots outside
  // the table and a late section follow. The DL U-plane of every PRB named is sent, so the rejected
  // sections' PRBs are counted as the model says.
  task automatic sect_reject(int dir);
    int slot;
    int first;
    int stream_malformed;
    longint consumer_pos;
    /*verilator no_inline_task*/
    slot  = dir == M_DL ? 3100 : 3150;
    first = slot * 14 + 2;
    if (dir == M_DL) tb_top.u_tests_dl.setup(273, 2, 9, first);
    else tb_top.u_tests_ul.setup(273, 2, 9, 0, first, '{17, 100, 511, 1023});
    watch_init();
    wait_after(tadd(air_of(first), P - open_cyc(dir) + MARGIN));
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << IRQ_SECT_REJECT);
    take_snapshot();

    // Accepted sections: A, the same PRBs on layer 1, and one that ends at the last PRB
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 2, 3, 1, 20, 10, 17);
    tb_top.u_env.send_cplane(dir, 0, 1, slot, 2, 3, 2, 20, 10, 100);
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 2, 3, 3, 263, 10, 511);
    section_step("A, its PRBs on layer 1, PRBs 263 to 272", -1);

    // Overlaps with A
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 2, 3, 4, 10, 11, 1023);
    section_step("PRBs 10 to 20, A's first PRB", dir == M_DL ? C_DL_REJ_OVERLAP : C_UL_REJ_OVERLAP);
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 2, 3, 5, 29, 7, 1023);
    section_step("PRBs 29 to 35, A's last PRB", dir == M_DL ? C_DL_REJ_OVERLAP : C_UL_REJ_OVERLAP);
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 2, 3, 6, 22, 4, 1023);
    section_step("PRBs 22 to 25, inside A", dir == M_DL ? C_DL_REJ_OVERLAP : C_UL_REJ_OVERLAP);
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 2, 3, 7, 15, 20, 1023);
    section_step("PRBs 15 to 34, around A", dir == M_DL ? C_DL_REJ_OVERLAP : C_UL_REJ_OVERLAP);

    // Next to A on either side
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 2, 3, 9, 10, 10, 1023);
    section_step("PRBs 10 to 19, next to A", -1);
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 2, 3, 10, 30, 10, 1023);
    section_step("PRBs 30 to 39, next to A", -1);

    // U-plane of the first three symbols, inside every window
    if (dir == M_DL) begin
      wait_after(tadd(air_of(first + 2), P - open_cyc(dir) + MARGIN));
      for (int k = 0; k < 3; k++) begin
        tb_top.u_env.send_uplane(0, 0, first + k, 10, 30);
        tb_top.u_env.send_uplane(0, 0, first + k, 263, 10);
        tb_top.u_env.send_uplane(0, 1, first + k, 20, 10);
      end
      tb_top.u_mac.wait_rx_idle();
      if (tdiff(now_tb(), tadd(air_of(first), P - close_cyc(dir) - MARGIN)) > 0)
        tb_fail("testbench sent the U-plane of the first symbols too late");
    end

    // Two symbols overlapping A in its last symbol only, once the window of the first is open
    wait_after(tadd(air_of(first + 2), P - open_cyc(dir) + MARGIN));
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 4, 2, 8, 20, 10, 1023);
    section_step("symbols 4 and 5, overlapping A in symbol 4 only",
                 dir == M_DL ? C_DL_REJ_OVERLAP : C_UL_REJ_OVERLAP);

    // PRB range past the 273 of the carrier. The receive checks come before the section checks,
    // so the frame is malformed and its sequence ID is not taken.
    stream_malformed = dir == M_DL ? C_DL_STREAM + CD_MALFORMED : C_UL_STREAM + CU_MALFORMED;
    tb_top.u_env.send_cplane(dir, 0, 0, slot, 5, 1, 11, 265, 9, 17);
    tb_top.u_env.seq_next[dir == M_DL ? PLANE_DL_C : PLANE_UL_C][0] =
        (tb_top.u_env.seq_next[dir == M_DL ? PLANE_DL_C : PLANE_UL_C][0] + 255) % 256;
    section_step("PRBs 265 to 273", stream_malformed);

    // Slots outside the table: two ahead, and the one the consumer has just left
    tb_top.u_env.send_cplane(dir, 0, 0, slot + 2, 0, 1, 12, 0, 4, 17);
    section_step("two slots ahead", dir == M_DL ? C_DL_REJ_SLOT : C_UL_REJ_SLOT);
    if (dir == M_DL) consumer_pos = tadd(air_of(slot * 14), P - dl_playout_cyc() + MARGIN);
    else consumer_pos = tadd(air_of(slot * 14 + 1), tb_top.u_phy.ul_latency + MARGIN);
    wait_after(consumer_pos);
    tb_top.u_env.send_cplane(dir, 0, 0, slot - 1, 5, 1, 13, 0, 4, 17);
    section_step("the slot before the consumer's", dir == M_DL ? C_DL_REJ_SLOT : C_UL_REJ_SLOT);

    // U-plane of the fourth symbol: the PRBs of the overlapping, past-range and late sections
    if (dir == M_DL) begin
      wait_after(tadd(air_of(first + 3), P - open_cyc(dir) + MARGIN));
      tb_top.u_env.send_uplane(0, 0, first + 3, 20, 10);
      tb_top.u_env.send_uplane(0, 0, first + 3, 265, 8);
      tb_top.u_env.send_uplane(0, 1, first + 3, 50, 10);
    end

    // After the close of its first symbol
    wait_after(tadd(air_of(first + 3), P - close_cyc(dir) + MARGIN));
    tb_top.u_env.send_cplane(dir, 0, 1, slot, 5, 1, 14, 50, 10, 100);
    section_step("after the close", dir == M_DL ? C_DL_REJ_LATE : C_UL_REJ_LATE);

    // The stimulus must have reached the model as planned
    if (gfh_dpi_counter(dir == M_DL ? C_DL_REJ_OVERLAP : C_UL_REJ_OVERLAP) != 5 ||
        gfh_dpi_counter(dir == M_DL ? C_DL_REJ_SLOT : C_UL_REJ_SLOT) != 2 ||
        gfh_dpi_counter(dir == M_DL ? C_DL_REJ_LATE : C_UL_REJ_LATE) != 1 ||
        gfh_dpi_counter(stream_malformed) != 1)
      tb_fail("the model did not see the planned rejections");

    if (dir == M_DL) begin
      tb_top.u_tests_dl.finish(first + 3, 0);
      if (gfh_dpi_counter(C_DL_STREAM + CD_UNSCHEDULED) != 18 ||
          gfh_dpi_counter(C_DL_STREAM + 8 + CD_UNSCHEDULED) != 10)
        tb_fail("the model did not count the planned unscheduled PRBs");
      tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
      tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
      tb_top.u_env.expect_counter(C_CPLANE_DROP, 0, "C-plane drop");
    end else begin
      tb_top.u_tests_ul.finish(first + 3);
      if (tb_top.u_mac.tx_frames != 15 || tb_top.u_tests_ul.expected_packets() != 15)
        tb_fail($sformatf(
                "%0d uplink frames left and the model made %0d packets, expected 15",
                tb_top.u_mac.tx_frames,
                tb_top.u_tests_ul.expected_packets()
                ));
      tb_top.u_env.expect_counter(C_UL_CPLANE_DROP, 0, "UL C-plane drop");
    end
  endtask

  task automatic dl_sect_reject();
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    sect_reject(M_DL);
  endtask

  task automatic ul_sect_reject();
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    sect_reject(M_UL);
  endtask

  // COMMIT RACE HELPERS
  // Returns in the cycle after the strobe of a symbol, with the strobe's cycle
  task automatic wait_strobe(int sym_idx, output longint strobe_cyc);
    longint limit;
    /*verilator no_inline_task*/
    tb_top.u_env.wait_now(tadd(air_of(sym_idx), P - 64));
    limit = cyc_now() + 256;
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.sym_strobe === 1'b1 &&
          int'(tb_top.sym_slot) * 14 + int'(tb_top.sym_num) == sym_idx) begin
        strobe_cyc = cyc_now() - 1;
        return;
      end
      if (cyc_now() > limit) tb_fail($sformatf("no strobe of symbol %0d", sym_idx));
    end
  endtask

  // Forward time step that puts now at a position
  task automatic step_to(longint pos);
    bit step;
    /*verilator no_inline_task*/
    tb_top.u_timing.pps_at(pos, 0, step);
    if (!step) tb_fail("testbench step not seen as a step");
  endtask

  // A weight row that differs from the active row in every antenna, into the shadow
  task automatic new_row(int dir, int beam);
    int unsigned row[NANT];
    int unsigned active;
    /*verilator no_inline_task*/
    if (gfh_dpi_commit_pending(dir) != 0) tb_fail("new weights while the model has a commit pending");
    for (int a = 0; a < NANT; a++) begin
      active = gfh_dpi_weight_read(dir, 0, beam, a);
      do row[a] = random_weight(); while (row[a] == active);
    end
    tb_top.u_env.weight_row(dir, 0, beam, row);
  endtask

  task automatic check_pending(int dir, string what);
    logic [31:0] value;
    bit pending;
    bit expected;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_read(A_STATUS, value);
    pending  = value[dir == M_DL ? 9 : 10];
    expected = gfh_dpi_commit_pending(dir) != 0;
    if (pending != expected)
      tb_fail($sformatf("%s: STATUS pending %0d, model %0d", what, pending, expected));
  endtask

  // Compares the late-commit flag and clears it
  task automatic check_late(int dir, bit expected, string what);
    logic [31:0] value;
    int flag;
    /*verilator no_inline_task*/
    flag = dir == M_DL ? IRQ_DL_LATE_COMMIT : IRQ_UL_LATE_COMMIT;
    tb_top.u_env.reg_read(A_IRQ_STATUS, value);
    if (value[flag] != expected)
      tb_fail($sformatf("%s: late-commit flag %0d, model %0d", what, value[flag], expected));
    if (value[flag]) tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << flag);
  endtask

  // Completes the commit write in cycle boundary_cyc + offset, where now is boundary_pos in
  // boundary_cyc. The model is told of the commit before the testbench applies the boundary when
  // its rule judges the write at this boundary, and only after it otherwise. in_time returns that
  // judgement.
  task automatic commit_race(int dir, int slot, longint boundary_cyc, longint boundary_pos,
                             int offset, output bit in_time);
    longint setup_cyc;
    longint done_cyc;
    logic [31:0] rdata;
    bit err;
    int refused;
    /*verilator no_inline_task*/
    done_cyc  = boundary_cyc + offset;
    setup_cyc = done_cyc - COMMIT_ACCESS;
    in_time   = gfh_dpi_commit_in_time(tadd(boundary_pos, offset), boundary_pos) != 0;
    refused   = 0;
    if (in_time) refused = gfh_dpi_weight_commit(dir, slot);
    if (setup_cyc - cyc_now() < 1) tb_fail("commit race set up too late");
    tb_top.u_env.wait_cycles(setup_cyc - cyc_now());
    if (cyc_now() != setup_cyc || tb_top.u_apb.busy)
      tb_fail($sformatf("commit write not started in cycle %0d", setup_cyc));
    tb_top.u_apb.access_here(1'b1, dir == M_DL ? A_BEAM_COMMIT : A_UL_BEAM_COMMIT, 32'(slot), 4'hF,
                             rdata, err);
    if (cyc_now() - 1 != done_cyc)
      tb_fail($sformatf(
              "commit write had PREADY in cycle %0d, %0d from the boundary, not %0d",
              cyc_now() - 1,
              cyc_now() - 1 - boundary_cyc,
              offset
              ));
    if (err) tb_fail($sformatf("commit write at offset %0d ended with PSLVERR", offset));

    // The testbench applies the DL boundary within a cycle of the block's
    if (!in_time) begin
      if (boundary_cyc + 2 > cyc_now()) tb_top.u_env.wait_cycles(boundary_cyc + 2 - cyc_now());
      refused = gfh_dpi_weight_commit(dir, slot);
    end
    if (refused != 0) tb_fail("the model refused the commit");
    tb_info($sformatf(
            "commit for slot %0d done %0d cycles from the boundary, judged at %s boundary",
            slot,
            offset,
            in_time ? "this" : "the next"
            ));
  endtask

  // Result of the model at the DL boundary into a slot, as applied by the timing model
  function automatic int model_dl_boundary(int slot);
    /*verilator no_inline_task*/
    for (int i = tb_top.u_timing.dl_boundary_slot.size() - 1; i >= 0; i--)
      if (tb_top.u_timing.dl_boundary_slot[i] == slot) return tb_top.u_timing.dl_boundary_result[i];
    return -1;
  endfunction

  // DL BEAM COMMIT AGAINST THE BOUNDARY
  // One sub-run per offset from 3 cycles before to 3 after the boundary of target slot t. Old and
  // new rows differ in every antenna, and symbol 0 of t and of t + 1 carry a section of that beam.
  // Forward time steps skip the idle part of each slot.
  task automatic dl_commit_race();
    int slot0;
    int slot;
    int beam;
    longint strobe_cyc;
    longint boundary_cyc;
    longint boundary_pos;
    bit in_time;
    bit late;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_600_000;
    slot0 = 3300;
    beam  = 17;
    tb_top.u_env.power_on();
    tb_top.u_env.bringup(0, 4, 1, 9);
    tb_top.u_env.weight_row_random(M_DL, 0, beam);
    tb_top.u_env.commit(M_DL, slot0);
    tb_top.u_env.lock_before(slot0 * 14, LOCK_LEAD);
    tb_top.u_env.wait_now(tadd(air_of(slot0 * 14), 200));
    check_pending(M_DL, "bring-up commit");

    for (int offset = -3; offset <= 3; offset++) begin
      string what;
      slot = slot0 + 1 + 2 * (offset + 3);
      what = $sformatf("offset %0d", offset);
      step_to(tadd(air_of(slot * 14), P - dl_open_cyc() - PRE_OPEN));
      new_row(M_DL, beam);
      tb_top.u_tests_dl.wait_open(slot * 14);
      tb_top.u_env.send_cplane(M_DL, 0, 0, slot, 0, 1, 2 * offset + 10, 0, 4, beam);
      tb_top.u_env.send_uplane(0, 0, slot * 14, 0, 4);

      // Boundary cycle from the strobe of the symbol before
      wait_strobe(slot * 14 - 1, strobe_cyc);
      boundary_pos = tadd(air_of(slot * 14), P - dl_playout_cyc());
      boundary_cyc = strobe_cyc + tdiff(boundary_pos, air_of(slot * 14 - 1));
      commit_race(M_DL, slot, boundary_cyc, boundary_pos, offset, in_time);

      tb_top.u_env.wait_played(slot * 14);
      if (model_dl_boundary(slot) != (in_time ? M_COMMIT_APPLIED : M_COMMIT_NONE))
        tb_fail({what, ": the model's boundary result does not follow its judgement"});
      late = gfh_dpi_commit_pending(M_DL) != 0;
      check_pending(M_DL, {what, ", after the target boundary"});
      check_late(M_DL, 0, {what, ", after the target boundary"});

      // Symbol 0 of the next slot
      step_to(tadd(air_of((slot + 1) * 14), P - dl_open_cyc() - PRE_OPEN));
      tb_top.u_tests_dl.wait_open((slot + 1) * 14);
      tb_top.u_env.send_cplane(M_DL, 0, 0, slot + 1, 0, 1, 2 * offset + 11, 0, 4, beam);
      tb_top.u_env.send_uplane(0, 0, (slot + 1) * 14, 0, 4);
      if (offset == 3) tb_top.u_tests_dl.finish((slot + 1) * 14);
      else tb_top.u_env.wait_played((slot + 1) * 14);
      if (late && model_dl_boundary(slot + 1) != M_COMMIT_LATE)
        tb_fail({what, ": the model did not apply the commit late at the next boundary"});
      check_pending(M_DL, {what, ", after the next boundary"});
      check_late(M_DL, late, {what, ", after the next boundary"});
    end
  endtask

  // UL BEAM COMMIT AGAINST THE BOUNDARY
  // The UL boundary is the first radio RX beat of symbol 0, which the PHY model sends a fixed
  // latency after the strobe of symbol 1. The first-beat monitor of the testbench checks its cycle.
  // The probe tests reach that monitor through the two names below.
  longint rrx_sym0_start;
  assign rrx_sym0_start = tb_top.u_rx_first.at[0][0];

  task automatic rrx_monitor();
    /*verilator no_inline_task*/
    tb_top.u_rx_first.run();
  endtask

  // Waits until capture of a symbol has started and its packets have left
  task automatic wait_ul_sent(int sym_idx);
    longint limit;
    /*verilator no_inline_task*/
    tb_top.u_env.wait_now(tadd(air_of(sym_idx + 1), tb_top.u_phy.ul_latency + 200));
    limit = cyc_now() + 20000;
    while (tb_top.u_mac.tx_next_index[0] < gfh_dpi_ul_packets(0)) begin
      if (cyc_now() > limit) tb_fail($sformatf("packets of symbol %0d did not leave", sym_idx));
      tb_top.u_env.wait_cycles(50);
    end
  endtask

  task automatic ul_commit_race();
    int slot0;
    int slot;
    int beam;
    longint strobe_cyc;
    longint boundary_cyc;
    longint boundary_pos;
    bit in_time;
    bit late;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_600_000;
    slot0 = 3400;
    beam  = 33;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 4, 1, 9);
    tb_top.u_env.cfg_win_ul(125000, 40000, 30000, 1000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    tb_top.u_env.weight_row_random(M_UL, 0, beam);
    tb_top.u_env.commit(M_UL, slot0);
    tb_top.u_phy.ul_active = 1;
    fork
      tb_top.u_rx_first.run();
    join_none
    tb_top.u_env.lock_before(slot0 * 14, LOCK_LEAD);
    tb_top.u_env.wait_now(tadd(air_of(slot0 * 14 + 1), tb_top.u_phy.ul_latency + 200));
    check_pending(M_UL, "bring-up commit");

    for (int offset = -3; offset <= 3; offset++) begin
      string what;
      slot = slot0 + 1 + 2 * (offset + 3);
      what = $sformatf("offset %0d", offset);
      step_to(tadd(air_of(slot * 14), P - int'(ns2cyc(ul_open_ns)) - PRE_OPEN));
      new_row(M_UL, beam);
      tb_top.u_tests_ul.wait_ul_open(slot * 14);
      tb_top.u_env.send_cplane(M_UL, 0, 0, slot, 0, 1, 2 * offset + 10, 0, 4, beam);

      // Boundary cycle from the strobe of symbol 1
      wait_strobe(slot * 14 + 1, strobe_cyc);
      boundary_cyc = strobe_cyc + tb_top.u_phy.ul_latency;
      boundary_pos = tadd(air_of(slot * 14 + 1), tb_top.u_phy.ul_latency);
      commit_race(M_UL, slot, boundary_cyc, boundary_pos, offset, in_time);

      wait_ul_sent(slot * 14);
      if (tb_top.u_rx_first.at[0][0] != boundary_cyc)
        tb_fail($sformatf(
                "%s: symbol 0 started on radio RX in cycle %0d, boundary taken as %0d",
                what,
                tb_top.u_rx_first.at[0][0],
                boundary_cyc
                ));
      late = gfh_dpi_commit_pending(M_UL) != 0;
      if (late == in_time) tb_fail({what, ": the model's pending commit does not follow its judgement"});
      check_pending(M_UL, {what, ", after the target boundary"});
      check_late(M_UL, 0, {what, ", after the target boundary"});

      // Symbol 0 of the next slot
      step_to(tadd(air_of((slot + 1) * 14), P - int'(ns2cyc(ul_open_ns)) - PRE_OPEN));
      tb_top.u_tests_ul.wait_ul_open((slot + 1) * 14);
      tb_top.u_env.send_cplane(M_UL, 0, 0, slot + 1, 0, 1, 2 * offset + 11, 0, 4, beam);
      if (offset == 3) tb_top.u_tests_ul.finish((slot + 1) * 14);
      else wait_ul_sent((slot + 1) * 14);
      if (gfh_dpi_commit_pending(M_UL) != 0)
        tb_fail({what, ": the model still has the commit pending after the next boundary"});
      check_pending(M_UL, {what, ", after the next boundary"});
      check_late(M_UL, late, {what, ", after the next boundary"});
    end
    if (tb_top.u_mac.tx_frames != 14)
      tb_fail($sformatf("%0d uplink frames, expected 14", tb_top.u_mac.tx_frames));
  endtask

endmodule
