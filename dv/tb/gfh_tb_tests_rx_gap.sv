`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_rx_gap;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  longint last_tlast_cyc;
  longint gap_seen[$];

  task automatic rx_watch();
    bit in_packet;
    /*verilator no_inline_task*/
    in_packet = 0;
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.rrx_tvalid === 1'b1 && tb_top.rrx_tready === 1'b1) begin
        if (!in_packet) begin
          tb_info($sformatf("RX first beat carrier %0d sym %0d, %0d cycles after the last tlast",
                            int'(tb_top.rrx_tuser[0]), int'(tb_top.rrx_tuser[7:4]),
                            cyc_now() - last_tlast_cyc));
          gap_seen.push_back(cyc_now() - last_tlast_cyc);
        end
        if (tb_top.rrx_tlast === 1'b1) last_tlast_cyc = cyc_now();
        in_packet = tb_top.rrx_tlast !== 1'b1;
      end
    end
  endtask

  // Carrier 0 alone. The last PRB of symbol `first` is held back until just before the packet of
  // symbol first + 1, which then follows its tlast with no idle cycle.
  task automatic ul_rx_back_to_back();
    int first;
    int trim;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    first = 1800 * 14 + 3;
    trim = 0;
    void'($value$plusargs("stretch_trim=%d", trim));
    tb_top.u_phy.ul_stretch_sym = first;
    tb_top.u_phy.ul_stretch_trim = trim;
    tb_top.u_tests_ul.setup(8, 2, 9, 0, first, '{17, 100, 101}, 60000);
    fork
      rx_watch();
    join_none
    tb_top.u_tests_ul.wait_ul_open(first + 2);
    tb_top.u_tests_ul.send_sections(0, first, 3, '{0, 8, 17});
    tb_top.u_tests_ul.send_sections(1, first, 3, '{0, 4, 100, 4, 4, 101});
    tb_top.u_tests_ul.finish(first + 2);
    if (tb_top.u_mac.tx_frames != 9)
      tb_fail($sformatf("%0d uplink frames, expected 9", tb_top.u_mac.tx_frames));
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
  endtask

endmodule
