`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_mtu;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int WIDTH = 16;
  localparam int PRBS = 273;
  localparam int SPLIT_PRB = 200;  // section A is PRBs 0 to 199, section B the rest
  localparam int BEAM = 30;
  localparam int SLOT = 2950;
  localparam int FIRST = 2;  // first symbol in the slot
  localparam int LEAD = 92160;
  localparam int QUEUED_MIN = 1;  // packets made before a queued-case commit still waiting

  // One ETH commit before the capture of each symbol after the first, with PREADY at offset
  // cycles from the symbol's first radio RX beat, to the MTU given
  int write_offset[$] = '{3000, 1, 0, 0, 1, -2000, -2000, 3000};
  bit write_jumbo[$] = '{1, 0, 1, 0, 1, 0, 1, 0};
  bit write_queued[$] = '{1, 0, 0, 0, 0, 0, 0, 1};

  int commit_length;  // ETH_SA_HI write, setup cycle to PREADY
  longint strobe_skew;  // strobe cycle less the cycle in which the testbench's "now" is air time
  longint ready_cyc[$];  // PREADY of each commit
  longint first_cyc[$];  // first radio RX beat of each symbol, planned

  // Packets of one symbol as the specification makes them, {first PRB, PRB count} in order
  function automatic void spec_split(input bit jumbo_mtu, output int split[$]);
    int k;
    int bounds[3] = '{0, SPLIT_PRB, PRBS};
    /*verilator no_inline_task*/
    k = spec_k(jumbo_mtu, WIDTH);
    split = {};
    for (int i = 0; i < 2; i++)
      for (int p = bounds[i]; p < bounds[i+1]; p += k)
        split = {split, p, (bounds[i+1] - p < k) ? bounds[i+1] - p : k};
  endfunction

  // TIMING
  // Cycle of the strobe at the air time of a symbol, from the mapping of the testbench
  function automatic longint strobe_of(int sym_idx);
    /*verilator no_inline_task*/
    return cyc_of(air_of(sym_idx), cyc_now()) + strobe_skew;
  endfunction

  task automatic measure_strobe(int sym_idx);
    longint air_cyc;
    /*verilator no_inline_task*/
    tb_top.u_env.wait_now(tadd(air_of(sym_idx), P - 50));
    air_cyc = cyc_of(air_of(sym_idx), cyc_now());
    forever begin
      @(posedge tb_top.clk);
      if (tb_top.sym_strobe === 1'b1) break;
      if (cyc_now() > air_cyc + 50)
        tb_fail($sformatf("no strobe at the air time of symbol %0d", sym_idx));
    end
    strobe_skew = cyc_now() - 1 - air_cyc;
  endtask

  // Length of a commit that changes nothing, setup cycle to PREADY
  task automatic measure_commit(output int length);
    longint start;
    longint ready;
    /*verilator no_inline_task*/
    @(posedge tb_top.clk);
    start = cyc_now() + 1;
    commit_at(start, ready);
    length = int'(ready - start);
    tb_top.u_env.expect_reason(RSN_NONE, "ETH commit");
  endtask

  // ETH commit word written so that the access starts in a given cycle
  task automatic commit_at(longint start_cyc, output longint ready);
    logic [31:0] rdata;
    bit err;
    /*verilator no_inline_task*/
    if (start_cyc <= cyc_now()) tb_fail("ETH commit planned for a cycle that has passed");
    tb_top.u_env.wait_cycles(start_cyc - cyc_now());
    tb_top.u_apb.access_here(1'b1, A_ETH_SA_HI, {16'h0, src_mac[47:32]}, 4'hF, rdata, err);
    ready = cyc_now() - 1;
    if (err) tb_fail("ETH_SA_HI write ended with PSLVERR");
  endtask

  // Packets of the model made before a cycle that have not reached the MAC port
  function automatic int queued_before(longint cycle);
    int total;
    int sym;
    int section;
    int start;
    int num;
    int width;
    int deadline;
    /*verilator no_inline_task*/
    total = 0;
    for (int k = tb_top.u_mac.tx_next_index[0]; k < gfh_dpi_ul_packets(0); k++) begin
      void'(gfh_dpi_ul_packet_info(0, k, sym, section, start, num, width, deadline));
      if (tb_top.u_rx_first.at[0][sym%14] < cycle) total++;
    end
    return total;
  endfunction

  // MTU change with its commit PREADY planned for a cycle. The model is told once PREADY has been
  // seen, so a capture that started in the PREADY cycle or after it is made again.
  task automatic mtu_write(bit jumbo_mtu, longint ready_plan, output longint ready,
                           output int queued);
    /*verilator no_inline_task*/
    tb_top.u_env.reg_write(A_ETH_MTU, {16'h0, jumbo_mtu ? 16'd9000 : 16'd1500});
    commit_at(ready_plan - commit_length, ready);
    queued = queued_before(ready);
    jumbo  = jumbo_mtu;
    model_cfg_eth();
    tb_top.u_env.wait_cycles(2);
    if (tb_top.u_rx_first.last_at(0) >= ready)
      gfh_dpi_ul_remake(0, SLOT * 14 + tb_top.u_rx_first.last_num[0]);
    tb_top.u_env.expect_reason(RSN_NONE, "ETH commit");
  endtask

  // MTU OF QUEUED AND NEW PACKETS
  // A carrier-symbol's packets are made with the MTU in force when its capture starts, so an ETH
  // commit whose PREADY comes in the cycle of the first radio RX beat or before applies to it, and
  // a later one does not. Carrier 0 has 273 PRBs of one layer at width 16 and two sections over 9
  // symbols, of 200 and 73 PRBs. A 3,200 Mb/s shaper keeps the packets of a symbol waiting while
  // the next commit comes. Each symbol's packets must be the split of its MTU, in the model and at
  // the MAC port, and packets made before a change never change.
  task automatic ul_mtu_change();
    int first;
    int num_sym;
    int split[$];
    string wrong;
    /*verilator no_inline_task*/
    watchdog_cycles = 800_000;
    first = SLOT * 14 + FIRST;
    num_sym = write_offset.size() + 1;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, PRBS, 1, WIDTH);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 2000);
    tb_top.u_env.cfg_shaper(3200, 9100);
    tb_top.u_env.cfg_mtu(0);
    tb_top.u_env.weight_row_random(M_UL, 0, BEAM);
    tb_top.u_env.commit(M_UL, SLOT);
    tb_top.u_phy.ul_active = 1;
    fork
      tb_top.u_rx_first.run();
    join_none

    measure_commit(commit_length);

    tb_top.u_env.lock_before(first, LEAD);
    tb_top.u_tests_ul.wait_ul_open(first);
    tb_top.u_env.send_cplane(M_UL, 0, 0, SLOT, FIRST, num_sym, 1, 0, SPLIT_PRB, BEAM);
    tb_top.u_env.send_cplane(M_UL, 0, 0, SLOT, FIRST, num_sym, 2, SPLIT_PRB, PRBS - SPLIT_PRB,
                             BEAM);
    measure_strobe(first);
    for (int i = 0; i < num_sym; i++)
      first_cyc.push_back(strobe_of(first + i + 1) + tb_top.u_phy.ul_latency);

    // Commits against the first beats
    foreach (write_offset[i]) begin
      longint ready;
      int queued;
      int target;
      target = i + 1;
      tb_top.u_env.wait_now(tadd(air_of(first + target + 1), P - 4000));
      mtu_write(write_jumbo[i], first_cyc[target] + write_offset[i], ready, queued);
      ready_cyc.push_back(ready);
      tb_info($sformatf(
              "MTU %0d, commit PREADY %0d cycles from the first beat of symbol %0d, %0d packets made before it waiting",
              write_jumbo[i] ? 9000 : 1500,
              ready - first_cyc[target],
              first + target,
              queued
              ));
      if (ready - first_cyc[target] != write_offset[i])
        tb_fail($sformatf("commit PREADY came %0d cycles from the first beat, planned %0d",
                          ready - first_cyc[target], write_offset[i]));
      if (write_queued[i] && queued < QUEUED_MIN)
        tb_fail($sformatf("only %0d packets waited at a commit meant to meet them", queued));
    end

    // Split of each symbol at the MTU in force at its first beat
    tb_top.u_env.wait_cycles(first_cyc[num_sym-1] + 8 - cyc_now());
    wrong = "";
    for (int i = 0; i < num_sym; i++) begin
      bit applied;
      int sym;
      int section;
      int start;
      int num;
      int width;
      int deadline;
      int index;
      if (tb_top.u_rx_first.at[0][FIRST+i] != first_cyc[i])
        tb_fail($sformatf("first beat of symbol %0d in cycle %0d, planned %0d", first + i,
                          tb_top.u_rx_first.at[0][FIRST+i], first_cyc[i]));
      applied = 0;
      foreach (ready_cyc[w]) if (ready_cyc[w] <= first_cyc[i]) applied = write_jumbo[w];
      spec_split(applied, split);
      index = 0;
      for (int k = 0; k < gfh_dpi_ul_packets(0); k++) begin
        void'(gfh_dpi_ul_packet_info(0, k, sym, section, start, num, width, deadline));
        if (sym != first + i) continue;
        if (index >= split.size() || start != split[index] || num != split[index+1])
          wrong = {wrong, $sformatf(" symbol %0d packet at PRB %0d of %0d PRBs;", sym, start, num)};
        index += 2;
      end
      if (index != split.size())
        wrong = {wrong, $sformatf(" symbol %0d has %0d packets, MTU %0d makes %0d;", first + i,
                                  index / 2, applied ? 9000 : 1500, split.size() / 2)};
    end
    if (wrong != "") tb_fail({"model packets not split at the MTU of their capture:", wrong});
    tb_top.u_tests_ul.finish(first + num_sym - 1);
  endtask

endmodule
