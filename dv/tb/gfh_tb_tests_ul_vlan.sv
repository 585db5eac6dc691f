`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_vlan;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int WIDTH = 9;
  localparam int PRBS = 273;
  localparam int BEAM = 21;
  localparam int SLOT = 3210;
  localparam int FIRST = 1;  // first symbol in the slot
  localparam int LEAD = 92160;
  localparam int TYPE_VALUE = 32'h88B5;
  localparam int TCI = 32'hA00B;

  // One ETH commit per symbol after the first, flipping vlan_en, with PREADY at an offset from the
  // first radio RX beat of one carrier of that symbol. Carrier 1's packet follows carrier 0's with
  // no idle cycle, so at its first beat the packets of carrier 0 made with the previous setting
  // still wait for tokens.
  int write_carrier[$] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0};
  int write_offset[$] = '{-1, 0, 0, 1, 1, -1, -2000, 3000, 3000, -2000, 0, 1};
  bit write_queued[$] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0};

  int commit_length;  // ETH_SA_HI write, setup cycle to PREADY
  longint ready_cyc[$];  // PREADY of each commit
  bit ready_vlan[$];  // vlan_en it commits
  longint first_cyc[NCARRIER][$];  // first radio RX beat of each carrier-symbol, planned

  // Setting that applies to a carrier-symbol: the last commit with PREADY in its first beat's
  // cycle or before
  function automatic bit vlan_of(int c, int num);
    bit value;
    /*verilator no_inline_task*/
    value = 0;
    foreach (ready_cyc[w]) begin
      if (ready_cyc[w] <= tb_top.u_rx_first.at[c][num]) value = ready_vlan[w];
    end
    return value;
  endfunction

  // Packets of the model made before a cycle that have not reached the MAC port, per setting
  function automatic int waiting(longint cycle, bit setting);
    int total;
    int sym;
    int section;
    int start;
    int num;
    int width;
    int deadline;
    /*verilator no_inline_task*/
    total = 0;
    for (int c = 0; c < NCARRIER; c++) begin
      int stream;
      stream = c * NLAYER;
      for (int k = tb_top.u_mac.tx_next_index[stream]; k < gfh_dpi_ul_packets(stream); k++) begin
        void'(gfh_dpi_ul_packet_info(stream, k, sym, section, start, num, width, deadline));
        if (tb_top.u_rx_first.at[c][sym%14] < cycle &&
            gfh_dpi_ul_packet_length(stream, k) - 30 - num * gfh_dpi_prb_bytes(width) == (setting ? 4 : 0))
          total++;
      end
    end
    return total;
  endfunction

  // vlan_en change with its commit PREADY planned for a cycle. The model is told once PREADY has
  // been seen, so a capture that started in the PREADY cycle or after it is made again.
  task automatic vlan_write(bit tag, longint ready_plan, output longint ready);
    /*verilator no_inline_task*/
    tb_top.u_env.reg_write(A_ETH_TYPE, {tag, 15'h0, 16'(TYPE_VALUE)});
    tb_top.u_tests_ul_mtu.commit_at(ready_plan - commit_length, ready);
    vlan_en = tag;
    model_cfg_eth();
    tb_top.u_env.wait_cycles(2);
    if (tb_top.u_rx_first.last_any() >= ready)
      gfh_dpi_ul_remake(tb_top.u_rx_first.last_carrier,
                        SLOT * 14 + tb_top.u_rx_first.last_num[tb_top.u_rx_first.last_carrier]);
    tb_top.u_env.expect_reason(RSN_NONE, "ETH commit");
  endtask

  // TAG OF QUEUED AND NEW PACKETS
  // Both carriers at 273 PRBs, 1 layer and 9 bits with a full-band section over 13 symbols, and a
  // 3,700 Mb/s shaper with a 1,600-byte bucket, so that a symbol's packets take most of its
  // period. vlan_en flips before each capture after the first, in both directions, with PREADY in
  // the cycle of a carrier's first beat, one cycle either side, 2,000 cycles before it or 3,000
  // after it. Each carrier-symbol's packets must carry the tag exactly when the setting of its
  // capture start was on, with the length that follows, and every frame must leave exact.
  task automatic ul_vlan_change();
    int first;
    int num_sym;
    string wrong;
    /*verilator no_inline_task*/
    watchdog_cycles = 900_000;
    first = SLOT * 14 + FIRST;
    num_sym = write_offset.size() + 1;
    tb_top.u_env.power_on();
    for (int c = 0; c < NCARRIER; c++) tb_top.u_env.cfg_carrier(c, PRBS, 1, WIDTH);
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 1000);
    tb_top.u_env.cfg_eth(0, 0, TCI);
    tb_top.u_env.cfg_shaper(3700, 1600);
    for (int c = 0; c < NCARRIER; c++) tb_top.u_env.weight_row_random(M_UL, c, BEAM);
    tb_top.u_env.commit(M_UL, SLOT);
    tb_top.u_phy.ul_active = 1;
    fork
      tb_top.u_rx_first.run();
    join_none

    tb_top.u_tests_ul_mtu.measure_commit(commit_length);

    tb_top.u_env.lock_before(first, LEAD);
    tb_top.u_tests_ul.wait_ul_open(first);
    for (int c = 0; c < NCARRIER; c++)
      tb_top.u_env.send_cplane(M_UL, c, 0, SLOT, FIRST, num_sym, 5 + c, 0, PRBS, BEAM);
    tb_top.u_tests_ul_mtu.measure_strobe(first);
    for (int i = 0; i < num_sym; i++) begin
      first_cyc[0].push_back(tb_top.u_tests_ul_mtu.strobe_of(first + i + 1) +
                             tb_top.u_phy.ul_latency);
      first_cyc[1].push_back(first_cyc[0][i] + PRBS * BEATS_PER_PRB);
    end

    // Commits against the first beats
    foreach (write_offset[i]) begin
      longint ready;
      longint planned;
      int target;
      int old_waiting;
      target  = i + 1;
      planned = first_cyc[write_carrier[i]][target] + write_offset[i];
      tb_top.u_env.wait_now(tadd(air_of(first + target + 1), P - 4000));
      vlan_write(i % 2 == 0, planned, ready);
      ready_cyc.push_back(ready);
      ready_vlan.push_back(i % 2 == 0);
      old_waiting = waiting(ready, i % 2 != 0);
      tb_info($sformatf(
              "vlan_en %0d, commit PREADY %0d cycles from the first beat of carrier %0d symbol %0d, %0d packets of the other setting waiting",
              i % 2 == 0,
              ready - first_cyc[write_carrier[i]][target],
              write_carrier[i],
              first + target,
              old_waiting
              ));
      if (ready != planned)
        tb_fail($sformatf("commit PREADY came %0d cycles from the first beat, planned %0d",
                          ready - first_cyc[write_carrier[i]][target], write_offset[i]));
      if (write_queued[i] && old_waiting == 0)
        tb_fail("no packet of the previous setting waited at a commit meant to meet one");
    end

    // Tag and length of each carrier-symbol's packets from the setting of its capture start
    tb_top.u_env.wait_cycles(first_cyc[1][num_sym-1] + 8 - cyc_now());
    wrong = "";
    for (int c = 0; c < NCARRIER; c++) begin
      int stream;
      int made[int];
      stream = c * NLAYER;
      for (int i = 0; i < num_sym; i++)
        if (tb_top.u_rx_first.at[c][FIRST+i] != first_cyc[c][i])
          tb_fail($sformatf("first beat of carrier %0d symbol %0d in cycle %0d, planned %0d", c,
                            first + i, tb_top.u_rx_first.at[c][FIRST+i], first_cyc[c][i]));
      for (int k = 0; k < gfh_dpi_ul_packets(stream); k++) begin
        int sym;
        int section;
        int start;
        int num;
        int width;
        int deadline;
        int length;
        bit tag;
        void'(gfh_dpi_ul_packet_info(stream, k, sym, section, start, num, width, deadline));
        tag = vlan_of(c, sym % 14);
        length = 14 + (tag ? 4 : 0) + 16 + num * gfh_dpi_prb_bytes(width);
        if (length < 60) length = 60;
        if (gfh_dpi_ul_packet_length(stream, k) != length)
          wrong = {wrong, $sformatf(" carrier %0d symbol %0d PRB %0d is %0d bytes, tag %0d makes %0d;",
                                    c, sym, start, gfh_dpi_ul_packet_length(stream, k), tag, length)};
        made[sym]++;
      end
      if (made.num() != num_sym)
        tb_fail($sformatf("carrier %0d has packets of %0d symbols, expected %0d", c, made.num(),
                          num_sym));
    end
    if (wrong != "") tb_fail({"model packets not made with the tag setting of their capture:", wrong});
    tb_top.u_tests_ul.finish(first + num_sym - 1);
    if (tb_top.u_mac.tx_frames != tb_top.u_tests_ul.expected_packets())
      tb_fail($sformatf("%0d frames left, the model made %0d", tb_top.u_mac.tx_frames,
                        tb_top.u_tests_ul.expected_packets()));
  endtask

endmodule
