`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_small;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  task automatic dl_small_frames();
    /*verilator no_inline_task*/
    tb_fail("dl_small_frames is not written");
  endtask

  task automatic ul_small_frames();
    /*verilator no_inline_task*/
    tb_fail("ul_small_frames is not written");
  endtask

endmodule
