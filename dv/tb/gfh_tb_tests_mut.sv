`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_mut;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  // SECTIONS OVERLAPPING ONLY IN A LATER SYMBOL
  // Layer 0 holds A over symbols 2 and 3, PRBs 20 to 29. A section is rejected when any of its
  // symbols overlaps, so those meeting A only in their second or third symbol are rejected, while
  // A's PRBs in the symbol before A and a three-symbol section beside A are taken.
  task automatic dl_sect_overlap_later();
    int slot;
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    slot  = 3300;
    first = slot * 14 + 1;
    tb_top.u_tests_dl.setup(273, 1, 9, first);
    tb_top.u_tests_sect.watch_init();
    tb_top.u_tests_dl.wait_open(first + 1);
    tb_top.u_tests_sect.take_snapshot();

    tb_top.u_env.send_cplane(M_DL, 0, 0, slot, 2, 2, 1, 20, 10, 17);
    tb_top.u_tests_sect.section_step("A, symbols 2 and 3", -1);
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot, 1, 2, 2, 25, 10, 17);
    tb_top.u_tests_sect.section_step("symbols 1 and 2, overlapping A in symbol 2 only",
                                     C_DL_REJ_OVERLAP);
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot, 1, 3, 3, 29, 1, 17);
    tb_top.u_tests_sect.section_step("symbols 1 to 3, A's last PRB in symbols 2 and 3",
                                     C_DL_REJ_OVERLAP);
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot, 1, 1, 4, 20, 10, 17);
    tb_top.u_tests_sect.section_step("symbol 1, A's PRBs before A", -1);
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot, 1, 3, 5, 30, 10, 17);
    tb_top.u_tests_sect.section_step("symbols 1 to 3, PRBs 30 to 39 beside A", -1);
    if (gfh_dpi_counter(C_DL_REJ_OVERLAP) != 2)
      tb_fail("the model did not see the planned rejections");

    // U-plane of PRBs 20 to 39 in every symbol, all allocated
    for (int k = 0; k < 3; k++) begin
      tb_top.u_tests_dl.wait_open(first + k);
      tb_top.u_env.send_uplane(0, 0, first + k, 20, 20);
    end
    tb_top.u_tests_dl.finish(first + 2);
  endtask

  // SMALL UPLINK FRAMES BEHIND A HELD FIRST BEAT
  // Sections of 1 and 2 PRBs give frames of 8 to 11 beats, which fit the crossing FIFO beside the
  // frame in front. With 50 us MAC stalls between frames, a frame may be released only once the
  // frame in front has left its first beat, so none leaves after its window and every frame that
  // would is counted as a drop.
  task automatic ul_small_stall();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 900_000;
    first = 3310 * 14 + 2;
    tb_top.u_tests_ul.setup(273, 4, 9, 0, first, '{1, 2, 3, 4});
    tb_top.u_mac.tx_mode = 2;
    tb_top.u_mac.tx_between_stall_pct = 25;
    tb_top.u_tests_ul.wait_ul_open(first);
    for (int l = 0; l < 4; l++) begin
      for (int i = 0; i < 24; i++)
        tb_top.u_env.send_cplane(M_UL, 0, l, slot_of_sym(first), first % 14, 2, 16 * l + i,
                                 11 * i, 1 + i % 2, l + 1);
    end
    tb_top.u_tests_ul.finish(first + 1, 1);
    tb_info($sformatf(
            "%0d long stalls, %0d frames", tb_top.u_mac.tx_long_stalls, tb_top.u_mac.tx_frames));
    if (tb_top.u_mac.tx_long_stalls == 0) tb_fail("no long stall happened");
  endtask

  // PACKETS DROPPED BY A TIME STEP
  // A backward step drops every queued uplink packet and counts each once in STEP_DISCARD. A slow
  // shaper keeps two of the three packets of a 120-PRB section waiting for tokens when the step
  // comes, so the count must follow packets and not sections.
  task automatic ul_step_discard();
    int first;
    bit step;
    longint discards;
    int unsent;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    first = 3320 * 14 + 2;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 120, 1, 9);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 1000);
    tb_top.u_env.cfg_shaper(1000, 1600);
    tb_top.u_env.cfg_mtu(0);
    tb_top.u_env.weight_row_random(M_UL, 0, 9);
    tb_top.u_env.commit(M_UL, slot_of_sym(first));
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, 92160);
    tb_top.u_tests_ul.wait_ul_open(first);
    tb_top.u_tests_ul.send_sections(0, first, 1, '{0, 120, 9});

    // Step back 20 us after the first packet has left and while the others wait for tokens
    tb_top.u_env.wait_now(tadd(air_of(first + 1), 6000));
    tb_top.u_timing.pps_at(tadd(now_tb(), P - 12288 + 65), 0, step);
    if (!step) tb_fail("backward step not seen by the testbench");
    tb_top.u_env.wait_cycles(3 * SYM_CYC);
    tb_top.u_env.counter(C_STEP_DISCARD, discards);
    unsent = tb_top.u_tests_ul.flushed_unsent();
    tb_info($sformatf("step discards %0d, queued packets that never left %0d, sent after the step %0d",
                      discards, unsent, tb_top.u_mac.tx_sent_flushed));
    if (unsent == 0) tb_fail("no packet was queued at the step, so the test saw nothing");
    if (discards != longint'(unsent))
      tb_fail($sformatf("STEP_DISCARD is %0d, but %0d queued packets never left", discards, unsent));
    tb_top.u_env.check_model_counters("after the step");
    tb_top.u_env.check_time_steps();
  endtask

  // UPLINK HEADER FIELDS ACROSS A SLOT BOUNDARY
  // Symbol 13 of slot 7 of a frame (subframe 3, slot 1) and symbol 0 of slot 8 (subframe 4, slot
  // 0), so every bit of the subframe and slot fields of the packet header changes.
  task automatic ul_slot_fields();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 1807 * 14 + 13;
    tb_top.u_tests_ul.setup(24, 2, 9, 0, first, '{40, 41});
    tb_top.u_tests_ul.wait_ul_open(first + 1);
    for (int l = 0; l < 2; l++) begin
      tb_top.u_env.send_cplane(M_UL, 0, l, slot_of_sym(first), 13, 1, l, 0, 24, 40 + l);
      tb_top.u_env.send_cplane(M_UL, 0, l, slot_of_sym(first + 1), 0, 1, 8 + l, 0, 24, 40 + l);
    end
    tb_top.u_tests_ul.finish(first + 1);
    if (tb_top.u_mac.tx_frames != 4)
      tb_fail($sformatf("%0d uplink frames, expected 4", tb_top.u_mac.tx_frames));
  endtask

endmodule
