`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ul_bucket;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int WIDTH = 9;
  localparam int PRBS = 273;
  localparam int BEAM = 44;
  localparam int SLOT = 3330;
  localparam int FIRST = 3;  // symbol in the slot whose jumbo frames leave
  localparam int NUM_SYM = 3;  // that symbol, the one of the change and one after it
  localparam int LEAD = 92160;
  localparam int COMPLETION_MAX = 18432;  // 30 us
  localparam int CHANGE_MAX = 2000;  // cycles after the first beat, before a jumbo packet is ready
  localparam int DROP_WAIT = 2000;  // cycles after the last PRB of the symbol

  // Jumbo stream 0 has three sections of more than 53 PRBs, the other streams sections of at most
  // 53 PRBs, whose frames fit a 1,500-byte MTU. Lists of {stream, start, count}.
  int sections[$] = '{
      0, 0, 100, 0, 100, 100, 0, 200, 73,
      1, 0, 53, 2, 53, 53, 3, 106, 53,
      4, 0, 53, 4, 53, 53, 5, 0, 53, 5, 53, 53,
      6, 106, 53, 6, 159, 53, 7, 220, 53, 7, 0, 53
  };

  localparam int HEAD_NUM = 10;  // symbol in the slot of the second part
  localparam int JUMBO_BUCKET = 7680;  // the least bucket at MTU 9,000 and 9 bits
  localparam int HEAD_CHANGE_MAX = 1200;  // cycles after the first jumbo frame starts at the port
  localparam int HEAD_DROP_WAIT = 300;

  // FRAMES STARTED ON MAC TX: the core cycle and stream of the last one, from the header's second
  // byte in the second beat of an untagged frame
  longint mac_start_cyc;
  int mac_start_stream = -1;

  task automatic mac_monitor();
    int beat;
    /*verilator no_inline_task*/
    beat = 0;
    forever begin
      @(posedge tb_top.mac_clk);
      if (tb_top.mac_tx_tvalid === 1'b1 && tb_top.mac_tx_tready === 1'b1) begin
        if (beat == 1) begin
          mac_start_stream = int'(tb_top.mac_tx_tdata[58:56]);
          mac_start_cyc = cyc_now();
        end
        beat = tb_top.mac_tx_tlast === 1'b1 ? 0 : beat + 1;
      end
    end
  endtask

  // CONFIGURATION THROUGH THE MODEL
  // Every configuration write of the test also goes to the model's registers, so that the model
  // judges the bucket writes against the same active configuration.
  function automatic void follow(logic [APB_ADDR_W-1:0] addr, logic [31:0] value);
    int outcome;
    /*verilator no_inline_task*/
    outcome = gfh_dpi_cfg_write(int'(addr), value, int'(tb_locked), slot_of_sym(sym_at(now_tb())));
    if (outcome != M_CFG_STAGED && outcome != int'(RSN_NONE))
      tb_fail($sformatf("model rejects setup word 0x%05h = %0d with reason %0d", addr, value, outcome));
  endfunction

  // A checked word: the model's outcome against STATUS, the active value read back
  task automatic checked_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                               output int outcome, inout string wrong);
    logic [31:0] data;
    int reason;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_write(addr, value);
    outcome = gfh_dpi_cfg_write(int'(addr), value, 1, slot_of_sym(sym_at(now_tb())));
    tb_top.u_env.status_reason(reason);
    if (reason != outcome)
      wrong = {wrong, $sformatf(" 0x%05h = %0d: STATUS reason %0d, model %0d;", addr, value, reason,
                                outcome)};
    tb_top.u_env.reg_read(addr, data);
    if (data != gfh_dpi_cfg_read(int'(addr)))
      wrong = {wrong, $sformatf(" 0x%05h reads %0d after writing %0d, model %0d;", addr, data,
                                value, gfh_dpi_cfg_read(int'(addr)))};
  endtask

  function automatic int drop_count(int stream);
    /*verilator no_inline_task*/
    return int'(gfh_dpi_counter(C_UL_STREAM + 4 * stream + CU_TX_DROP_GRANT));
  endfunction

  // JUMBO FRAMES LEFT WITHOUT TOKENS
  // Both carriers at 273 PRBs, 4 layers and 9 bits, MTU 9,000, shaper at 20,000 Mb/s with an
  // 18,000-byte bucket. In the first symbol every stream's frames leave, jumbo ones included. Just
  // after the first beat of the second symbol, ETH_MTU becomes 1,500 and SHAPER_BUCKET is written
  // with 1,519 bytes, one below the 1,514-byte frame in whole beats, which must be refused for
  // BUCKET, and then with 1,520. Stream 0's three jumbo packets of that symbol were made at 9,000
  // bytes and are waiting for their PRBs. Each must be dropped as it reaches its grant, counted in
  // TX_DROP_GRANT of stream 0 with IRQ_STATUS.TX_DROP, while every other frame, at 1,520 bytes in
  // whole beats, leaves. Every symbol completes within 30 us of its last RE, and the burst check
  // restarts with the new bucket at the change.
  task automatic ul_bucket_oversize();
    int first;
    int change_sym;
    int frame_1500;
    int smallest;
    int outcome;
    longint change_strobe;
    longint change_first;
    logic [31:0] irq;
    string wrong;
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    first = SLOT * 14 + FIRST;
    change_sym = first + 1;
    wrong = "";
    tb_top.u_env.power_on();
    for (int c = 0; c < NCARRIER; c++) begin
      tb_top.u_env.cfg_carrier(c, PRBS, 4, WIDTH);
      follow(c == 0 ? A_CAR_CFG0 : A_CAR_CFG1, tb_top.u_env.car_cfg_word(PRBS, 4, 8, WIDTH));
    end
    tb_top.u_env.cfg_win_ul(125000, 40000, 55000, 1000);
    follow(A_WIN_UL_OPEN, 125000);
    follow(A_WIN_UL_CLOSE, 40000);
    follow(A_WIN_UL_TXWIN, 55000);
    follow(A_WIN_UL_GUARD, 1000);
    tb_top.u_env.cfg_shaper(20000, 18000);
    follow(A_SHAPER_RATE, 20000);
    follow(A_SHAPER_BUCKET, 18000);
    tb_top.u_env.cfg_mtu(1);
    follow(A_ETH_TYPE, 32'h88B5);
    follow(A_ETH_MTU, 9000);
    follow(A_ETH_DA_LO, dst_mac[31:0]);
    follow(A_ETH_DA_HI, {16'h0, dst_mac[47:32]});
    follow(A_ETH_SA_LO, src_mac[31:0]);
    follow(A_ETH_SA_HI, {16'h0, src_mac[47:32]});
    tb_top.u_env.weight_row_random(M_UL, 0, BEAM);
    tb_top.u_env.weight_row_random(M_UL, 1, BEAM);
    tb_top.u_env.commit(M_UL, SLOT);
    tb_top.u_phy.ul_active = 1;
    fork
      tb_top.u_rx_first.run();
      mac_monitor();
    join_none

    // The largest frame at MTU 1,500 and 9 bits, and the least bucket in whole beats
    frame_1500 = 30 + spec_k(0, WIDTH) * gfh_dpi_prb_bytes(WIDTH);
    smallest = 8 * ((frame_1500 + 7) / 8);

    tb_top.u_env.lock_before(first, LEAD);
    tb_top.u_tests_ul.wait_ul_open(first);
    for (int i = 0; i < sections.size(); i += 3)
      tb_top.u_env.send_cplane(M_UL, sections[i] / NLAYER, sections[i] % NLAYER, SLOT, FIRST,
                               NUM_SYM, i / 3, sections[i+1], sections[i+2], BEAM);

    // The first symbol leaves whole, and nothing has set TX_DROP
    tb_top.u_env.wait_now(tadd(air_of(change_sym + 1), P - 3000));
    change_strobe = cyc_of(air_of(change_sym + 1), cyc_now());
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    if (tb_top.u_mac.tx_jumbo_frames != 3)
      tb_fail($sformatf("%0d jumbo frames left in the first symbol, expected 3",
                        tb_top.u_mac.tx_jumbo_frames));
    tb_top.u_env.reg_write(A_ETH_MTU, 1500);
    follow(A_ETH_MTU, 1500);

    // MTU and bucket just after the first beat of the second symbol
    while (tb_top.u_rx_first.at[0][change_sym%14] < change_strobe) @(posedge tb_top.clk);
    change_first = tb_top.u_rx_first.at[0][change_sym%14];
    tb_top.u_env.reg_write(A_ETH_SA_HI, {16'h0, src_mac[47:32]});
    outcome = gfh_dpi_cfg_write(A_ETH_SA_HI, {16'h0, src_mac[47:32]}, 1,
                                slot_of_sym(sym_at(now_tb())));
    tb_top.u_env.expect_reason(outcome, "ETH commit of MTU 1,500");
    if (outcome != int'(RSN_NONE)) tb_fail("the model rejects MTU 1,500");
    jumbo = 0;
    model_cfg_eth();
    checked_write(A_SHAPER_BUCKET, smallest - 1, outcome, wrong);
    if (outcome != int'(RSN_BUCKET))
      tb_fail($sformatf("model outcome %0d for a %0d-byte bucket", outcome, smallest - 1));
    tb_top.u_env.reg_read(A_IRQ_STATUS, irq);
    if (!irq[IRQ_CFG_REJECT]) wrong = {wrong, " IRQ_STATUS.CFG_REJECT not set by the refusal;"};
    checked_write(A_SHAPER_BUCKET, smallest, outcome, wrong);
    if (outcome != int'(RSN_NONE))
      tb_fail($sformatf("model outcome %0d for a %0d-byte bucket", outcome, smallest));
    bucket_bytes = smallest;
    gfh_dpi_cfg_bucket(smallest);
    tb_top.u_mac.burst_restart(smallest);
    tb_info($sformatf(
            "MTU 1,500 and a %0d-byte bucket %0d cycles after the first beat of symbol %0d",
            smallest,
            cyc_now() - change_first,
            change_sym
            ));
    if (cyc_now() - change_first > CHANGE_MAX)
      tb_fail("the change came after a jumbo packet of stream 0 could be ready");
    if (irq[IRQ_TX_DROP]) wrong = {wrong, " IRQ_STATUS.TX_DROP set before any drop;"};

    // The jumbo packets are dropped as they reach their grant, not when they are late
    tb_top.u_env.wait_cycles(change_first + PRBS * BEATS_PER_PRB + DROP_WAIT - cyc_now());
    tb_top.u_env.reg_read(A_IRQ_STATUS, irq);
    if (!irq[IRQ_TX_DROP]) wrong = {wrong, " IRQ_STATUS.TX_DROP not set by the drops;"};
    for (int s = 0; s < NSTREAM; s++) begin
      longint value;
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, value);
      if (value != drop_count(s))
        wrong = {wrong, $sformatf(" stream %0d TX_DROP_GRANT %0d, model %0d, %0d cycles after its last PRB;",
                                  s, value, drop_count(s), DROP_WAIT)};
    end

    // The model's drops are those of the rule: frames made at 9,000 bytes in the symbol of the
    // change and larger than the bucket in whole beats
    for (int s = 0; s < NSTREAM; s++) begin
      for (int k = 0; k < gfh_dpi_ul_packets(s); k++) begin
        int sym;
        int section;
        int start;
        int num;
        int width;
        int deadline;
        int info;
        bit larger;
        info = gfh_dpi_ul_packet_info(s, k, sym, section, start, num, width, deadline);
        larger = sym == change_sym && s < NLAYER &&
            8 * ((30 + num * gfh_dpi_prb_bytes(width) + 7) / 8) > smallest;
        if ((info == M_PKT_OVERSIZE) != larger)
          wrong = {wrong, $sformatf(" stream %0d symbol %0d PRB %0d+%0d: model state %0d;", s, sym,
                                    start, num, info)};
      end
    end
    if (drop_count(0) != 3)
      wrong = {wrong, $sformatf(" the model drops %0d packets of stream 0, expected 3;", drop_count(0))};
    if (wrong != "") tb_fail({"bucket below waiting jumbo frames:", wrong});

    tb_top.u_tests_ul.finish(first + NUM_SYM - 1);
    for (int s = 0; s < NSTREAM; s++)
      tb_top.u_env.expect_counter(C_UL_STREAM + 4 * s + CU_TX_DROP_RELEASE, 0, "TX_DROP_RELEASE");

    // Completion of every symbol
    for (int i = 0; i < NUM_SYM; i++) begin
      longint completion;
      if (!tb_top.u_phy.ul_last_beat_cyc.exists(first + i) ||
          !tb_top.u_mac.tx_sym_last_cyc.exists(first + i))
        tb_fail($sformatf("symbol %0d has no capture or no frame", first + i));
      completion = tb_top.u_mac.tx_sym_last_cyc[first+i] - tb_top.u_phy.ul_last_beat_cyc[first+i];
      tb_info($sformatf(
              "symbol %0d: last RE to last frame %0d cycles (%0.2f us)",
              first + i,
              completion,
              real'(completion) / 614.4
              ));
      if (completion > COMPLETION_MAX)
        tb_fail($sformatf("symbol %0d completed %0d cycles after its last RE, over 30 us", first + i,
                          completion));
    end
    head_wait(SLOT * 14 + HEAD_NUM, smallest);
  endtask

  // A JUMBO FRAME THAT WAITS FOR TOKENS AT THE HEAD
  // The bucket goes back to 7,680 bytes and the MTU to 9,000. Streams 0 and 1 each send a
  // 273-PRB frame of 7,674 bytes, both ready with the symbol's last PRB. One is granted, and the
  // other waits at the head for about 3 us of tokens. Once the first has started at the MAC port,
  // the MTU becomes 1,500 and the bucket 1,520 bytes. The waiting frame is then dropped at once.
  task automatic head_wait(int sym, int smallest);
    int outcome;
    int waiting;
    int index;
    int drops;
    longint strobe;
    longint started;
    longint value;
    logic [31:0] irq;
    string wrong;
    /*verilator no_inline_task*/
    wrong = "";
    checked_write(A_SHAPER_BUCKET, JUMBO_BUCKET, outcome, wrong);
    if (outcome != int'(RSN_NONE))
      tb_fail($sformatf("model outcome %0d for a %0d-byte bucket", outcome, JUMBO_BUCKET));
    bucket_bytes = JUMBO_BUCKET;
    gfh_dpi_cfg_bucket(JUMBO_BUCKET);
    tb_top.u_mac.burst_restart(JUMBO_BUCKET);
    tb_top.u_env.reg_write(A_ETH_MTU, 9000);
    follow(A_ETH_MTU, 9000);
    tb_top.u_env.reg_write(A_ETH_SA_HI, {16'h0, src_mac[47:32]});
    outcome = gfh_dpi_cfg_write(A_ETH_SA_HI, {16'h0, src_mac[47:32]}, 1,
                                slot_of_sym(sym_at(now_tb())));
    tb_top.u_env.expect_reason(outcome, "ETH commit of MTU 9,000");
    if (outcome != int'(RSN_NONE)) tb_fail("the model rejects MTU 9,000");
    jumbo = 1;
    model_cfg_eth();
    tb_top.u_env.reg_write(A_ETH_MTU, 1500);
    follow(A_ETH_MTU, 1500);
    tb_top.u_tests_ul.wait_ul_open(sym);
    for (int s = 0; s < 2; s++)
      tb_top.u_env.send_cplane(M_UL, 0, s, SLOT, HEAD_NUM, 1, 40 + s, 0, PRBS, BEAM);
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // The change once the first frame has started
    tb_top.u_env.wait_now(tadd(air_of(sym + 1), P - 1000));
    strobe = cyc_of(air_of(sym + 1), cyc_now());
    while (tb_top.u_rx_first.at[0][HEAD_NUM] < strobe) @(posedge tb_top.clk);
    while (mac_start_cyc < tb_top.u_rx_first.at[0][HEAD_NUM] + PRBS * BEATS_PER_PRB)
      @(posedge tb_top.clk);
    started = mac_start_cyc;
    waiting = mac_start_stream == 0 ? 1 : 0;
    if (mac_start_stream > 1)
      tb_fail($sformatf("stream %0d frame at the MAC port, expected stream 0 or 1", mac_start_stream));
    tb_top.u_env.reg_write(A_ETH_SA_HI, {16'h0, src_mac[47:32]});
    outcome = gfh_dpi_cfg_write(A_ETH_SA_HI, {16'h0, src_mac[47:32]}, 1,
                                slot_of_sym(sym_at(now_tb())));
    tb_top.u_env.expect_reason(outcome, "ETH commit of MTU 1,500");
    jumbo = 0;
    model_cfg_eth();
    checked_write(A_SHAPER_BUCKET, smallest, outcome, wrong);
    if (outcome != int'(RSN_NONE))
      tb_fail($sformatf("model outcome %0d for a %0d-byte bucket", outcome, smallest));
    gfh_dpi_cfg_bucket(smallest);
    index = gfh_dpi_ul_find(waiting, sym, 40 + waiting, 0);
    if (gfh_dpi_ul_meet_bucket(waiting, index) != 1)
      tb_fail($sformatf("the model keeps the waiting packet of stream %0d", waiting));
    tb_info($sformatf(
            "stream %0d frame started, bucket %0d bytes %0d cycles later, stream %0d waiting",
            1 - waiting,
            smallest,
            cyc_now() - started,
            waiting
            ));
    if (cyc_now() - started > HEAD_CHANGE_MAX)
      tb_fail("the change came after the waiting frame could have had its tokens");

    // Dropped at once, and the granted frame leaves whole
    tb_top.u_env.wait_cycles(HEAD_DROP_WAIT);
    tb_top.u_env.reg_read(A_IRQ_STATUS, irq);
    if (!irq[IRQ_TX_DROP]) wrong = {wrong, " IRQ_STATUS.TX_DROP not set by the drop;"};
    for (int s = 0; s < 2; s++) begin
      tb_top.u_env.counter(C_UL_STREAM + 4 * s + CU_TX_DROP_GRANT, value);
      if (value != drop_count(s))
        wrong = {wrong, $sformatf(" stream %0d TX_DROP_GRANT %0d, model %0d, %0d cycles after the change;",
                                  s, value, drop_count(s), HEAD_DROP_WAIT)};
    end
    if (wrong != "") tb_fail({"bucket below a frame waiting for tokens:", wrong});
    drops = tb_top.u_mac.tx_jumbo_frames;
    while (tb_top.u_mac.tx_jumbo_frames == drops && cyc_now() < started + 3000)
      @(posedge tb_top.clk);
    if (tb_top.u_mac.tx_jumbo_frames != drops + 1)
      tb_fail("the granted jumbo frame did not complete");
    // The burst check takes the new bucket once the frame granted under the old one has left
    tb_top.u_mac.burst_restart(smallest);
    tb_top.u_tests_ul.finish(sym);
  endtask

endmodule
