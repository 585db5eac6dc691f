`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_timing
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_pps,
    output logic [      95:0] o_tod,
    input  logic              i_sym_strobe,
    input  logic [SLOT_W-1:0] i_sym_slot,
    input  logic [ SYM_W-1:0] i_sym_num
);

  localparam int TOD_SETUP = 64;  // cycles, over 100 ns
  localparam int TOD_HOLD = 1300;  // cycles, over 2 us
  localparam int PPS_HIGH = 100;

  initial begin
    o_pps = 1'b0;
    o_tod = '0;
  end

  // PPS AND TOD
  longint last_pps_cyc = -1;
  int pps_count;
  int strobes;
  int last_play_sym = -1;
  int dl_boundary_slot[$];
  int dl_boundary_result[$];
  bit play_off;  // the test follows play-out from radio TX itself

  // Drives a PPS edge whose ToD is (sec, ns); returns after the ToD hold time
  // With edge_at >= 0 the edge falls in that cycle, which must be far enough ahead.
  task automatic pps(input longint sec, input int unsigned ns, output bit step,
                     input longint edge_at = -1);
    longint edge_cyc;
    longint pos;
    /*verilator no_inline_task*/
    @(posedge i_clk);
    if (edge_at >= 0) begin
      if (edge_at < cyc_now() + TOD_SETUP) tb_fail("PPS edge asked for too soon");
      wait_cycles(edge_at - TOD_SETUP - cyc_now());
    end
    o_tod <= {48'(sec), 32'(ns), 16'h0};
    repeat (TOD_SETUP) @(posedge i_clk);
    o_pps <= 1'b1;
    edge_cyc = cyc_now();
    if (edge_at >= 0 && edge_cyc != edge_at) tb_fail("PPS edge missed its cycle");
    pos  = tod_pos(sec, ns);
    step = 0;
    pps_count++;
    last_pps_cyc = edge_cyc;
    if (!tb_locked) begin
      ref_cyc = edge_cyc;
      ref_pos = pos;
      tb_locked = 1;
      steps_seen = {};
      gfh_dpi_set_locked(1);
      tb_note($sformatf("lock at position %0d", pos));
      fork
        play_loop(play_epoch);
      join_none
    end else if (tdiff(pos, now_at(edge_cyc)) > 4 || tdiff(pos, now_at(edge_cyc)) < -4) begin
      longint old_now;
      old_now = now_at(edge_cyc);
      step_seen(edge_cyc, ref_cyc, ref_pos);
      ref_cyc = edge_cyc;
      ref_pos = pos;
      step = 1;
      expected_steps++;
      play_epoch++;
      tb_note($sformatf("time step by %0d cycles", tdiff(pos, old_now)));
      gfh_dpi_ul_flush();
      fork
        play_loop(play_epoch);
      join_none
    end
    strobe_replan = 1;
    repeat (PPS_HIGH) @(posedge i_clk);
    o_pps <= 1'b0;
    repeat (TOD_HOLD - PPS_HIGH) @(posedge i_clk);
  endtask

  // PPS that puts now at a position at its edge
  task automatic pps_at(input longint pos, input longint base_sec, output bit step);
    longint sec;
    int unsigned ns;
    /*verilator no_inline_task*/
    pos_tod(pos, base_sec, sec, ns);
    pps(sec, ns, step);
  endtask

  // PPS that agrees with the running time; the ToD edge falls TOD_SETUP + 1 cycles later
  task automatic pps_consistent(input longint base_sec);
    bit step;
    longint pos;
    /*verilator no_inline_task*/
    pos = now_tb() + TOD_SETUP + 1;
    pps_at(pmod(pos), base_sec, step);
    if (step) tb_fail("testbench produced an unintended time step");
  endtask

  // Forgets lock and play-out on a core reset
  function automatic void core_reset_seen();
    /*verilator no_inline_task*/
    tb_locked = 0;
    play_epoch++;
    play_list = {};
    play_owed.delete();
    last_play_sym = -1;
    strobe_expect_cyc = -1;
    expected_steps = 0;
    steps_seen = {};
  endfunction

  // WAITING
  task automatic wait_cycles(longint cycles);
    longint target;
    /*verilator no_inline_task*/
    target = cyc_now() + cycles;
    if (cycles > 4) #((cycles - 2) * CORE_PERIOD_PS);
    while (cyc_now() < target) @(posedge i_clk);
  endtask

  // Returns in the first cycle in which now equals pos, at most a half period ahead
  task automatic wait_now(longint pos);
    longint target;
    /*verilator no_inline_task*/
    target = cyc_of(pmod(pos), cyc_now());
    if (target - cyc_now() > P / 2) tb_fail("wait for a time that has passed");
    wait_cycles(target - cyc_now());
  endtask

  // STROBE CHECK
  longint strobe_expect_cyc = -1;
  int strobe_last_sym = -1;
  bit strobe_replan;

  function automatic longint next_air_cyc(longint from);
    int sym;
    /*verilator no_inline_task*/
    sym = sym_wrap(sym_at(now_at(from)) + 1);
    return cyc_of(air_of(sym), from);
  endfunction

  initial begin
    forever begin
      @(posedge i_clk);
      if (i_rst_n !== 1'b1) continue;
      if (strobe_replan && tb_locked) begin
        strobe_replan = 0;
        strobe_expect_cyc = next_air_cyc(cyc_now() + 8);
        strobe_last_sym = -1;
      end
      if (i_sym_strobe === 1'b1) begin
        longint strobe_cyc;
        int sym;
        longint offset;
        strobe_cyc = cyc_now() - 1;
        strobes++;
        if (!tb_locked) tb_fail("symbol strobe while unlocked");
        sym = int'(i_sym_slot) * 14 + int'(i_sym_num);
        if (i_sym_num > 13 || i_sym_slot >= SLOT_W'(SLOT_PER_PERIOD))
          tb_fail($sformatf("symbol strobe with slot %0d symbol %0d", i_sym_slot, i_sym_num));
        offset = tdiff(now_at(strobe_cyc), air_of(sym));
        if (offset > TIME_TOL || offset < -TIME_TOL)
          tb_fail($sformatf("strobe of symbol %0d at %0d cycles from its air time", sym, offset));
        if (strobe_last_sym >= 0 && sym != sym_wrap(strobe_last_sym + 1))
          tb_fail($sformatf("strobe of symbol %0d after symbol %0d", sym, strobe_last_sym));
        strobe_last_sym   = sym;
        strobe_expect_cyc = cyc_of(air_of(sym_wrap(sym + 1)), strobe_cyc);
      end else if (tb_locked && strobe_expect_cyc >= 0 &&
                   cyc_now() - 1 > strobe_expect_cyc + TIME_TOL + 8) begin
        tb_fail($sformatf("no symbol strobe near cycle %0d", strobe_expect_cyc));
      end
    end
  end

  // PLAY-OUT TRACKER
  // Starts each symbol in the model when the block should start it, and applies the DL boundary.
  task automatic play_loop(int epoch);
    int head;
    longint start_pos;
    longint start_cyc;
    /*verilator no_inline_task*/
    if (play_off) return;

    // Head: first symbol whose play-out start is still ahead, never one of the last 6 played
    head = sym_at(now_tb());
    for (int i = 0; i < 16; i++) begin
      start_pos = tadd(air_of(head), P - dl_playout_cyc());
      if (tdiff(start_pos, now_tb()) > 0) break;
      head = sym_wrap(head + 1);
    end
    if (last_play_sym >= 0 && sym_wrap(last_play_sym - head) < 6)
      head = sym_wrap(last_play_sym + 1);
    gfh_dpi_dl_rebase(head);
    tb_note($sformatf("play-out head %0d", head));

    forever begin
      int beats;
      int owed;
      start_pos = tadd(air_of(head), P - dl_playout_cyc());
      start_cyc = cyc_of(start_pos, cyc_now());
      while (cyc_now() < start_cyc) begin
        longint left;
        if (play_epoch != epoch) return;
        left = start_cyc - cyc_now();
        if (left > 2000) left = 2000;
        wait_cycles(left);
      end
      if (play_epoch != epoch) return;

      // Symbols still owed from before must have been played by now
      foreach (play_list[i]) begin
        if (tdiff(now_tb(), air_of(play_list[i])) > 0)
          tb_fail($sformatf(
                  "carrier mask %0b of symbol %0d never reached radio TX",
                  play_owed[play_list[i]],
                  play_list[i]
                  ));
      end

      if (head % 14 == 0) begin
        dl_boundary_slot.push_back(slot_of_sym(head));
        dl_boundary_result.push_back(gfh_dpi_boundary(M_DL, slot_of_sym(head)));
      end
      beats = gfh_dpi_dl_play(head);
      owed  = 0;
      for (int c = 0; c < NCARRIER; c++) if (gfh_dpi_dl_beats(c, head) > 0) owed |= 1 << c;
      last_play_sym = head;
      if (owed == 0) begin
        gfh_dpi_dl_done(head);
      end else begin
        play_list.push_back(head);
        play_owed[head] = owed;
      end
      if (verbose > 1) tb_note($sformatf("play symbol %0d, %0d beats", head, beats));
      head = sym_wrap(head + 1);
      wait_cycles(1);
    end
  endtask

endmodule
