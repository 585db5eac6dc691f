`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_dl;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LEAD = 92160;  // 150 us from lock to the first symbol's air time
  localparam int MARGIN = 1229;  // 2 us inside a window edge

  int beam_of_layer[NLAYER] = first_layers('{17, 100, 511, 1023});
  int carrier = 0;  // carrier of the common steps

  // COMMON STEPS
  // Reset, bring-up of the carrier, each layer's beam weights committed for the first slot, lock
  task automatic setup(int prb, int layers, int width, int first_sym, longint base_sec = 0,
                       int lead = LEAD);
    /*verilator no_inline_task*/
    tb_top.u_env.power_on();
    tb_top.u_env.bringup(carrier, prb, layers, width);
    for (int l = 0; l < NLAYER; l++)
      tb_top.u_env.weight_row_random(M_DL, carrier, beam_of_layer[l]);
    tb_top.u_env.commit(M_DL, slot_of_sym(first_sym));
    tb_top.u_env.lock_before(first_sym, lead, base_sec);
  endtask

  // Waits until a symbol's reception window has been open for a margin
  task automatic wait_open(int sym_idx);
    longint open_pos;
    /*verilator no_inline_task*/
    open_pos = tadd(air_of(sym_idx), P - dl_open_cyc() + MARGIN);
    if (tdiff(now_tb(), open_pos) < 0) tb_top.u_env.wait_now(open_pos);
  endtask

  // One section per layer over the symbols, full allocated band
  task automatic send_sections(int first_sym, int num_sym, int layers, int prb, int gap = 0);
    /*verilator no_inline_task*/
    for (int l = 0; l < layers; l++)
      tb_top.u_env.send_cplane(M_DL, carrier, l, slot_of_sym(first_sym), first_sym % 14, num_sym,
                               5 + l, 0, prb, beam_of_layer[l], gap);
  endtask

  // Every layer's PRBs of a symbol, in frames of at most chunk PRBs
  task automatic send_symbol(int sym_idx, int layers, int prb, int chunk, int gap = 0);
    /*verilator no_inline_task*/
    for (int l = 0; l < layers; l++) begin
      for (int p = 0; p < prb; p += chunk) begin
        int n;
        n = (prb - p < chunk) ? prb - p : chunk;
        tb_top.u_env.send_uplane(carrier, l, sym_idx, p, n, gap);
      end
    end
  endtask

  // Waits for play-out of the last symbol and checks the counters
  task automatic finish(int last_sym, bit clean = 1, bit need_signal = 1);
    /*verilator no_inline_task*/
    tb_top.u_env.wait_played(last_sym);
    tb_top.u_env.wait_rx_idle();
    if (need_signal && tb_top.u_phy.dl_nonzero_packets == 0)
      tb_fail("every radio TX packet was zero, so the check saw no signal");
    tb_top.u_env.check_model_counters("end of test");
    if (clean) tb_top.u_env.check_dl_clean(carrier);
    tb_top.u_env.check_time_steps();
  endtask

  // C-PLANE THEN U-PLANE
  task automatic dl_basic();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    first = 2000 * 14 + 0;
    setup(12, NLAYER, 9, first);
    wait_open(first);
    send_sections(first, 2, NLAYER, 12);
    send_symbol(first, NLAYER, 12, 12);
    wait_open(first + 1);
    send_symbol(first + 1, NLAYER, 12, 5);
    finish(first + 1);
  endtask

  // CARRIER 1 ALONE
  task automatic dl_carrier1();
    /*verilator no_inline_task*/
    carrier = 1;
    dl_basic();
  endtask

  // RADIO TX BACKPRESSURE FROM THE PHY
  task automatic dl_phy_backpressure();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    first = 2010 * 14 + 1;
    tb_top.u_phy.tx_ready_mode = 1;
    setup(16, 4, 9, first);
    wait_open(first + 1);
    send_sections(first, 2, 4, 16);
    send_symbol(first, 4, 16, 16);
    send_symbol(first + 1, 4, 16, 7);
    finish(first + 1);
  endtask

  // TAGGED FRAMES BOTH WAYS
  task automatic eth_vlan();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 2020 * 14 + 1;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 8, 2, 9);
    tb_top.u_env.cfg_eth(0, 1, 32'h6005);
    for (int l = 0; l < 2; l++) tb_top.u_env.weight_row_random(M_DL, 0, beam_of_layer[l]);
    tb_top.u_env.weight_row_random(M_UL, 0, 77);
    tb_top.u_env.commit(M_DL, slot_of_sym(first));
    tb_top.u_env.commit(M_UL, slot_of_sym(first));
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);
    wait_open(first);
    send_sections(first, 1, 2, 8);
    send_symbol(first, 2, 8, 4);
    for (int l = 0; l < 2; l++)
      tb_top.u_env.send_cplane(M_UL, 0, l, slot_of_sym(first), first % 14, 1, 3, 0, 8, 77);
    finish(first);
    tb_top.u_env.wait_now(tadd(air_of(first + 1), ns2cyc(ul_txwin_ns) + 2000));
    if (tb_top.u_mac.tx_frames != 2)
      tb_fail($sformatf("%0d uplink frames, expected 2", tb_top.u_mac.tx_frames));
    if (tb_top.u_mac.tx_max_frame != 18 + 16 + 8 * 28)
      tb_fail($sformatf(
              "uplink frame of %0d bytes, expected a tagged one of 258", tb_top.u_mac.tx_max_frame
              ));
  endtask

  // U-PLANE BEFORE ITS C-PLANE
  task automatic dl_uplane_first();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    first = 777 * 14 + 3;
    setup(10, 2, 9, first);
    wait_open(first + 1);
    send_symbol(first, 2, 10, 4);
    send_symbol(first + 1, 2, 10, 10);
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.wait_cycles(3000);
    send_sections(first, 2, 2, 10);
    finish(first + 1);
  endtask

  // U-PLANE IN RANDOM ORDER WITHIN THE WINDOW
  task automatic dl_random_order();
    int first;
    int order [$];
    int prb;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 1500 * 14 + 1;
    prb = 16;
    setup(prb, 4, 9, first);
    wait_open(first + 2);
    send_sections(first, 3, 4, prb);

    // Single-PRB frames of three symbols and four layers, shuffled, with random idle gaps
    for (int s = 0; s < 3; s++)
      for (int l = 0; l < 4; l++)
        for (int p = 0; p < prb; p++) order.push_back((s << 16) | (l << 8) | p);
    order.shuffle();
    foreach (order[i])
      tb_top.u_env.send_uplane(0, (order[i] >> 8) & 255, first + (order[i] >> 16), order[i] & 255,
                               1, int'($urandom_range(3, 0)) == 0 ? int'($urandom_range(40, 0
                               )) : 0);
    finish(first + 2);
  endtask

  // EVERY WIDTH FROM 8 TO 16
  // A core reset between widths gives each its own short run.
  task automatic dl_widths();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_500_000;
    for (int w = WIDTH_MIN; w <= WIDTH_MAX; w++) begin
      if (w > WIDTH_MIN) tb_top.core_reset(16);
      first = (100 + w) * 14 + 1;
      setup(6, 2, w, first, 0, 80000);
      wait_open(first);
      send_sections(first, 1, 2, 6);
      for (int l = 0; l < 2; l++) tb_top.u_env.send_uplane(0, l, first, 0, 6, 0, w, w >= 15);
      finish(first);
      tb_info($sformatf("width %0d checked", w));
    end
  endtask

  // A MISSING PRB IS ZERO-FILLED AND COUNTED
  task automatic dl_missing();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    first = 900 * 14 + 1;
    setup(8, 2, 9, first);
    wait_open(first);
    send_sections(first, 1, 2, 8);
    tb_top.u_env.send_uplane(0, 0, first, 0, 6);  // PRBs 6 and 7 of layer 0 never sent
    tb_top.u_env.send_uplane(0, 1, first, 0, 3);
    tb_top.u_env.send_uplane(0, 1, first, 4, 4);  // PRB 3 of layer 1 never sent
    finish(first, 0);
    tb_top.u_env.expect_counter(C_DL_STREAM + CD_MISSING, 2, "layer 0 missing");
    tb_top.u_env.expect_counter(C_DL_STREAM + 8 + CD_MISSING, 1, "layer 1 missing");
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
  endtask

  // DUPLICATE, EARLY AND LATE PRBS
  task automatic dl_early_late_dup();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 1200 * 14 + 2;
    setup(8, 2, 9, first, 0, LEAD + 20000);

    // Early: before the window of the second symbol opens
    tb_top.u_env.wait_now(tadd(air_of(first + 1), P - dl_open_cyc() - 3000));
    tb_top.u_env.send_uplane(0, 0, first + 1, 0, 2);
    wait_open(first + 1);
    send_sections(first, 2, 2, 8);
    send_symbol(first, 2, 8, 8);
    send_symbol(first + 1, 2, 8, 4);

    // Duplicates of PRBs already kept, with other samples
    tb_top.u_env.send_uplane(0, 1, first, 2, 3);
    tb_top.u_env.send_uplane(0, 0, first + 1, 7, 1);

    // Late: after the close of the first symbol, before its play-out
    tb_top.u_env.wait_now(tadd(air_of(first), P - dl_close_cyc() + 1500));
    tb_top.u_env.send_uplane(0, 0, first, 0, 4);
    finish(first + 1, 0);
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    tb_top.u_env.expect_counter(C_DL_STREAM + CD_EARLY, 2, "layer 0 early");
    tb_top.u_env.expect_counter(C_DL_STREAM + CD_LATE, 4, "layer 0 late");
    tb_top.u_env.expect_counter(C_DL_STREAM + CD_DUPLICATE, 1, "layer 0 duplicate");
    tb_top.u_env.expect_counter(C_DL_STREAM + 8 + CD_DUPLICATE, 3, "layer 1 duplicate");
  endtask

  // MALFORMED FRAMES, OTHER TRAFFIC AND A SEQUENCE GAP
  task automatic dl_malformed_gap();
    int first;
    bytes_t good;
    bytes_t bad;
    bit [127:0] hdr;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 1300 * 14 + 2;
    setup(8, 2, 9, first);
    wait_open(first);
    send_sections(first, 1, 2, 8);

    // A correct frame to alter: layer 0, PRBs 0 to 3
    hdr  = make_hdr(MSG_DL_U, 0, 0, 200, slot_of_sym(first), first % 14, 1, 0, 0, 4, 9, 0);
    good = {};
    for (int p = 0; p < 4; p++) begin
      int unsigned re[M_PRB_RE];
      for (int k = 0; k < M_PRB_RE; k++) re[k] = qam_re();
      good = {good, encode_prb(9, re)};
    end
    good = encode_frame(hdr, good);

    // Length one word too long, reserved bit, U-plane symbol count 2
    bad  = good;
    for (int i = 0; i < 8; i++) bad.push_back(8'h00);
    tb_top.u_env.send_raw(bad);
    bad = good;
    bad[14+1][7] = 1'b1;
    tb_top.u_env.send_raw(bad);
    bad = good;
    bad[14+5][3:0] = 4'd2;
    tb_top.u_env.send_raw(bad);

    // Width not the carrier's, PRB range past the carrier
    tb_top.u_env.send_uplane(0, 0, first, 0, 2, 0, 10);
    hdr = make_hdr(MSG_DL_U, 0, 1, 201, slot_of_sym(first), first % 14, 1, 0, 6, 4, 9, 0);
    tb_top.u_env.send_raw(encode_frame(hdr, good[30:141]));

    // Unknown stream bits, UL U-plane type, other Ethertype, layer not enabled, bad at the MAC
    bad = good;
    bad[14+1][6] = 1'b1;
    tb_top.u_env.send_raw(bad);
    bad = good;
    bad[14+0][3:0] = 4'(MSG_UL_U);
    tb_top.u_env.send_raw(bad);
    bad = good;
    bad[12] = 8'h08;
    bad[13] = 8'h00;
    tb_top.u_env.send_raw(bad);
    tb_top.u_env.send_uplane(0, 3, first, 0, 2);
    tb_top.u_env.send_raw(good, 0, 1);

    // Over 9,022 bytes: dropped whole at the ingress store
    bad = good;
    while (bad.size() < 9030) bad.push_back(8'h00);
    tb_top.u_env.send_raw(bad);

    // Real data with a gap of three sequence IDs on layer 1
    send_symbol(first, 1, 8, 8);
    tb_top.u_env.send_uplane(0, 1, first, 0, 4);
    tb_top.u_env.seq_next[1][1] = (tb_top.u_env.seq_next[1][1] + 3) % 256;
    tb_top.u_env.send_uplane(0, 1, first, 4, 4);
    finish(first, 0);
    tb_top.u_env.expect_counter(C_MAC_ERROR, tb_top.u_env.expected_mac_errors, "MAC errors");
    tb_top.u_env.expect_counter(C_ING_DROP, 1, "frame over 9,022 bytes");
    tb_top.u_env.expect_counter(C_DL_STREAM + 8 + CD_SEQ_GAP_U, 3, "sequence gap");
  endtask

  // EXPONENTS ABOVE 16 - W
  // One U-plane frame of the first carrier whose PRBs take the given exponent bytes, -1 keeping the
  // compressor's own. Low samples give mantissas of -1, 0 and 1.
  task automatic exp_frame(int layer, int sym_idx, int width, int start_prb, int exps[$],
                           bit low = 0);
    bytes_t payload;
    /*verilator no_inline_task*/
    foreach (exps[p]) begin
      int unsigned re[M_PRB_RE];
      bytes_t prb;
      for (int k = 0; k < M_PRB_RE; k++) begin
        re[k] = low ? {16'($urandom_range(2, 0) - 1), 16'($urandom_range(2, 0) - 1)} : qam_re();
      end
      prb = encode_prb(width, re);
      if (exps[p] >= 0) prb[0] = 8'(exps[p]);
      payload = {payload, prb};
    end
    tb_top.u_env.send_uplane_payload(carrier, layer, sym_idx, start_prb, exps.size(), width,
                                     payload);
  endtask

  // A PRB whose exponent is above 16 - w makes its frame malformed for counting, once per frame, and
  // its samples are still played, saturated. Bits 7:4 of the exponent byte are ignored. Each layer's
  // frames go back to back. A core reset gives each width its own run.
  task automatic dl_exp_overflow();
    int first;
    int limit;
    int widths[3] = '{9, 8, 15};
    /*verilator no_inline_task*/
    watchdog_cycles = 1_000_000;
    foreach (widths[i]) begin
      int w;
      w = widths[i];
      limit = 16 - w;
      if (i > 0) tb_top.core_reset(16);
      first = (1400 + w) * 14 + 1;
      setup(8, 4, w, first, 0, 80000);
      wait_open(first);
      if (w == 9) begin
        send_sections(first, 1, 4, 8);

        // Every PRB above, then the first in range and two above
        exp_frame(0, first, w, 0, '{8, 15, 'hF0 | 12, 9});
        exp_frame(0, first, w, 4, '{-1, 8, -1, 10});

        // The last PRB above, then exponents at the limit, one with bits 7:4 set
        exp_frame(1, first, w, 0, '{-1, -1, -1, 15});
        exp_frame(1, first, w, 4, '{-1, 7, 'hA0 | 7, -1});

        // The first PRB above, then a middle one
        exp_frame(2, first, w, 0, '{8, -1, -1, -1});
        exp_frame(2, first, w, 4, '{-1, 12, -1, -1});

        // A single PRB above, bit 4 set in range, mantissas -1, 0 and 1 at exponent 15
        exp_frame(3, first, w, 0, '{9});
        exp_frame(3, first, w, 1, '{'h17, 'hF5, -1});
        exp_frame(3, first, w, 4, '{15, 15, 15, 15}, 1);
        finish(first);
        tb_top.u_env.expect_counter(C_DL_STREAM + CD_MALFORMED, 2, "layer 0 malformed");
        tb_top.u_env.expect_counter(C_DL_STREAM + 8 + CD_MALFORMED, 1, "layer 1 malformed");
        tb_top.u_env.expect_counter(C_DL_STREAM + 16 + CD_MALFORMED, 2, "layer 2 malformed");
        tb_top.u_env.expect_counter(C_DL_STREAM + 24 + CD_MALFORMED, 2, "layer 3 malformed");
      end else begin
        send_sections(first, 1, 2, 8);

        // At the limit, then one PRB past it
        exp_frame(0, first, w, 0, '{limit, limit, limit, limit});
        exp_frame(0, first, w, 4, '{-1, limit + 1, -1, -1});

        // At the limit with bits 7:4 set
        exp_frame(1, first, w, 0, '{-1, -1, -1, -1});
        exp_frame(1, first, w, 4, '{'hF0 | limit, -1, -1, -1});
        finish(first);
        tb_top.u_env.expect_counter(C_DL_STREAM + CD_MALFORMED, 1, "layer 0 malformed");
        tb_top.u_env.expect_counter(C_DL_STREAM + 8 + CD_MALFORMED, 0, "layer 1 malformed");
      end
      tb_info($sformatf("width %0d checked", w));
    end
  endtask

  // 273 PRBS, 4 LAYERS, 9-BIT BFP
  task automatic dl_full_size();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    first = 2222 * 14 + 1;
    setup(273, 4, 9, first);
    wait_open(first + 1);
    send_sections(first, 2, 4, 273);
    send_symbol(first, 4, 273, 53);
    send_symbol(first + 1, 4, 273, 273);
    finish(first + 1);
  endtask

  // BOTH CARRIERS AT FULL SIZE
  // Full-band sections of 2 symbols on all 8 streams, then their U-plane frames of at most 53 PRBs
  // shuffled over both carriers and symbols, all back to back at line rate. The frames take about
  // 40 us, so they start once the second symbol's window is open and end about 5 us before the
  // first symbol's window closes.
  task automatic dl_two_carriers();
    int first;
    int slot;
    int order[$];
    int beam[NCARRIER][NLAYER];
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 2444 * 14 + 1;
    slot = slot_of_sym(first);
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 273, 4, 9);
    tb_top.u_env.cfg_carrier(1, 273, 4, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < NLAYER; l++) begin
        beam[c][l] = beam_of_layer[l] - 4 * c;
        tb_top.u_env.weight_row_random(M_DL, c, beam[c][l]);
      end
    end
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.lock_before(first, LEAD);
    wait_open(first + 1);

    // Sections of every stream
    for (int c = 0; c < NCARRIER; c++)
      for (int l = 0; l < NLAYER; l++)
        tb_top.u_env.send_cplane(M_DL, c, l, slot, first % 14, 2, 5 + l, 0, 273, beam[c][l]);

    // Frames of both symbols and carriers in random order
    for (int s = 0; s < 2; s++)
      for (int c = 0; c < NCARRIER; c++)
        for (int l = 0; l < NLAYER; l++)
          for (int p = 0; p < 273; p += 53) order.push_back((s << 24) | (c << 20) | (l << 16) | p);
    order.shuffle();
    foreach (order[i]) begin
      int p;
      p = order[i] & 16'hFFFF;
      tb_top.u_env.send_uplane((order[i] >> 20) & 1, (order[i] >> 16) & 3, first + (order[i] >> 24),
                               p, 273 - p < 53 ? 273 - p : 53);
    end
    tb_top.u_mac.wait_rx_idle();
    tb_info($sformatf(
            "%0d U-plane frames received, the last %0d cycles before the first close",
            order.size(),
            tdiff(
                tadd(air_of(first), P - dl_close_cyc()), now_tb()
            )
            ));

    finish(first + 1);
    tb_top.u_env.check_dl_clean(1);
    if (tb_top.u_phy.dl_nonzero_packets < 4)
      tb_fail($sformatf(
              "%0d radio TX packets carried signal, expected the 4 carrier-symbols",
              tb_top.u_phy.dl_nonzero_packets
              ));
  endtask

  // TRAFFIC ACROSS THE FRAME-ID WRAP
  task automatic dl_frame_wrap();
    int last_old;
    bit step;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    last_old = NSYM - 2;  // frame 255, slot 19, symbol 12
    setup(8, 2, 9, last_old, 63);
    wait_open(last_old + 1);
    send_sections(last_old, 2, 2, 8);
    send_symbol(last_old, 2, 8, 8);
    send_symbol(last_old + 1, 2, 8, 8);

    // Slot 0 of frame 0 once the table has moved to slot 5119
    tb_top.u_env.wait_now(tadd(air_of(last_old), 100));
    wait_open(1);
    send_sections(0, 2, 2, 8);
    send_symbol(0, 2, 8, 8);
    send_symbol(1, 2, 8, 4);
    tb_top.u_timing.pps(64, 0, step, cyc_of(0, cyc_now()));
    if (step) tb_fail("testbench saw the wrap PPS as a step");
    finish(1);
  endtask

  // A SLOT OF C-PLANE AT LINE RATE AMID U-PLANE
  task automatic dl_cplane_burst();
    /*verilator no_inline_task*/
    int slot;
    int first;
    longint value;
    watchdog_cycles = 700_000;
    slot = 4000;
    first = slot * 14;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 273, 4, 9);
    tb_top.u_env.cfg_carrier(1, 273, 4, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 0, 55000, 1000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.cfg_mtu(0);
    for (int l = 0; l < NLAYER; l++) begin
      tb_top.u_env.weight_row_random(M_DL, 0, beam_of_layer[l]);
      tb_top.u_env.weight_row_random(M_DL, 1, beam_of_layer[l]);
      tb_top.u_env.weight_row_random(M_UL, 0, beam_of_layer[l]);
      tb_top.u_env.weight_row_random(M_UL, 1, beam_of_layer[l]);
    end
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);
    wait_open(first);

    // 16 full-band 14-symbol sections back to back, DL and UL of every stream, with the first
    // symbol's U-plane interleaved, all at line rate
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < NLAYER; l++) begin
        tb_top.u_env.send_cplane(M_DL, c, l, slot, 0, 14, 40 + l, 0, 273, beam_of_layer[l]);
        tb_top.u_env.send_uplane(c, l, first, 0, 137);
        tb_top.u_env.send_cplane(M_UL, c, l, slot, 0, 14, 80 + l, 0, 273, beam_of_layer[l]);
        tb_top.u_env.send_uplane(c, l, first, 137, 136);
      end
    end
    tb_top.u_env.wait_played(first);
    tb_top.u_env.wait_rx_idle();
    if (tb_top.u_phy.dl_nonzero_packets < 2) tb_fail("the burst's symbol played no signal");
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
    tb_top.u_env.expect_counter(C_CPLANE_DROP, 0, "C-plane drop");
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    for (int s = 0; s < NSTREAM; s++) begin
      tb_top.u_env.counter(C_DL_STREAM + 8 * s + CD_UNSCHEDULED, value);
      if (value != 0) tb_fail($sformatf("stream %0d: %0d unscheduled PRBs", s, value));
      tb_top.u_env.counter(C_DL_STREAM + 8 * s + CD_MISSING, value);
      if (value != 0) tb_fail($sformatf("stream %0d: %0d missing PRBs", s, value));
    end
    tb_top.u_env.check_model_counters("after the burst");
  endtask

  // 64 SECTIONS IN EVERY LAYER-SYMBOL, AND A 65TH
  // Both carriers' 8 streams get 65 single-symbol sections of 4 PRBs back to back at line rate;
  // the 65th of each stream is rejected as full.
  task automatic dl_cplane_64();
    int slot;
    int first;
    longint value;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    slot = 4200;
    first = slot * 14 + 1;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 273, 4, 9);
    tb_top.u_env.cfg_carrier(1, 273, 4, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    for (int b = 0; b < 4; b++) begin
      tb_top.u_env.weight_row_random(M_DL, 0, 200 + b);
      tb_top.u_env.weight_row_random(M_DL, 1, 200 + b);
    end
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.lock_before(first, LEAD);
    wait_open(first);
    for (int i = 0; i < 65; i++)
      for (int s = 0; s < NSTREAM; s++)
        tb_top.u_env.send_cplane(M_DL, s / NLAYER, s % NLAYER, slot, 1, 1, i, 4 * i, 4,
                                 200 + (i + s) % 4);
    for (int s = 0; s < NSTREAM; s++)
      tb_top.u_env.send_uplane(s / NLAYER, s % NLAYER, first, 0, 273);
    tb_top.u_env.wait_played(first);
    tb_top.u_env.wait_rx_idle();
    if (tb_top.u_phy.dl_nonzero_packets < 2) tb_fail("the symbol played no signal");
    tb_top.u_env.expect_counter(C_ING_DROP, 0, "ingress drop");
    tb_top.u_env.expect_counter(C_CPLANE_DROP, 0, "C-plane drop");
    tb_top.u_env.expect_counter(C_DL_REJ_FULL, 8, "65th sections");
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
    for (int s = 0; s < NSTREAM; s++) begin
      tb_top.u_env.counter(C_DL_STREAM + 8 * s + CD_MISSING, value);
      if (value != 0) tb_fail($sformatf("stream %0d: %0d missing PRBs", s, value));
    end
    tb_top.u_env.check_model_counters("after 64 sections");
  endtask

  // COMMIT A, COMMIT B, WRITE ONE ANTENNA, COMMIT
  task automatic dl_beam_partial();
    int slot;
    int unsigned row_a[NANT];
    int unsigned row_b[NANT];
    int unsigned weight_c;
    int unsigned row[NANT];
    int beam;
    /*verilator no_inline_task*/
    watchdog_cycles = 1_400_000;
    slot = 3000;
    beam = 17;
    tb_top.u_env.power_on();
    tb_top.u_env.bringup(0, 4, 1, 9);
    for (int a = 0; a < NANT; a++) begin
      row_a[a] = random_weight();
      row_b[a] = random_weight();
    end
    weight_c = random_weight();
    tb_top.u_env.weight_row(M_DL, 0, beam, row_a);
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.lock_before(slot * 14, LEAD);

    // B for the next slot once A has applied, with data for that slot's symbol 0
    tb_top.u_env.wait_now(tadd(air_of(slot * 14), 3000));
    tb_top.u_env.weight_row(M_DL, 0, beam, row_b);
    tb_top.u_env.commit(M_DL, slot + 1);
    wait_open((slot + 1) * 14);
    send_sections((slot + 1) * 14, 1, 1, 4);
    send_symbol((slot + 1) * 14, 1, 4, 4);

    // Antenna 0 only, committed for the slot after
    tb_top.u_env.wait_now(tadd(air_of((slot + 1) * 14), 3000));
    tb_top.u_env.weight_write(M_DL, 0, beam, 0, weight_c);
    tb_top.u_env.commit(M_DL, slot + 2);
    wait_open((slot + 2) * 14);
    send_sections((slot + 2) * 14, 1, 1, 4);
    send_symbol((slot + 2) * 14, 1, 4, 4);
    tb_top.u_env.wait_played((slot + 2) * 14);
    for (int a = 0; a < NANT; a++) row[a] = gfh_dpi_weight_read(M_DL, 0, beam, a);
    if (row[0] != weight_c) tb_fail("model row antenna 0 is not the last write");
    for (int a = 1; a < NANT; a++)
      if (row[a] != row_b[a]) tb_fail($sformatf("model row antenna %0d is not from commit B", a));
    finish((slot + 2) * 14);
  endtask

  // A PARTIAL WEIGHT WRITE RIGHT AFTER RESET
  task automatic dl_beam_after_reset();
    int first;
    int beam;
    logic [31:0] value;
    int unsigned weight;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    first = 400 * 14;
    beam = 600;
    tb_top.u_env.power_on();
    weight = random_weight();
    tb_top.u_env.weight_write(M_DL, 0, beam, 3, weight);
    for (int a = 0; a < NANT; a++) begin
      tb_top.u_env.reg_read(tb_top.u_env.beam_addr(M_DL, 0, beam, a), value);
      if (value != (a == 3 ? weight : 0))
        tb_fail($sformatf("weight read of antenna %0d after a partial write: %08h", a, value));
    end
    tb_top.u_env.bringup(0, 4, 1, 9);
    tb_top.u_env.commit(M_DL, slot_of_sym(first));
    tb_top.u_env.lock_before(first, LEAD);
    wait_open(first);
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot_of_sym(first), 0, 1, 1, 0, 4, beam);
    send_symbol(first, 1, 4, 4);
    finish(first);
  endtask

  // A BEAM WRITTEN BUT NOT COMMITTED PLAYS ZEROS
  task automatic dl_beam_uncommitted();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    first = 2500 * 14 + 3;
    setup(4, 2, 9, first);

    // Beam 900 is written once the commit has applied at play-out of symbol 0, and never committed
    tb_top.u_env.wait_now(tadd(air_of(slot_of_sym(first) * 14), P - dl_playout_cyc() + 1000));
    tb_top.u_env.weight_row_random(M_DL, 0, 900);
    wait_open(first);
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot_of_sym(first), first % 14, 1, 1, 0, 4,
                             beam_of_layer[0]);
    tb_top.u_env.send_cplane(M_DL, 0, 1, slot_of_sym(first), first % 14, 1, 2, 0, 4, 900);
    send_symbol(first, 2, 4, 4);
    finish(first);
  endtask

  // DL COMMIT AT THE FIRST SYMBOL PLAYED AFTER LOCK
  // Lock falls 35 us before the air time of symbol 0, so the play-out head starts on symbol 0 and
  // its play-out start is the boundary of the commit aimed at its slot.
  task automatic dl_commit_first_symbol();
    int slot;
    logic [31:0] value;
    /*verilator no_inline_task*/
    watchdog_cycles = 300_000;
    slot = 2900;
    setup(4, 1, 9, slot * 14, 0, 21504);
    send_sections(slot * 14 + 2, 1, 1, 4);
    send_symbol(slot * 14 + 2, 1, 4, 4);
    tb_top.u_env.wait_now(tadd(air_of(slot * 14), 100));
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[9]) tb_fail("DL commit still pending after play-out of symbol 0 of its slot started");
    finish(slot * 14 + 2);
  endtask

  // A TIME STEP OVER A PENDING COMMIT
  task automatic dl_commit_step();
    /*verilator no_inline_task*/
    int slot;
    bit step;
    logic [31:0] value;
    watchdog_cycles = 700_000;
    slot = 3500;
    tb_top.u_env.power_on();
    tb_top.u_env.bringup(0, 4, 1, 9);
    tb_top.u_env.weight_row_random(M_DL, 0, 17);
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.lock_before(slot * 14, LEAD);

    // Jump 100 us forward across the play-out start of the commit's slot
    tb_top.u_env.wait_now(tadd(air_of(slot * 14), P - 36864));
    tb_top.u_timing.pps_at(tadd(now_tb(), 61440 + 65), 0, step);
    if (!step) tb_fail("step not seen by the testbench");
    tb_top.u_env.reg_read(A_STATUS, value);
    if (!value[9]) tb_fail("commit no longer pending after its boundary was skipped");

    // Symbol 0 of the next slot plays beam 17 with the late commit applied
    wait_open((slot + 1) * 14);
    send_sections((slot + 1) * 14, 1, 1, 4);
    send_symbol((slot + 1) * 14, 1, 4, 4);
    finish((slot + 1) * 14);
    if (tb_top.u_timing.dl_boundary_result[0] != M_COMMIT_LATE)
      tb_fail("the model did not apply the commit late");
    tb_top.u_env.reg_read(A_IRQ_STATUS, value);
    if (!value[IRQ_DL_LATE_COMMIT]) tb_fail("DL_LATE_COMMIT not set");
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[9]) tb_fail("commit still pending");
  endtask

  // CAR_CFG WIDTH CHANGE AT RUN TIME
  task automatic dl_width_change();
    /*verilator no_inline_task*/
    int slot_w;
    int old_sym;
    int new_sym;
    watchdog_cycles = 700_000;
    slot_w = 2800;
    old_sym = (slot_w + 1) * 14 + 13;
    new_sym = (slot_w + 2) * 14;
    setup(6, 2, 9, slot_w * 14 + 5, 0, 20000);

    // Width 12 from slot s_w + 2, written in slot s_w
    tb_top.u_env.wait_now(tadd(air_of(slot_w * 14 + 5), 2000));
    tb_top.u_env.cfg_carrier(0, 6, 2, 12);
    if (car_at(0, slot_w + 1).width != 9 || car_at(0, slot_w + 2).width != 12)
      tb_fail("testbench mirror of the width change is wrong");

    // The last symbol at width 9 and the first at width 12, both sent after the write
    wait_open(new_sym);
    send_sections(old_sym, 1, 2, 6);
    send_symbol(old_sym, 2, 6, 6);
    send_sections(new_sym, 1, 2, 6);
    send_symbol(new_sym, 2, 6, 3);
    finish(new_sym);
  endtask

  // FORWARD TIME STEP IN MID-SLOT
  // A 10 us step passes the play-out start of a symbol that has sections, which must then be
  // counted missing, not played late.
  task automatic dl_step_forward();
    /*verilator no_inline_task*/
    int first;
    bit step;
    longint start;
    watchdog_cycles = 500_000;
    first = 3700 * 14 + 1;
    setup(8, 2, 9, first);
    wait_open(first + 2);
    send_sections(first, 3, 2, 8);
    for (int k = 0; k < 3; k++) send_symbol(first + k, 2, 8, 8);

    start = tadd(air_of(first + 1), P - dl_playout_cyc());
    tb_top.u_env.wait_now(tadd(start, P - 3072));
    tb_top.u_timing.pps_at(tadd(now_tb(), 6144 + 65), 0, step);
    if (!step) tb_fail("step not seen by the testbench");
    finish(first + 2, 0);
    tb_top.u_env.expect_counter(C_DL_STREAM + CD_MISSING, 8, "layer 0 PRBs passed over");
    tb_top.u_env.expect_counter(C_UNDERRUN, 0, "underrun");
  endtask

  // BACKWARD TIME STEP IN MID-SLOT
  // A 40 us step back puts a symbol that has just played ahead again; it must not play twice.
  task automatic dl_step_backward();
    /*verilator no_inline_task*/
    int first;
    bit step;
    watchdog_cycles = 500_000;
    first = 3800 * 14 + 1;
    setup(8, 2, 9, first);
    wait_open(first + 2);
    send_sections(first, 3, 2, 8);
    for (int k = 0; k < 3; k++) send_symbol(first + k, 2, 8, 8);

    tb_top.u_env.wait_now(tadd(air_of(first), P - 1229));
    tb_top.u_timing.pps_at(tadd(now_tb(), P - 24576 + 65), 0, step);
    if (!step) tb_fail("step not seen by the testbench");
    finish(first + 2);
  endtask

endmodule
