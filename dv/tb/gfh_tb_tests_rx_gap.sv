`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_rx_gap;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  longint last_tlast_cyc[NCARRIER];
  longint last_any_tlast_cyc;
  longint gap_same[int];  // per carrier * 14 + symbol number, cycles after the carrier's last tlast
  longint gap_any[int];  // the same, after the last tlast of either carrier

  task automatic rx_watch();
    bit in_packet;
    int key;
    /*verilator no_inline_task*/
    in_packet = 0;
    foreach (last_tlast_cyc[c]) last_tlast_cyc[c] = -1;
    last_any_tlast_cyc = -1;
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.rrx_tvalid === 1'b1 && tb_top.rrx_tready === 1'b1) begin
        int c;
        c = int'(tb_top.rrx_tuser[0]);
        if (!in_packet) begin
          key = c * 14 + int'(tb_top.rrx_tuser[7:4]);
          gap_same[key] = last_tlast_cyc[c] < 0 ? -1 : cyc_now() - last_tlast_cyc[c];
          gap_any[key] = last_any_tlast_cyc < 0 ? -1 : cyc_now() - last_any_tlast_cyc;
          tb_info($sformatf(
                  "RX first beat carrier %0d sym %0d, %0d cycles after its last tlast, %0d after any",
                  c,
                  int'(tb_top.rrx_tuser[7:4]),
                  gap_same[key],
                  gap_any[key]
                  ));
        end
        if (tb_top.rrx_tlast === 1'b1) begin
          last_tlast_cyc[c]  = cyc_now();
          last_any_tlast_cyc = cyc_now();
        end
        in_packet = tb_top.rrx_tlast !== 1'b1;
      end
    end
  endtask

  // The stimulus itself is checked, so that a PHY change cannot quietly widen the gaps
  function automatic void check_gap(int c, int sym_idx, longint expected, bit same);
    int key;
    longint seen;
    /*verilator no_inline_task*/
    key = c * 14 + sym_idx % 14;
    if (same ? !gap_same.exists(key) : !gap_any.exists(key))
      tb_fail($sformatf("no radio RX packet of carrier %0d symbol %0d", c, sym_idx));
    seen = same ? gap_same[key] : gap_any[key];
    if (seen != expected)
      tb_fail($sformatf(
              "carrier %0d symbol %0d started %0d cycles after the %s tlast, stimulus meant %0d",
              c,
              sym_idx,
              seen,
              same ? "carrier's" : "last",
              expected
              ));
  endfunction

  // Carrier 0 alone. The last PRB of each of the first five symbols is held back until it ends
  // 0, 10, 20, 30 and 45 idle cycles before the next symbol's first beat. +stretch_trim=N holds
  // back only the first symbol, by N.
  task automatic ul_rx_back_to_back();
    localparam int NUM_SYM = 6;
    int first;
    int idle[$];
    int trim;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    first = 1800 * 14 + 3;
    idle = '{0, 10, 20, 30, 45};
    if ($value$plusargs("stretch_trim=%d", trim)) idle = '{trim};
    foreach (idle[i]) begin
      tb_top.u_phy.ul_stretch_car[first+i]  = 0;
      tb_top.u_phy.ul_stretch_trim[first+i] = idle[i];
    end
    tb_top.u_tests_ul.setup(8, 2, 9, 0, first, '{17, 100, 101}, 60000);
    fork
      rx_watch();
    join_none
    tb_top.u_tests_ul.wait_ul_open(first);
    tb_top.u_tests_ul.send_sections(0, first, NUM_SYM, '{0, 8, 17});
    tb_top.u_tests_ul.send_sections(1, first, NUM_SYM, '{0, 4, 100, 4, 4, 101});
    tb_top.u_tests_ul.finish(first + NUM_SYM - 1);
    foreach (idle[i]) check_gap(0, first + i + 1, idle[i] + 1, 1);
    if (tb_top.u_mac.tx_frames != 3 * NUM_SYM)
      tb_fail($sformatf("%0d uplink frames, expected %0d", tb_top.u_mac.tx_frames, 3 * NUM_SYM));
  endtask

  // Both carriers, carrier 1 with one PRB. Carrier 0's last PRB is held back so that carrier 1's
  // packet ends 0, 5 and 20 idle cycles before carrier 0's next one, which then starts 25, 30 and
  // 45 cycles after carrier 0's own tlast. In the fourth symbol carrier 1's packet is held back
  // instead and ends right before carrier 0's next one. The next packet comes 20 cycles after its
  // strobe, so that every held packet still starts in its own symbol period. +stretch_trim=N
  // holds back only carrier 0 of the first symbol, by N.
  task automatic ul_rx_back_to_back_two_carriers();
    localparam int NUM_SYM = 5;
    localparam int CAR1_BEATS = BEATS_PER_PRB;
    int first;
    int slot;
    int held[$];
    int idle[$];
    int trim;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    first = 1800 * 14 + 3;
    slot = slot_of_sym(first);
    held = '{0, 0, 0, 1};
    idle = '{0, 5, 20, 0};
    if ($value$plusargs("stretch_trim=%d", trim)) begin
      held = '{0};
      idle = '{trim};
    end
    foreach (idle[i]) begin
      tb_top.u_phy.ul_stretch_car[first+i]  = held[i];
      tb_top.u_phy.ul_stretch_trim[first+i] = idle[i];
    end
    tb_top.u_phy.ul_latency = 20;

    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 8, 2, 9);
    tb_top.u_env.cfg_carrier(1, 1, 1, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 40000, 60000, 1000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    tb_top.u_env.weight_row_random(M_UL, 0, 17);
    tb_top.u_env.weight_row_random(M_UL, 0, 100);
    tb_top.u_env.weight_row_random(M_UL, 0, 101);
    tb_top.u_env.weight_row_random(M_UL, 1, 200);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, 92160);
    fork
      rx_watch();
    join_none

    tb_top.u_tests_ul.wait_ul_open(first);
    tb_top.u_tests_ul.send_sections(0, first, NUM_SYM, '{0, 8, 17});
    tb_top.u_tests_ul.send_sections(1, first, NUM_SYM, '{0, 4, 100, 4, 4, 101});
    tb_top.u_env.send_cplane(M_UL, 1, 0, slot, first % 14, NUM_SYM, 5, 0, 1, 200);
    tb_top.u_tests_ul.finish(first + NUM_SYM - 1);

    foreach (idle[i]) begin
      if (held[i] == 0) begin
        check_gap(0, first + i + 1, CAR1_BEATS + idle[i] + 1, 1);
        check_gap(0, first + i + 1, idle[i] + 1, 0);
      end else begin
        check_gap(0, first + i + 1, idle[i] + 1, 0);
      end
    end
    if (tb_top.u_mac.tx_frames != 4 * NUM_SYM)
      tb_fail($sformatf("%0d uplink frames, expected %0d", tb_top.u_mac.tx_frames, 4 * NUM_SYM));
  endtask

  // CAR_CFG0 goes from 9 to 16 bits (frame_max 1,514 to 1,470 bytes) in slot s_w, then
  // SHAPER_BUCKET is written with 1,472, which the check accepts against the new width. A 60-PRB
  // section of slot s_w + 1, still captured at 9 bits after both writes, makes a 53-PRB packet of
  // 1,514 bytes (1,520 in whole beats).
  task automatic ul_bucket_pending_car();
    int slot_w;
    int old_sym;
    longint drops;
    longint frames;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    slot_w = 2250;
    old_sym = (slot_w + 1) * 14 + 13;
    tb_top.u_tests_ul.setup(60, 1, 9, 0, slot_w * 14 + 5, '{60}, 55000, 20000);
    tb_top.u_env.wait_now(tadd(air_of(slot_w * 14 + 5), 2000));
    tb_top.u_env.cfg_carrier(0, 60, 1, 16);
    tb_top.u_env.cfg_shaper(20000, 1472);
    tb_info($sformatf("CAR_CFG0 16 bits and bucket 1,472 accepted in slot %0d",
                      slot_of_sym(sym_at(now_tb()))));
    tb_top.u_tests_ul.wait_ul_open(old_sym);
    tb_top.u_tests_ul.send_sections(0, old_sym, 1, '{0, 60, 60});
    tb_top.u_env.wait_now(tadd(air_of(sym_wrap(old_sym + 1)), 20000));
    tb_top.u_env.counter(C_UL_STREAM + CU_TX_DROP_GRANT, drops);
    tb_info($sformatf("symbol %0d (slot %0d): %0d frames at the MAC, TX_DROP_GRANT %0d",
                      old_sym, slot_of_sym(old_sym), tb_top.u_mac.tx_frames, drops));
    tb_top.u_tests_ul.finish(old_sym, 1);
    tb_top.u_env.counter(C_UL_STREAM + CU_TX_DROP_GRANT, drops);
    frames = tb_top.u_mac.tx_frames;
    if (drops != 1 || frames != 1)
      tb_fail($sformatf("%0d frames and %0d grant drops, expected the 7-PRB frame and one drop",
                        frames, drops));
  endtask

endmodule
