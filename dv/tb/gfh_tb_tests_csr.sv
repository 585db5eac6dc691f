`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_csr;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  task automatic csr_car_pending();
    /*verilator no_inline_task*/
    tb_fail("csr_car_pending is not written");
  endtask

  task automatic csr_access_bound();
    /*verilator no_inline_task*/
    tb_fail("csr_access_bound is not written");
  endtask

  task automatic csr_random();
    /*verilator no_inline_task*/
    tb_fail("csr_random is not written");
  endtask

endmodule
