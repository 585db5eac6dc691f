`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_cov;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int LEAD = 92160;  // 150 us
  localparam int MARGIN = 1229;  // 2 us
  localparam int DL_BEAM = 300;
  localparam int UL_BEAM = 301;
  localparam int PLANE_DL_C = 0;  // sequence planes of the environment
  localparam int PLANE_DL_U = 1;
  localparam int PLANE_UL_C = 2;

  // COMMON STEPS
  task automatic expect_irq(int bit_index, string what);
    logic [31:0] value;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_read(A_IRQ_STATUS, value);
    if (!value[bit_index]) tb_fail($sformatf("%s: IRQ_STATUS bit %0d clear", what, bit_index));
  endtask

  task automatic wait_open(int sym_idx);
    longint open_pos;
    /*verilator no_inline_task*/
    open_pos = tadd(air_of(sym_idx), P - dl_open_cyc() + MARGIN);
    if (tdiff(now_tb(), open_pos) < 0) tb_top.u_env.wait_now(open_pos);
  endtask

  // A model-known counter the test means to raise must be predicted above zero
  function automatic void expect_model_count(int index, string what);
    /*verilator no_inline_task*/
    if (gfh_dpi_counter(index) == 0)
      tb_fail($sformatf("%s: the model predicts no count in counter %0d", what, index));
  endfunction

  // UL COMMIT PENDING
  // The UL direction refuses weight writes and a second commit while its commit is pending, and
  // the DL direction goes on.
  task automatic cov_ul_commit_pending();
    logic [31:0] value;
    /*verilator no_inline_task*/
    watchdog_cycles = 200_000;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 4, 1, 9);
    tb_top.u_env.weight_row_random(M_UL, 0, UL_BEAM);
    tb_top.u_env.commit(M_UL, 200);
    tb_top.u_env.reg_read(A_STATUS, value);
    if (!value[STATUS_UL_PENDING_BIT]) tb_fail("STATUS.ul_pending clear after a UL commit");

    tb_top.u_env.weight_write(M_UL, 0, UL_BEAM, 3, 32'h0200_0100);
    tb_top.u_env.expect_reason(RSN_COMMIT_PENDING, "UL weight write while pending");
    expect_irq(IRQ_COMMIT_ERR, "UL weight write while pending");
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << IRQ_COMMIT_ERR);
    tb_top.u_env.commit(M_UL, 201, 1);
    tb_top.u_env.expect_reason(RSN_COMMIT_PENDING, "second UL commit while pending");
    expect_irq(IRQ_COMMIT_ERR, "second UL commit while pending");

    tb_top.u_env.reg_read(A_UL_BEAM_COMMIT, value);
    if (value != (32'h8000_0000 | 32'd200))
      tb_fail($sformatf("UL_BEAM_COMMIT reads %08h while pending", value));
    tb_top.u_env.reg_read(tb_top.u_env.beam_addr(M_UL, 0, UL_BEAM, 3), value);
    if (value != gfh_dpi_weight_read(M_UL, 0, UL_BEAM, 3))
      tb_fail($sformatf("UL weight read %08h while pending, model %08h", value,
                        gfh_dpi_weight_read(M_UL, 0, UL_BEAM, 3)));

    tb_top.u_env.weight_row_random(M_DL, 0, DL_BEAM);
    tb_top.u_env.commit(M_DL, 200);
    tb_top.u_env.reg_read(A_STATUS, value);
    if (!value[STATUS_DL_PENDING_BIT] || !value[STATUS_UL_PENDING_BIT])
      tb_fail($sformatf("STATUS %08h with both commits pending", value));
  endtask

  // UNDERRUN
  // The PHY holds radio TX tready low long enough that the symbol ends after its deadline, but
  // before its air time.
  task automatic cov_underrun();
    int first;
    longint start_pos;
    longint value;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 400 * 14 + 3;
    tb_top.u_env.power_on();
    tb_top.u_env.bringup(0, 273, 1, 9);
    tb_top.u_env.weight_row_random(M_DL, 0, DL_BEAM);
    tb_top.u_env.commit(M_DL, slot_of_sym(first));
    tb_top.u_env.lock_before(first, LEAD);
    tb_top.u_phy.dl_late_fatal = 0;

    wait_open(first);
    tb_top.u_env.send_cplane(M_DL, 0, 0, slot_of_sym(first), first % 14, 1, 1, 0, 273, DL_BEAM);
    for (int p = 0; p < 273; p += 53) tb_top.u_env.send_uplane(0, 0, first, p, (p + 53 > 273) ? 273 - p : 53);

    start_pos = tadd(air_of(first), P - dl_playout_cyc());
    tb_top.u_env.wait_now(tadd(start_pos, 500));
    force tb_top.u_phy.o_rtx_tready = 1'b0;
    tb_top.u_env.wait_cycles(9800);
    release tb_top.u_phy.o_rtx_tready;

    tb_top.u_env.wait_played(first);
    tb_top.u_env.wait_rx_idle();
    if (tb_top.u_phy.dl_late_packets != 1)
      tb_fail($sformatf("%0d packets ended after their deadline, the test needs 1",
                        tb_top.u_phy.dl_late_packets));
    tb_top.u_env.expect_counter(C_UNDERRUN, tb_top.u_phy.dl_late_packets, "underrun");
    expect_irq(IRQ_UNDERRUN, "late symbol");
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
  endtask

  // PER-STREAM COUNTERS
  // Every DL stream sees a malformed frame, C-plane and U-plane sequence gaps, and early, late,
  // duplicate, missing and unscheduled PRBs. Every UL stream sees a malformed C-plane message and
  // a C-plane sequence gap.
  task automatic cov_stream_counters();
    int first;
    int slot;
    bit [127:0] hdr;
    bytes_t frame;
    bytes_t no_payload;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 500 * 14 + 2;
    slot  = slot_of_sym(first);
    tb_top.u_env.power_on();
    for (int c = 0; c < NCARRIER; c++) tb_top.u_env.cfg_carrier(c, 8, NLAYER, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    for (int c = 0; c < NCARRIER; c++) tb_top.u_env.weight_row_random(M_DL, c, DL_BEAM);
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.lock_before(first, LEAD);
    wait_open(first);

    for (int s = 0; s < NSTREAM; s++) begin
      int c;
      int l;
      c = s / NLAYER;
      l = s % NLAYER;

      // Early: a PRB of the next symbol, whose window opens a symbol later
      tb_top.u_env.send_uplane(c, l, first + 1, 0, 1);

      // Sections of PRBs 0 to 3 and 4 to 5, with one C-plane sequence ID skipped between them
      tb_top.u_env.send_cplane(M_DL, c, l, slot, first % 14, 1, 10 + s, 0, 4, DL_BEAM);
      void'(tb_top.u_env.take_seq(PLANE_DL_C, s));
      tb_top.u_env.send_cplane(M_DL, c, l, slot, first % 14, 1, 20 + s, 4, 2, DL_BEAM);

      // PRBs 0 to 2, two U-plane sequence IDs skipped, PRB 4; PRBs 3 and 5 stay missing, PRB 7
      // has no section and PRB 0 comes twice
      tb_top.u_env.send_uplane(c, l, first, 0, 3);
      void'(tb_top.u_env.take_seq(PLANE_DL_U, s));
      void'(tb_top.u_env.take_seq(PLANE_DL_U, s));
      tb_top.u_env.send_uplane(c, l, first, 4, 1);
      tb_top.u_env.send_uplane(c, l, first, 7, 1);
      tb_top.u_env.send_uplane(c, l, first, 0, 1);

      // Malformed: a DL U-plane header with a reserved bit set
      hdr   = make_hdr(MSG_DL_U, c, l, 0, slot, first % 14, 1, 0, 6, 1, 9, 0);
      frame = encode_frame(hdr, tb_top.u_env.zero_bytes(28));
      frame[14+6][7] = 1'b1;
      tb_top.u_env.send_raw(frame);

      // UL stream: two sections for a slot the table does not hold, an ID skipped between them,
      // and a UL C-plane header with a reserved bit set
      tb_top.u_env.send_cplane(M_UL, c, l, slot + 40, 0, 1, 30 + s, 0, 2, UL_BEAM);
      void'(tb_top.u_env.take_seq(PLANE_UL_C, s));
      tb_top.u_env.send_cplane(M_UL, c, l, slot + 40, 0, 1, 40 + s, 2, 2, UL_BEAM);
      hdr   = make_hdr(MSG_UL_C, c, l, 0, slot + 40, 0, 1, 50 + s, 4, 2, 9, UL_BEAM);
      frame = encode_frame(hdr, no_payload);
      frame[14+13] = 8'h01;
      tb_top.u_env.send_raw(frame);
    end

    // Late: after the first symbol's window has closed, before its play-out starts
    tb_top.u_env.wait_now(tadd(air_of(first), P - dl_close_cyc() + 1500));
    for (int s = 0; s < NSTREAM; s++) tb_top.u_env.send_uplane(s / NLAYER, s % NLAYER, first, 1, 1);

    tb_top.u_env.wait_played(first);
    tb_top.u_env.wait_rx_idle();
    for (int s = 0; s < NSTREAM; s++) begin
      for (int k = 0; k < 8; k++) expect_model_count(C_DL_STREAM + 8 * s + k, "DL stream");
      expect_model_count(C_UL_STREAM + 4 * s + CU_MALFORMED, "UL stream malformed");
      expect_model_count(C_UL_STREAM + 4 * s + CU_SEQ_GAP_C, "UL stream sequence gap");
    end
    tb_top.u_env.check_model_counters("end of test");
    tb_top.u_env.check_time_steps();
  endtask

  // FULL C-PLANE RECORD QUEUES
  // After one small section per direction, full-band 14-symbol sections that overlap it arrive
  // back to back on the same stream faster than the table rejects them, so the record queue of
  // the stream fills. Queue drops depend on timing, so the model sees only the first section and
  // the test checks that every later one is counted once, as dropped or as overlapping.
  task automatic cov_cplane_queue_full();
    localparam int BURST = 600;
    int first;
    int slot;
    longint drops;
    longint overlaps;
    longint value;
    bytes_t no_payload;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    first = 600 * 14;
    slot  = slot_of_sym(first);
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 273, 1, 9);
    tb_top.u_env.cfg_win_dl(125000, 40000, 30000);
    tb_top.u_env.cfg_win_ul(125000, 40000, 30000, 1000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    tb_top.u_env.weight_row_random(M_DL, 0, DL_BEAM);
    tb_top.u_env.weight_row_random(M_UL, 0, UL_BEAM);
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);
    wait_open(first);

    // Frames follow one another with no line overhead, so the records arrive faster than the
    // table takes them.
    tb_top.u_mac.rx_wire_pacing = 0;
    for (int dir = M_DL; dir <= M_UL; dir++) begin
      tb_top.u_env.send_cplane(dir, 0, 0, slot, 0, 1, 1, 100, 10, dir == M_DL ? DL_BEAM : UL_BEAM);
      for (int k = 0; k < BURST; k++) begin
        bit [127:0] hdr;
        hdr = make_hdr(dir == M_DL ? MSG_DL_C : MSG_UL_C, 0, 0,
                       tb_top.u_env.take_seq(dir == M_DL ? PLANE_DL_C : PLANE_UL_C, 0), slot, 0,
                       14, 2 + k, 0, 273, 9, dir == M_DL ? DL_BEAM : UL_BEAM);
        tb_top.u_env.send_raw(encode_frame(hdr, no_payload), 0, 0, 0);
      end
      tb_top.u_env.wait_rx_idle();
      tb_top.u_env.wait_cycles(8000);
      tb_top.u_env.counter(dir == M_DL ? C_CPLANE_DROP : C_UL_CPLANE_DROP, drops);
      tb_top.u_env.counter(dir == M_DL ? C_DL_REJ_OVERLAP : C_UL_REJ_OVERLAP, overlaps);
      tb_info($sformatf("direction %0d: %0d sections dropped at the full queue, %0d overlapping",
                        dir, drops, overlaps));
      if (drops == 0) tb_fail($sformatf("direction %0d: the record queue never filled", dir));
      if (drops + overlaps != BURST)
        tb_fail($sformatf("direction %0d: %0d dropped and %0d overlapping of %0d sections", dir,
                          drops, overlaps, BURST));
      for (int c = C_DL_REJ_SLOT; c <= C_UL_REJ_FULL; c++) begin
        if (c == C_DL_REJ_OVERLAP || c == C_UL_REJ_OVERLAP) continue;
        tb_top.u_env.expect_counter(c, 0, "other section rejects");
      end
    end

    // The small sections play and leave as the model says
    tb_top.u_env.wait_played(first);
    tb_top.u_env.wait_now(tadd(air_of(first + 1), ns2cyc(ul_txwin_ns) + 2000));
    tb_top.u_env.counter(C_DL_STREAM + CD_MISSING, value);
    if (value != longint'(gfh_dpi_counter(C_DL_STREAM + CD_MISSING)))
      tb_fail($sformatf("missing PRBs %0d, model %0d", value,
                        gfh_dpi_counter(C_DL_STREAM + CD_MISSING)));
    if (tb_top.u_mac.tx_frames != gfh_dpi_ul_packets(0))
      tb_fail($sformatf("%0d uplink frames left, the model made %0d packets",
                        tb_top.u_mac.tx_frames, gfh_dpi_ul_packets(0)));
  endtask

  // UPLINK DROPS ON CARRIER 1
  // 64 one-packet sections over 3 symbols on every layer of carrier 1, with the MAC stalled for
  // about 4 symbols after the first frame. Frames granted before the stall are dropped at release
  // and the rest at grant, on every stream of the carrier.
  task automatic cov_ul_stall_drops();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    first = 700 * 14 + 3;
    tb_top.u_env.ul_bringup(1, 256, NLAYER, 9, 125000, 40000, 60000, 1000, '{UL_BEAM},
                            slot_of_sym(first));
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(first, LEAD);
    tb_top.u_mac.tx_mode = 2;
    tb_top.u_mac.tx_between_stall_pct = 100;
    tb_top.u_mac.tx_between_stall_cycles = 60000;
    tb_top.u_tests_ul.wait_ul_open(first + 2);
    for (int l = 0; l < NLAYER; l++)
      for (int i = 0; i < 64; i++)
        tb_top.u_env.send_cplane(M_UL, 1, l, slot_of_sym(first), first % 14, 3, i, 4 * i, 4,
                                 UL_BEAM);
    while (tb_top.u_mac.tx_long_stalls == 0) @(posedge tb_top.mac_clk);
    tb_top.u_mac.tx_between_stall_pct = 0;
    tb_top.u_tests_ul.finish(first + 2, 1);
    for (int s = NLAYER; s < NSTREAM; s++) begin
      longint grant_drops;
      longint release_drops;
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, grant_drops);
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, release_drops);
      tb_info($sformatf("stream %0d: %0d dropped at grant, %0d at release", s, grant_drops,
                        release_drops));
    end
  endtask

  // Uplink traffic of two symbols from a slot, returning with a long frame open on MAC TX
  task automatic uplink_mid_frame(int slot, output int first);
    /*verilator no_inline_task*/
    watchdog_cycles = 900_000;
    first = slot * 14 + 2;
    tb_top.u_tests_reset.setup(first);
    tb_top.u_tests_reset.wait_open(first + 1);
    tb_top.u_tests_reset.send_sections(first, 2);
    while (!(tb_top.mac_tx_tvalid === 1'b1 && tb_top.u_mac.tx_bytes.size() > 2000))
      @(posedge tb_top.mac_clk);
  endtask

  // MAC-DOMAIN RESET IN MID-FRAME ON MAC TX
  task automatic cov_mac_reset_tx();
    int first;
    longint loss;
    /*verilator no_inline_task*/
    uplink_mid_frame(800, first);
    tb_top.u_mac.reset_domain(12);
    tb_top.u_tests_reset.finish_common(first + 1, 1);
    tb_top.u_env.counter(C_TX_RESET_LOSS, loss);
    if (loss == 0) tb_fail("a frame cut on MAC TX by the MAC reset was not counted");
  endtask

  // CORE-DOMAIN RESET WHILE THE MAC HOLDS TREADY LOW IN MID-FRAME
  task automatic cov_core_reset_stall();
    int first;
    int errors_before;
    /*verilator no_inline_task*/
    uplink_mid_frame(900, first);
    errors_before = tb_top.u_mac.tx_error_frames;
    tb_top.u_mac.tx_stall_left = 60;
    repeat (4) @(posedge tb_top.mac_clk);
    tb_top.core_reset(20);
    tb_top.u_env.wait_cycles(400);
    if (tb_top.u_mac.tx_error_frames != errors_before + 1)
      tb_fail("the frame held by the MAC and cut by the core reset did not end with the error flag");
  endtask

  // JITTER BUFFER WRITE STALL
  // At width 8 a full-band frame decompresses faster than a layer bank takes words while play-out
  // reads it, so the decompressor and parser wait. The next symbol comes as 273 single-PRB frames,
  // which are padded to 60 bytes, so the payload ends before the last word of the frame.
  task automatic cov_dl_write_stall();
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    first = 1000 * 14 + 3;
    tb_top.u_tests_dl.setup(273, 1, 8, first);
    wait_open(first);
    tb_top.u_tests_dl.send_sections(first, 3, 1, 273);
    tb_top.u_tests_dl.send_symbol(first, 1, 273, 53);
    tb_top.u_env.wait_now(tadd(air_of(first), P - dl_playout_cyc() + 300));
    tb_top.u_env.send_uplane(0, 0, first + 1, 0, 273);
    for (int p = 0; p < 273; p++) tb_top.u_env.send_uplane(0, 0, first + 2, p, 1);
    tb_top.u_tests_dl.finish(first + 2);
  endtask

endmodule
