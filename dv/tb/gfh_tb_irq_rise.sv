`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_irq_rise;
  import gfh_pkg::*;
  import gfh_tb_pkg::*;

  longint rise_cyc;  // cycle of the rise seen while armed, -1 until then
  bit armed;
  bit running;

  // O_IRQ RISE
  // A level that is already high when the monitor starts is not a rise.
  task automatic run();
    bit last;
    /*verilator no_inline_task*/
    if (running) return;
    running = 1;
    last = 1;
    forever begin
      @(posedge tb_top.clk);
      if (armed && tb_top.irq === 1'b1 && !last) begin
        rise_cyc = cyc_now() - 1;
        armed = 0;
      end
      last = tb_top.irq === 1'b1;
    end
  endtask

  // Clears IRQ_STATUS and arms the monitor for the next rise
  task automatic arm(string what);
    /*verilator no_inline_task*/
    if (!running) begin
      fork
        run();
      join_none
    end
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    tb_top.u_env.wait_cycles(2);
    if (tb_top.irq !== 1'b0) tb_fail({what, ": o_irq high after IRQ_STATUS was cleared"});
    rise_cyc = -1;
    armed = 1;
  endtask

  // Waits for the armed rise, at most limit cycles after from_cyc
  task automatic wait_rise(longint from_cyc, longint limit, string what);
    /*verilator no_inline_task*/
    while (rise_cyc < 0) begin
      if (cyc_now() > from_cyc + limit) tb_fail({what, ": o_irq never rose"});
      @(posedge tb_top.clk);
    end
  endtask

endmodule
