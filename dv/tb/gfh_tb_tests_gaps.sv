`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_gaps;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LEAD = 92160;  // 150 us
  localparam int MARGIN = 1229;  // 2 us
  localparam int LAYERS = 2;
  localparam int PRB = 48;  // split at the 1,500-byte MTU at every width but 8
  localparam int CHUNK = 24;  // DL U-plane PRBs per frame
  localparam int PAYLOAD_OFFSET = 30;  // untagged UL frame, Ethernet and message headers

  int beam_of[NCARRIER][LAYERS] = '{'{21, 400}, '{22, 401}};

  // COMMON STEPS
  task automatic wait_until(longint pos);
    /*verilator no_inline_task*/
    if (tdiff(now_tb(), pos) >= 0)
      tb_fail($sformatf("%0d cycles late for a planned time", tdiff(now_tb(), pos)));
    tb_top.u_env.wait_now(pos);
  endtask

  // Waits until the later of the DL and UL C-plane windows of a symbol has been open for a margin
  task automatic wait_open(int sym_idx);
    longint open_pos;
    int open_cyc;
    /*verilator no_inline_task*/
    open_cyc = dl_open_cyc() < int'(ns2cyc(ul_open_ns)) ? dl_open_cyc() : int'(ns2cyc(ul_open_ns));
    open_pos = tadd(air_of(sym_idx), P - open_cyc + MARGIN);
    if (tdiff(now_tb(), open_pos) < 0) tb_top.u_env.wait_now(open_pos);
  endtask

  function automatic int packets_per_section(int width);
    int bytes_per_prb;
    int per_packet;
    /*verilator no_inline_task*/
    bytes_per_prb = width == 16 ? 48 : 1 + 3 * width;
    per_packet = (1500 - 16) / bytes_per_prb;
    return (PRB + per_packet - 1) / per_packet;
  endfunction

  // Every model packet left or was counted, with no drop, and the counters match the model
  task automatic ul_finish(int last_sym);
    longint deadline;
    longint value;
    /*verilator no_inline_task*/
    deadline = tadd(air_of(sym_wrap(last_sym + 1)), ns2cyc(ul_txwin_ns));
    tb_top.u_env.wait_now(tadd(deadline, 2000));
    for (int s = 0; s < NSTREAM; s++) begin
      if (tb_top.u_mac.tx_next_index[s] != gfh_dpi_ul_packets(s))
        tb_fail($sformatf(
                "stream %0d: %0d of the model's %0d packets left",
                s,
                tb_top.u_mac.tx_next_index[s],
                gfh_dpi_ul_packets(
                    s
                )
                ));
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, value);
      if (value != 0) tb_fail($sformatf("stream %0d dropped %0d packets at grant", s, value));
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, value);
      if (value != 0) tb_fail($sformatf("stream %0d dropped %0d packets at release", s, value));
    end
    for (int s = 0; s < NSTREAM; s++)
      if (tb_top.u_mac.tx_skipped[s] != 0) tb_fail($sformatf("stream %0d skipped a packet", s));
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
  endtask

  // Payload bytes of a model packet that are not zero
  function automatic int payload_nonzero(int stream, int index);
    byte unsigned frame[M_FRAME_BYTES];
    int length;
    int nonzero;
    /*verilator no_inline_task*/
    length = gfh_dpi_ul_packet_frame(stream, index, 0, frame);
    if (length <= PAYLOAD_OFFSET)
      tb_fail($sformatf("model packet %0d of stream %0d has no payload", index, stream));
    nonzero = 0;
    for (int i = PAYLOAD_OFFSET; i < length; i++) if (frame[i] != 0) nonzero++;
    return nonzero;
  endfunction

  // TWO CARRIERS AT DIFFERENT WIDTHS, BOTH DIRECTIONS
  // Set 0 is written at bring-up and set 1 in slot s_w, just after lock, so set 1 applies from slot
  // s_w + 2. Symbols 1 and 13 of slot s_w + 1 are sent after the write and keep set 0, and symbol 0
  // of slot s_w + 2 takes set 1. A change applies two slots after its write, so one change per
  // test keeps the run near 0.7 ms.
  localparam int NSET = 2;
  localparam int WIDTH_LEAD = 61440;  // 100 us
  int set_width[NSET][NCARRIER];
  int phase_sym[$];
  int phase_set[$];

  task automatic car_widths(int first[NCARRIER], int second[NCARRIER]);
    int slot_w;
    int expected;
    logic [31:0] value;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    slot_w = 3300;
    set_width[0] = first;
    set_width[1] = second;

    // Both carriers, both windows, weights of both directions committed for slot s_w + 1
    tb_top.u_env.power_on();
    for (int c = 0; c < NCARRIER; c++) tb_top.u_env.cfg_carrier(c, PRB, LAYERS, set_width[0][c]);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 40000, 30000, 1000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < LAYERS; l++) begin
        tb_top.u_env.weight_row_random(M_DL, c, beam_of[c][l]);
        tb_top.u_env.weight_row_random(M_UL, c, beam_of[c][l]);
      end
    end
    tb_top.u_env.commit(M_DL, slot_w + 1);
    tb_top.u_env.commit(M_UL, slot_w + 1);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before((slot_w + 1) * 14, WIDTH_LEAD);

    // Set 1 written in slot s_w
    write_set(1, slot_w + 2);
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[12:11] != 2'b11)
      tb_fail($sformatf("STATUS 0x%08h: carrier changes not shown pending", value));
    send_phase((slot_w + 1) * 14 + 1, 0);
    send_phase((slot_w + 1) * 14 + 13, 0);
    send_phase((slot_w + 2) * 14, 1);

    // Downlink played and checked, uplink sent and checked
    tb_top.u_env.wait_played(phase_sym[$]);
    tb_top.u_env.wait_rx_idle();
    if (tb_top.u_phy.dl_nonzero_packets < 2 * phase_sym.size())
      tb_fail($sformatf(
              "%0d radio TX packets carried signal, expected at least %0d",
              tb_top.u_phy.dl_nonzero_packets,
              2 * phase_sym.size()
              ));
    ul_finish(phase_sym[$]);
    for (int c = 0; c < NCARRIER; c++) tb_top.u_env.check_dl_clean(c);

    // Each symbol at the widths of its set, as the model packed its packets
    expected = 0;
    foreach (phase_set[i])
      for (int c = 0; c < NCARRIER; c++)
        expected += LAYERS * packets_per_section(set_width[phase_set[i]][c]);
    for (int s = 0; s < NSTREAM; s++) begin
      for (int k = 0; k < gfh_dpi_ul_packets(s); k++) begin
        int packet_sym;
        int section;
        int start;
        int num;
        int packet_width;
        int deadline;
        int set_index;
        void'(gfh_dpi_ul_packet_info(
            s, k, packet_sym, section, start, num, packet_width, deadline
        ));
        set_index = -1;
        foreach (phase_sym[i]) if (phase_sym[i] == packet_sym) set_index = phase_set[i];
        if (set_index < 0)
          tb_fail($sformatf("stream %0d packet %0d of symbol %0d, not a phase", s, k, packet_sym));
        if (packet_width != set_width[set_index][s/NLAYER])
          tb_fail($sformatf(
                  "stream %0d symbol %0d packet at width %0d, planned %0d",
                  s,
                  packet_sym,
                  packet_width,
                  set_width[set_index][s/NLAYER]
                  ));
      end
    end
    if (tb_top.u_mac.tx_frames != expected)
      tb_fail($sformatf("%0d uplink frames, expected %0d", tb_top.u_mac.tx_frames, expected));
    tb_info($sformatf(
            "widths checked over %0d symbols: %0d uplink frames, %0d radio TX packets with signal",
            phase_sym.size(),
            tb_top.u_mac.tx_frames,
            tb_top.u_phy.dl_nonzero_packets
            ));
  endtask

  // Both carriers to a width set, applied from a planned slot
  task automatic write_set(int set_index, int eff_slot);
    /*verilator no_inline_task*/
    for (int c = 0; c < NCARRIER; c++) begin
      tb_top.u_env.cfg_carrier(c, PRB, LAYERS, set_width[set_index][c]);
      if (car_eff[c] != eff_slot % SLOT_PER_PERIOD)
        tb_fail($sformatf(
                "width set %0d of carrier %0d applies at slot %0d, planned %0d",
                set_index,
                c,
                car_eff[c],
                eff_slot
                ));
    end
  endtask

  // DL and UL sections and DL U-plane of every layer of both carriers for one symbol
  task automatic send_phase(int sym_idx, int set_index);
    int slot;
    /*verilator no_inline_task*/
    for (int c = 0; c < NCARRIER; c++)
      if (car_at(c, slot_of_sym(sym_idx)).width != set_width[set_index][c])
        tb_fail($sformatf(
                "symbol %0d of carrier %0d not at the widths of set %0d", sym_idx, c, set_index));
    phase_sym.push_back(sym_idx);
    phase_set.push_back(set_index);
    wait_open(sym_idx);
    slot = slot_of_sym(sym_idx);
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < LAYERS; l++) begin
        tb_top.u_env.send_cplane(M_DL, c, l, slot, sym_idx % 14, 1, 5 + l, 0, PRB, beam_of[c][l]);
        tb_top.u_env.send_cplane(M_UL, c, l, slot, sym_idx % 14, 1, 9 + l, 0, PRB, beam_of[c][l]);
      end
    end
    for (int c = 0; c < NCARRIER; c++)
      for (int l = 0; l < LAYERS; l++)
        for (int p = 0; p < PRB; p += CHUNK) tb_top.u_env.send_uplane(c, l, sym_idx, p, CHUNK);
  endtask

  // UPLINK WEIGHTS WRITTEN AND NOT COMMITTED
  // Beam 17 is committed for slot x as row A. Once that commit has applied, beam 17 gets row B and
  // beam 900, never committed before, gets row C, and a commit aimed at x + 1 is written. Symbols
  // of slot x are captured with A and zeros, those of x + 1 with B and C.
  task automatic ul_beam_uncommitted();
    localparam int UL_PRB = 8;
    int slot;
    int syms[$];
    logic [31:0] value;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    slot = 3400;
    syms = '{slot * 14 + 4, slot * 14 + 12, slot * 14 + 13, (slot + 1) * 14, (slot + 1) * 14 + 1};
    tb_top.u_tests_ul.setup(UL_PRB, LAYERS, 9, 0, slot * 14, '{17}, 30000, LEAD);

    // The commit for slot x has applied at the capture of its symbol 0
    tb_top.u_env.wait_now(tadd(air_of(slot * 14 + 1), 4096 + 500));
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[10]) tb_fail("UL commit still pending after symbol 0 of its slot was captured");

    // Shadow rows and the commit for x + 1
    tb_top.u_env.weight_row_random(M_UL, 0, 17);
    tb_top.u_env.weight_row_random(M_UL, 0, 900);
    tb_top.u_env.commit(M_UL, slot + 1);
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'h1 << IRQ_UL_LATE_COMMIT);

    // Layer 0 on beam 17, layer 1 on beam 900
    wait_open(syms[0]);
    tb_top.u_env.send_cplane(M_UL, 0, 0, slot, 4, 1, 1, 0, UL_PRB, 17);
    tb_top.u_env.send_cplane(M_UL, 0, 1, slot, 4, 1, 2, 0, UL_PRB, 900);
    wait_open(syms[1]);
    tb_top.u_env.send_cplane(M_UL, 0, 0, slot, 12, 2, 3, 0, UL_PRB, 17);
    tb_top.u_env.send_cplane(M_UL, 0, 1, slot, 12, 2, 4, 0, UL_PRB, 900);
    wait_open(syms[3]);
    tb_top.u_env.send_cplane(M_UL, 0, 0, slot + 1, 0, 2, 5, 0, UL_PRB, 17);
    tb_top.u_env.send_cplane(M_UL, 0, 1, slot + 1, 0, 2, 6, 0, UL_PRB, 900);

    // Still pending through the last capture of slot x
    tb_top.u_env.wait_now(tadd(air_of(syms[3]), 4096));
    tb_top.u_env.reg_read(A_STATUS, value);
    if (!value[10]) tb_fail("UL commit for slot x + 1 applied before its boundary");
    ul_finish(syms[4]);
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[10]) tb_fail("UL commit for slot x + 1 still pending after its boundary");
    tb_top.u_env.reg_read(A_IRQ_STATUS, value);
    if (value[IRQ_UL_LATE_COMMIT]) tb_fail("UL commit written in slot x flagged late");

    // Beam 900 combines to zero until the commit, and to signal after it
    if (gfh_dpi_ul_packets(0) != syms.size() || gfh_dpi_ul_packets(1) != syms.size())
      tb_fail($sformatf(
              "model made %0d and %0d packets, expected %0d per layer",
              gfh_dpi_ul_packets(
                  0
              ),
              gfh_dpi_ul_packets(
                  1
              ),
              syms.size()
              ));
    for (int k = 0; k < syms.size(); k++) begin
      int packet_sym;
      int section;
      int start;
      int num;
      int packet_width;
      int deadline;
      void'(gfh_dpi_ul_packet_info(1, k, packet_sym, section, start, num, packet_width, deadline));
      if (packet_sym != syms[k])
        tb_fail($sformatf("layer 1 packet %0d of symbol %0d, expected %0d", k, packet_sym, syms[k]
                ));
      if ((slot_of_sym(packet_sym) == slot) != (payload_nonzero(1, k) == 0))
        tb_fail($sformatf(
                "layer 1 symbol %0d: %0d non-zero payload bytes in the model's packet",
                packet_sym,
                payload_nonzero(
                    1, k
                )
                ));
      if (payload_nonzero(0, k) == 0)
        tb_fail($sformatf("layer 0 symbol %0d combined to zero on beam 17", packet_sym));
    end
    if (tb_top.u_mac.tx_frames != 2 * syms.size())
      tb_fail($sformatf("%0d uplink frames, expected %0d", tb_top.u_mac.tx_frames, 2 * syms.size()
              ));
  endtask

  // DEADLINE ORDER ACROSS STREAMS
  // Symbol n has UL sections on carrier 1 and symbol n + 1 on carrier 0. The MAC stalls once,
  // after the first frame of n, until n + 1 has been captured, so the rest of n and all of n + 1
  // wait together. The MAC model fails the test if a frame of n + 1 leaves before one of n. The
  // frame presented during the stall is cut and counted, as the MAC TX rules say.
  task automatic ul_edf_order();
    localparam int EDF_PRB = 100;  // two packets per section at width 9
    localparam int STALL_MAC_CYC = 16000;  // 25,000 core cycles
    int first;
    int slot;
    int unsent;
    longint drops;
    longint value;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    first = 3500 * 14 + 3;
    slot = slot_of_sym(first);
    tb_top.u_env.power_on();
    for (int c = 0; c < NCARRIER; c++) tb_top.u_env.cfg_carrier(c, EDF_PRB, NLAYER, 9);
    tb_top.u_env.cfg_win_ul(125000, 40000, 62000, 1000);
    tb_top.u_env.cfg_shaper(20000, 3000);
    tb_top.u_env.cfg_mtu(0);
    for (int c = 0; c < NCARRIER; c++)
      for (int l = 0; l < NLAYER; l++) tb_top.u_env.weight_row_random(M_UL, c, 500 + 4 * c + l);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);
    tb_top.u_mac.tx_mode = 2;
    tb_top.u_mac.tx_between_stall_pct = 100;
    tb_top.u_mac.tx_between_stall_cycles = STALL_MAC_CYC;

    wait_open(first);
    for (int l = 0; l < NLAYER; l++)
      tb_top.u_env.send_cplane(M_UL, 1, l, slot, first % 14, 1, 20 + l, 0, EDF_PRB, 504 + l);
    wait_open(first + 1);
    for (int l = 0; l < NLAYER; l++)
      tb_top.u_env.send_cplane(M_UL, 0, l, slot, (first + 1) % 14, 1, 30 + l, 0, EDF_PRB, 500 + l);

    // One long stall only
    while (tb_top.u_mac.tx_long_stalls == 0) @(posedge tb_top.clk);
    tb_top.u_mac.tx_between_stall_pct = 0;

    // Every packet left or was counted as a drop
    tb_top.u_env.wait_now(tadd(air_of(first + 2), ns2cyc(ul_txwin_ns) + 2000));
    unsent = 0;
    drops  = 0;
    for (int s = 0; s < NSTREAM; s++) begin
      unsent += tb_top.u_mac.tx_skipped[s] + gfh_dpi_ul_packets(s) - tb_top.u_mac.tx_next_index[s];
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, value);
      drops += value;
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, value);
      drops += value;
    end
    tb_info($sformatf(
            "%0d frames, %0d cut, %0d dropped; last frame of symbol n %0d cycles after symbol n + 1 was captured",
            tb_top.u_mac.tx_frames,
            tb_top.u_mac.tx_error_frames,
            drops,
            tb_top.u_mac.tx_sym_last_cyc[first] - tb_top.u_phy.ul_last_beat_cyc[first+1]
            ));
    if (unsent != drops)
      tb_fail($sformatf("%0d packets of the model never left, %0d counted as drops", unsent, drops
              ));
    if (drops > 1) tb_fail($sformatf("%0d packets dropped, only the cut one expected", drops));
    if (tb_top.u_mac.tx_frames + drops != 4 * NLAYER)
      tb_fail($sformatf(
              "%0d frames and %0d drops, expected %0d packets",
              tb_top.u_mac.tx_frames,
              drops,
              4 * NLAYER
              ));

    // Both symbols waited together
    if (tb_top.u_mac.tx_sym_last_cyc[first] <= tb_top.u_phy.ul_last_beat_cyc[first+1])
      tb_fail("symbol n had left before symbol n + 1 was captured, so nothing was ordered");
    tb_top.u_env.check_model_counters("end of test");
  endtask

endmodule
