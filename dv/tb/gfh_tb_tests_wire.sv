`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_wire;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  // FRAMES WITH NO LINE OVERHEAD
  // The MAC model normally spaces frames as a 25GbE line does. These tests turn that off, so
  // frames follow one another with no idle cycle, which the MAC ports allow and which loads
  // ingress and egress harder than a real line can.
  task automatic dl_cplane_burst_no_gap();
    /*verilator no_inline_task*/
    tb_top.u_mac.rx_wire_pacing = 0;
    tb_top.u_tests_dl.dl_cplane_burst();
  endtask

  task automatic dl_two_carriers_no_gap();
    /*verilator no_inline_task*/
    tb_top.u_mac.rx_wire_pacing = 0;
    tb_top.u_tests_dl.dl_two_carriers();
  endtask

  task automatic ul_small_frames_no_gap();
    /*verilator no_inline_task*/
    tb_top.u_mac.rx_wire_pacing = 0;
    tb_top.u_mac.tx_wire_pacing = 0;
    tb_top.u_tests_small.ul_small_frames();
  endtask

endmodule
