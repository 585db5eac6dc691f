`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_sect;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  task automatic dl_sect_reject();
    /*verilator no_inline_task*/
    tb_fail("dl_sect_reject is not written");
  endtask

  task automatic ul_sect_reject();
    /*verilator no_inline_task*/
    tb_fail("ul_sect_reject is not written");
  endtask

  task automatic dl_commit_race();
    /*verilator no_inline_task*/
    tb_fail("dl_commit_race is not written");
  endtask

  task automatic ul_commit_race();
    /*verilator no_inline_task*/
    tb_fail("ul_commit_race is not written");
  endtask

endmodule
