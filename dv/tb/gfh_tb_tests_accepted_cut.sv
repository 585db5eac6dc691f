`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_accepted_cut;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int WIDTH = 9;
  localparam int MARGIN = 1229;  // 2 us
  localparam int SLOT_GAP = 4;  // slots between the target slots of two rounds
  localparam int SETTLE = 4000;  // a section is in the table this long after its arrival
  localparam int ROUND_LEAD = 68000;  // forward step of a round, before air(x)
  localparam int SEND_LEAD = 60000;  // sections sent, before air(x)
  localparam int STEP_LEAD = 9000;  // the backward step lands this long before air(x - 1)
  // Sections cover symbols 0 to 5 of slot x, because a section is taken only once the window of
  // its first symbol is open. Symbols 0 to 3 play and a forward step passes over 4 and 5.
  localparam int SYMBOLS = 6;
  localparam int PLAYED = 4;
  localparam int EARLY_CHECK = 2;  // MISSING is read once symbols 0 and 1 have played
  localparam int STEP_ROOM = 2000;  // the pass-over step lands this long before symbol 4 starts
  localparam int FIRST_SECT_ID = 70;

  int beams[NLAYER] = first_layers('{17, 100, 511, 1023});
  int missing_plan[NSTREAM];
  bit pps_step;

  task automatic wait_after(longint pos);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), pos) < 0) tb_top.u_env.wait_now(pos);
  endtask

  task automatic check_model_missing(string what);
    /*verilator no_inline_task*/
    for (int s = 0; s < NSTREAM; s++)
      if (longint'(gfh_dpi_counter(C_DL_STREAM + 8 * s + CD_MISSING)) != longint'(missing_plan[s]))
        tb_fail($sformatf(
                "%s: the model counts %0d MISSING on stream %0d, the test plans %0d",
                what,
                gfh_dpi_counter(
                    C_DL_STREAM + 8 * s + CD_MISSING
                ),
                s,
                missing_plan[s]
                ));
    tb_top.u_env.check_model_counters(what);
  endtask

  // MISSING of every stream through APB, against the test's count
  task automatic read_missing(string what);
    longint value;
    /*verilator no_inline_task*/
    for (int s = 0; s < NSTREAM; s++) begin
      tb_top.u_env.counter(C_DL_STREAM + 8 * s + CD_MISSING, value);
      if (value != longint'(missing_plan[s]))
        tb_fail($sformatf(
                "%s: MISSING of stream %0d is %0d, the test plans %0d", what, s, value,
                missing_plan[s]));
    end
  endtask

  // Adds the PRBs of played symbols that count missing, with U-plane on every kept PRB
  function automatic void plan_played(car_t old_cfg, int new_prb, int new_layers, int symbols);
    int kept;
    /*verilator no_inline_task*/
    for (int l = 0; l < old_cfg.layers; l++) begin
      kept = l < new_layers ? (new_prb < old_cfg.prb ? new_prb : old_cfg.prb) : 0;
      missing_plan[l] += symbols * (old_cfg.prb - kept);
    end
  endfunction

  // ONE ROUND
  // With slot x open, every layer of carrier 0 gets a section over its whole band for symbols 0 to
  // 5 of x, and the sections are accepted. A PPS steps time back to 9,000 cycles before
  // air(x - 1), so play-out waits and the DL table keeps x, and a CAR_CFG0 write there sets new_prb
  // and new_layers from slot x on. Symbols 0 to 3 of x play with U-plane on the PRBs and layers
  // that the new configuration keeps, and a forward step then passes over symbols 4 and 5.
  // Play-out counts every allocated PRB outside the new configuration as MISSING once the symbol
  // has been read, and a symbol passed over counts every allocated PRB.
  task automatic round(int x, int new_prb, int new_layers, string what);
    car_t old_cfg;
    int sym;
    /*verilator no_inline_task*/
    old_cfg = car_at(0, x);
    tb_top.u_tests_pop_race.wait_quiet();
    tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - ROUND_LEAD), 0, pps_step);
    if (!pps_step) tb_fail({what, ": forward step not seen by the testbench"});
    wait_after(tadd(air_of(x * 14), P - SEND_LEAD));

    // Sections of slot x, accepted before the change
    for (int l = 0; l < old_cfg.layers; l++)
      tb_top.u_env.send_cplane(M_DL, 0, l, x, 0, SYMBOLS, FIRST_SECT_ID + l, 0, old_cfg.prb,
                               beams[l]);
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.wait_cycles(SETTLE);
    tb_top.u_env.check_model_counters({what, ": sections"});
    for (int c = C_DL_REJ_SLOT; c <= C_DL_REJ_FULL; c++)
      tb_top.u_env.expect_counter(c, 0, {what, ": section rejects"});

    // Back into slot x - 2, and the change of slot x
    tb_top.u_tests_pop_race.wait_quiet();
    tb_top.u_timing.pps_at(tadd(air_of((x - 1) * 14), P - STEP_LEAD), 0, pps_step);
    if (!pps_step) tb_fail({what, ": backward step not seen by the testbench"});
    tb_top.u_env.cfg_carrier(0, new_prb, new_layers, WIDTH);
    if (car_eff[0] != x % SLOT_PER_PERIOD)
      tb_fail($sformatf("%s: CAR_CFG0 applies from slot %0d, not %0d", what, car_eff[0], x));

    // Symbols 0 to 3 play, each with the PRBs the new configuration keeps
    tb_top.u_tests_pop_race.wait_quiet();
    tb_top.u_timing.pps_at(tadd(air_of(x * 14), P - dl_open_cyc() + MARGIN), 0, pps_step);
    if (!pps_step) tb_fail({what, ": play-out step not seen by the testbench"});
    for (int k = 0; k < PLAYED; k++) begin
      tb_top.u_tests_dl.wait_open(x * 14 + k);
      if (new_prb > 0)
        for (int l = 0; l < new_layers; l++)
          tb_top.u_env.send_uplane(0, l, x * 14 + k, 0, new_prb);
      else tb_top.u_env.send_uplane(0, 0, x * 14 + k, 0, old_cfg.prb);
    end
    if (new_prb > 0 && new_prb < old_cfg.prb)
      tb_top.u_env.send_uplane(0, 0, x * 14 + PLAYED - 1, new_prb, old_cfg.prb - new_prb);
    if (new_prb > 0 && new_layers < old_cfg.layers)
      tb_top.u_env.send_uplane(0, new_layers, x * 14 + PLAYED - 1, 0, new_prb);
    tb_top.u_env.wait_played(x * 14 + EARLY_CHECK - 1);
    plan_played(old_cfg, new_prb, new_layers, EARLY_CHECK);
    read_missing({what, ": symbols 0 and 1 played"});
    tb_top.u_env.wait_played(x * 14 + PLAYED - 1);

    // A step passes over symbols 4 and 5, whose allocations count whole
    sym = x * 14 + PLAYED;
    if (play_list.size() != 0 ||
        tdiff(tadd(air_of(sym), P - dl_playout_cyc()), now_tb()) < STEP_ROOM)
      tb_fail({what, ": no room for the step before symbol 4 starts"});
    tb_top.u_timing.pps_at(tadd(air_of(x * 14 + SYMBOLS - 1), P - dl_playout_cyc() + MARGIN), 0,
                           pps_step);
    if (!pps_step) tb_fail({what, ": step over symbols 4 and 5 not seen by the testbench"});
    tb_top.u_env.wait_cycles(SETTLE);
    plan_played(old_cfg, new_prb, new_layers, PLAYED - EARLY_CHECK);
    for (int l = 0; l < old_cfg.layers; l++) missing_plan[l] += (SYMBOLS - PLAYED) * old_cfg.prb;
    read_missing({what, ": symbols 4 and 5 passed over"});
    check_model_missing(what);
    tb_info($sformatf(
            "%s: %0d PRBs and %0d layers cut to %0d and %0d, MISSING %0d %0d %0d %0d",
            what,
            old_cfg.prb,
            old_cfg.layers,
            new_prb,
            new_layers,
            missing_plan[0],
            missing_plan[1],
            missing_plan[2],
            missing_plan[3]
            ));
  endtask

  // DOWNLINK SECTIONS CUT AFTER ACCEPTANCE
  // A PRB cut from 273 to 200, a layer cut from 4 to 2, and the carrier disabled, each against
  // sections already in the table
  task automatic dl_accepted_cut();
    int x;
    /*verilator no_inline_task*/
    watchdog_cycles = 2_000_000;
    x = 4300;
    tb_top.u_tests_dl.setup(273, NLAYER, WIDTH, x * 14, 0, ROUND_LEAD);
    x += SLOT_GAP;
    round(x, 200, NLAYER, "PRB cut");
    x += SLOT_GAP;
    round(x, 200, 2, "layer cut");
    x += SLOT_GAP;
    round(x, 0, 2, "carrier disabled");
    tb_top.u_env.wait_rx_idle();
    if (tb_top.u_phy.dl_nonzero_packets == 0)
      tb_fail("every radio TX packet was zero, so the check saw no signal");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
    tb_top.u_env.expect_counter(C_CPLANE_DROP, 0, "C-plane drop");
  endtask

endmodule
