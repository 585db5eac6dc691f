`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_rx_first;
  import gfh_pkg::*;
  import gfh_tb_pkg::*;

  longint at[NCARRIER][16];  // per carrier and symbol in the slot, the last first beat seen
  int last_num[NCARRIER];  // symbol in the slot of each carrier's last first beat
  int last_carrier;  // carrier of the last first beat
  bit running;

  // FIRST BEATS ON RADIO RX
  // A core reset ends the packet in progress, so the next beat taken after it starts a packet.
  task automatic run();
    bit in_packet;
    int c;
    /*verilator no_inline_task*/
    if (running) return;
    running   = 1;
    in_packet = 0;
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.rst_n !== 1'b1) begin
        in_packet = 0;
        continue;
      end
      if (tb_top.rrx_tvalid === 1'b1 && tb_top.rrx_tready === 1'b1) begin
        if (!in_packet) begin
          c = int'(tb_top.rrx_tuser[0]);
          last_carrier = c;
          last_num[c] = int'(tb_top.rrx_tuser[7:4]);
          at[c][last_num[c]] = cyc_now() - 1;
        end
        in_packet = tb_top.rrx_tlast !== 1'b1;
      end
    end
  endtask

  // Cycle of the last first beat of a carrier
  function automatic longint last_at(int c);
    /*verilator no_inline_task*/
    return at[c][last_num[c]];
  endfunction

  // Cycle of the last first beat of either carrier
  function automatic longint last_any();
    /*verilator no_inline_task*/
    return at[last_carrier][last_num[last_carrier]];
  endfunction

endmodule
