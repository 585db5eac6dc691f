`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_time;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  // HELPERS
  task automatic irq_status(output logic [31:0] value);
    /*verilator no_inline_task*/
    tb_top.u_env.reg_read(A_IRQ_STATUS, value);
  endtask

  task automatic expect_irq_bit(int bit_index, bit expected, string what);
    logic [31:0] value;
    /*verilator no_inline_task*/
    irq_status(value);
    if (value[bit_index] !== expected)
      tb_fail(
          $sformatf(
          "%s: IRQ_STATUS bit %0d is %0d, expected %0d", what, bit_index, value[bit_index], expected
          ));
  endtask

  // Enables one interrupt, checks the line follows the sticky bit, then clears it
  task automatic check_irq_line(int bit_index, string what);
    logic [31:0] value;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << bit_index);
    @(posedge tb_top.clk);
    @(posedge tb_top.clk);
    if (tb_top.irq !== 1'b1) tb_fail($sformatf("%s: o_irq low with its bit set and enabled", what));
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'h0);
    @(posedge tb_top.clk);
    @(posedge tb_top.clk);
    if (tb_top.irq !== 1'b0) tb_fail($sformatf("%s: o_irq high with no bit enabled", what));
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << bit_index);
    irq_status(value);
    if (value[bit_index])
      tb_fail($sformatf("%s: IRQ_STATUS bit %0d not cleared by writing 1", what, bit_index));
  endtask

  // TIME_CYCLE and TIME_POS hold now, sampled during the access
  function automatic logic [31:0] time_pos_of(longint now);
    int sym;
    int slot;
    sym  = sym_at(now);
    slot = slot_of_sym(sym);
    return {
      8'(slot / SLOT_PER_FRAME),
      4'h0,
      4'((slot % SLOT_PER_FRAME) / 2),
      3'h0,
      1'(slot % 2),
      8'h0,
      4'(sym % 14)
    };
  endfunction

  task automatic check_time_cycle(string what);
    logic [31:0] value;
    longint first;
    longint last;
    /*verilator no_inline_task*/
    first = now_tb();
    tb_top.u_env.reg_read(A_TIME_CYCLE, value);
    last = now_at(cyc_now() - 1);
    if (tdiff(longint'(value), first) < -TIME_TOL || tdiff(longint'(value), last) > TIME_TOL)
      tb_fail($sformatf(
              "%s: TIME_CYCLE %0d outside the access, %0d to %0d", what, value, first, last));
    first = now_tb();
    tb_top.u_env.reg_read(A_TIME_POS, value);
    last = now_at(cyc_now() - 1);
    if (value != time_pos_of(first) && value != time_pos_of(last))
      tb_fail($sformatf("%s: TIME_POS %08h, expected %08h", what, value, time_pos_of(last)));
  endtask

  task automatic wait_strobes(int count);
    int target;
    /*verilator no_inline_task*/
    target = tb_top.u_timing.strobes + count;
    while (tb_top.u_timing.strobes < target) tb_top.u_env.wait_cycles(1000);
  endtask

  // LOCK AT THE FIRST PPS
  task automatic time_lock();
    logic [31:0] value;
    int sym;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    tb_top.u_env.power_on();

    // Unlocked: no strobe, time registers show no lock
    tb_top.u_env.wait_cycles(5000);
    if (tb_top.u_timing.strobes != 0) tb_fail("strobe before lock");
    expect_irq_bit(IRQ_LOCK, 0, "before lock");

    // Lock 3,000 cycles before symbol 5 of slot 1234
    sym = 1234 * 14 + 5;
    tb_top.u_env.lock_before(sym, 3000, 5);
    expect_irq_bit(IRQ_LOCK, 1, "after lock");
    tb_top.u_env.reg_read(A_STATUS, value);
    if (!value[8]) tb_fail("STATUS.locked clear after the first PPS");
    check_time_cycle("after lock");
    wait_strobes(4);
    check_time_cycle("four symbols on");

    // A PPS that agrees with the running time is not a step
    tb_top.u_timing.pps_consistent(5);
    wait_strobes(2);
    tb_top.u_env.check_time_steps();
    expect_irq_bit(IRQ_TIME_STEP, 0, "consistent PPS");
    check_irq_line(IRQ_LOCK, "lock interrupt");
  endtask

  // FRAME-ID WRAP AT A LONG-CP SYMBOL, AND THE PPS THERE
  task automatic time_wrap_pps();
    bit step;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    tb_top.u_env.power_on();

    // Second 63 holds frames 156 to 255; lock about 3 symbols before the wrap
    tb_top.u_env.lock_before(0, 3 * SYM_CYC + 4000, 63);
    wait_strobes(1);

    // PPS of second 64 with its edge exactly at the wrap
    tb_top.u_timing.pps(64, 0, step, cyc_of(0, cyc_now()));
    if (step) tb_fail("testbench saw the wrap PPS as a step");
    if (tb_top.u_timing.strobe_last_sym != 0) tb_fail("no strobe of symbol 0 at the wrap");
    wait_strobes(3);
    check_time_cycle("after the wrap");
    tb_top.u_env.check_time_steps();
    expect_irq_bit(IRQ_TIME_STEP, 0, "PPS at the wrap");
  endtask

  // FORWARD AND BACKWARD STEPS IN MID-SLOT
  task automatic time_step();
    bit step;
    logic [31:0] value;
    int sym;
    /*verilator no_inline_task*/
    watchdog_cycles = 600_000;
    tb_top.u_env.power_on();
    sym = 300 * 14 + 2;
    tb_top.u_env.lock_before(sym, 5000, 3);
    wait_strobes(3);

    // Forward by 10 us in mid-symbol
    tb_top.u_env.wait_now(tadd(air_of(sym_wrap(sym + 2)), 9000));
    tb_top.u_timing.pps_at(tadd(now_tb(), 6144 + 65), 3, step);
    if (!step) tb_fail("forward step not seen by the testbench");
    wait_strobes(3);
    tb_top.u_env.check_time_steps();
    expect_irq_bit(IRQ_TIME_STEP, 1, "forward step");
    check_irq_line(IRQ_TIME_STEP, "step interrupt");
    check_time_cycle("after the forward step");

    // Back by 40 us in mid-symbol
    tb_top.u_env.wait_cycles(7000);
    tb_top.u_timing.pps_at(tadd(now_tb(), P - 24576 + 65), 3, step);
    if (!step) tb_fail("backward step not seen by the testbench");
    wait_strobes(3);
    tb_top.u_env.check_time_steps();
    expect_irq_bit(IRQ_TIME_STEP, 1, "backward step");
    check_time_cycle("after the backward step");
  endtask

  // REGISTER ACCESS HELPERS
  task automatic write_expect_error(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                    logic [3:0] strb = 4'hF);
    bit err;
    /*verilator no_inline_task*/
    tb_top.u_apb.write_err(addr, data, strb, err);
    if (!err)
      tb_fail($sformatf("write 0x%05h strobe %h = %08h ended without PSLVERR", addr, strb, data));
  endtask

  task automatic read_expect_error(logic [APB_ADDR_W-1:0] addr);
    logic [31:0] data;
    bit err;
    /*verilator no_inline_task*/
    tb_top.u_apb.read_err(addr, data, err);
    if (!err) tb_fail($sformatf("read 0x%05h ended without PSLVERR", addr));
  endtask

  task automatic expect_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    /*verilator no_inline_task*/
    tb_top.u_env.reg_read(addr, value);
    if (value !== expected)
      tb_fail($sformatf("%s: 0x%05h reads %08h, expected %08h", what, addr, value, expected));
  endtask

  // Register page with its reset values, in address order
  typedef struct {
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] reset;
  } reg_t;

  function automatic void reset_table(ref reg_t regs[$]);
    /*verilator no_inline_task*/
    regs = {};
    regs.push_back('{A_ID, ID_VALUE});
    regs.push_back('{A_CAR_CFG0, 32'h0908_1000});
    regs.push_back('{A_CAR_CFG1, 32'h0908_1000});
    regs.push_back('{A_WIN_DL_OPEN, 32'd125000});
    regs.push_back('{A_WIN_DL_CLOSE, 32'd40000});
    regs.push_back('{A_WIN_DL_PLAYOUT, 32'd30000});
    regs.push_back('{A_WIN_UL_OPEN, 32'd125000});
    regs.push_back('{A_WIN_UL_CLOSE, 32'd0});
    regs.push_back('{A_WIN_UL_TXWIN, 32'd55000});
    regs.push_back('{A_WIN_UL_GUARD, 32'd2000});
    regs.push_back('{A_SHAPER_RATE, 32'd20000});
    regs.push_back('{A_SHAPER_BUCKET, 32'd18000});
    regs.push_back('{A_ETH_TYPE, 32'h0000_88B5});
    regs.push_back('{A_ETH_MTU, 32'd1500});
    regs.push_back('{A_ETH_DA_LO, 32'h0});
    regs.push_back('{A_ETH_DA_HI, 32'h0});
    regs.push_back('{A_ETH_SA_LO, 32'h0});
    regs.push_back('{A_ETH_SA_HI, 32'h0});
    regs.push_back('{A_BEAM_COMMIT, 32'h0});
    regs.push_back('{A_UL_BEAM_COMMIT, 32'h0});
    regs.push_back('{A_STATUS, 32'h0});
    regs.push_back('{A_IRQ_STATUS, 32'h0});
    regs.push_back('{A_IRQ_ENABLE, 32'h0});
    regs.push_back('{A_TIME_CYCLE, 32'h0});
    regs.push_back('{A_TIME_POS, 32'h0});
  endfunction

  // EVERY REGISTER'S RESET VALUE AND READ/WRITE BEHAVIOUR
  task automatic csr_reset_values();
    reg_t regs[$];
    logic [31:0] value;
    string mismatches;
    /*verilator no_inline_task*/
    watchdog_cycles = 200_000;
    tb_top.u_env.power_on();

    // Reset values, counters and a sample of weight words
    reset_table(regs);
    mismatches = "";
    foreach (regs[i]) begin
      tb_top.u_env.reg_read(regs[i].addr, value);
      if (value !== regs[i].reset)
        mismatches = {
          mismatches,
          $sformatf(" 0x%05h reads %08h, expected %08h;", regs[i].addr, value, regs[i].reset)
        };
    end
    if (mismatches != "") tb_fail({"reset values:", mismatches});
    for (int i = 0; i < NCNT; i++)
      expect_reg(tb_top.u_env.counter_addr(i), 0, "counter after reset");
    for (int d = 0; d < 2; d++)
      for (int k = 0; k < 8; k++)
        expect_reg(tb_top.u_env.beam_addr(d, k % 2, $urandom_range(NBEAM - 1, 0), k), 0,
                   "weight after reset");

    // Read-only words refuse writes and keep their value
    write_expect_error(A_ID, 32'h1234_5678);
    write_expect_error(A_STATUS, 32'hFFFF_FFFF);
    write_expect_error(A_TIME_CYCLE, 32'h1);
    write_expect_error(A_TIME_POS, 32'h1);
    expect_reg(A_ID, ID_VALUE, "ID after a write");
    expect_reg(A_STATUS, 0, "STATUS after a write");

    // CAR_CFG: ignored bits read 0, ant reads 8
    tb_top.u_env.reg_write(A_CAR_CFG1, 32'hE0F0_E000 | tb_top.u_env.car_cfg_word(10, 2, 8, 12));
    expect_reg(A_CAR_CFG1, tb_top.u_env.car_cfg_word(10, 2, 8, 12), "CAR_CFG1 with ignored bits");
    expect_reg(A_STATUS, 0, "accepted CAR_CFG1");
    tb_top.u_env.reg_write(A_CAR_CFG1, 32'h0908_1000);

    // Group words are staged: reads show the active value until the commit word
    tb_top.u_env.reg_write(A_WIN_DL_OPEN, 100000);
    tb_top.u_env.reg_write(A_WIN_DL_CLOSE, 45000);
    expect_reg(A_WIN_DL_OPEN, 125000, "staged WIN_DL_OPEN");
    expect_reg(A_WIN_DL_CLOSE, 40000, "staged WIN_DL_CLOSE");
    tb_top.u_env.reg_write(A_WIN_DL_PLAYOUT, 31000);
    expect_reg(A_WIN_DL_OPEN, 100000, "committed WIN_DL_OPEN");
    expect_reg(A_WIN_DL_CLOSE, 45000, "committed WIN_DL_CLOSE");
    expect_reg(A_WIN_DL_PLAYOUT, 31000, "committed WIN_DL_PLAYOUT");

    tb_top.u_env.reg_write(A_WIN_UL_OPEN, 110000);
    tb_top.u_env.reg_write(A_WIN_UL_CLOSE, 20000);
    tb_top.u_env.reg_write(A_WIN_UL_TXWIN, 30000);
    expect_reg(A_WIN_UL_TXWIN, 55000, "staged WIN_UL_TXWIN");
    tb_top.u_env.reg_write(A_WIN_UL_GUARD, 2000);
    expect_reg(A_WIN_UL_OPEN, 110000, "committed WIN_UL_OPEN");
    expect_reg(A_WIN_UL_CLOSE, 20000, "committed WIN_UL_CLOSE");
    expect_reg(A_WIN_UL_TXWIN, 30000, "committed WIN_UL_TXWIN");
    expect_reg(A_WIN_UL_GUARD, 2000, "committed WIN_UL_GUARD");

    tb_top.u_env.reg_write(A_SHAPER_RATE, 15000);
    expect_reg(A_SHAPER_RATE, 20000, "staged SHAPER_RATE");
    tb_top.u_env.reg_write(A_SHAPER_BUCKET, 9000);
    expect_reg(A_SHAPER_RATE, 15000, "committed SHAPER_RATE");
    expect_reg(A_SHAPER_BUCKET, 9000, "committed SHAPER_BUCKET");

    tb_top.u_env.reg_write(A_ETH_TYPE, 32'hFFFF_1234);
    tb_top.u_env.reg_write(A_ETH_MTU, 32'h6005_2328);
    tb_top.u_env.reg_write(A_ETH_DA_LO, 32'h5e00_0001);
    tb_top.u_env.reg_write(A_ETH_DA_HI, 32'hFFFF_0200);
    tb_top.u_env.reg_write(A_ETH_SA_LO, 32'h5e00_0002);
    expect_reg(A_ETH_TYPE, 32'h0000_88B5, "staged ETH_TYPE");
    expect_reg(A_ETH_DA_LO, 32'h0, "staged ETH_DA_LO");
    tb_top.u_env.reg_write(A_ETH_SA_HI, 32'h0000_0200);
    expect_reg(A_ETH_TYPE, 32'h8000_1234, "committed ETH_TYPE");
    expect_reg(A_ETH_MTU, 32'h6005_2328, "committed ETH_MTU");
    expect_reg(A_ETH_DA_LO, 32'h5e00_0001, "committed ETH_DA_LO");
    expect_reg(A_ETH_DA_HI, 32'h0000_0200, "committed ETH_DA_HI");
    expect_reg(A_ETH_SA_LO, 32'h5e00_0002, "committed ETH_SA_LO");
    expect_reg(A_ETH_SA_HI, 32'h0000_0200, "committed ETH_SA_HI");
    expect_reg(A_STATUS, 0, "accepted groups");

    // IRQ_ENABLE holds the eleven bits, IRQ_STATUS ignores writes of 1 to clear bits
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(A_IRQ_ENABLE, 32'(1 << IRQ_W) - 1, "IRQ_ENABLE");
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing");
    if (tb_top.irq !== 1'b0) tb_fail("o_irq high with no status bit set");
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'h0);

    // Commit registers: the target and the pending bit, a slot past the period refused
    write_expect_error(A_BEAM_COMMIT, 32'd5120);
    write_expect_error(A_UL_BEAM_COMMIT, 32'hFFFF_FFFF);
    expect_reg(A_BEAM_COMMIT, 32'h0, "BEAM_COMMIT after a refused write");
    tb_top.u_env.commit(M_UL, 4321);
    expect_reg(A_UL_BEAM_COMMIT, 32'h8000_0000 | 32'd4321, "UL_BEAM_COMMIT pending");
    expect_reg(A_BEAM_COMMIT, 32'h0, "BEAM_COMMIT unaffected");
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[10:8] != 3'b100)
      tb_fail($sformatf("STATUS %08h with a UL commit pending, unlocked", value));

    // Counters clear on a write of any value
    tb_top.u_env.send_raw(
        encode_frame(
        make_hdr(MSG_DL_U, 1, 0, 0, 0, 0, 1, 0, 0, 1, 9, 0), tb_top.u_env.zero_bytes(28)));
    tb_top.u_env.wait_rx_idle();
    tb_top.u_env.expect_counter(C_NOT_FOR_US, 1, "frame for a disabled carrier");
    tb_top.u_env.expect_counter(C_RX_FRAMES, 1, "received frames");
    tb_top.u_env.reg_write(tb_top.u_env.counter_addr(C_NOT_FOR_US), 32'h1234_5678);
    tb_top.u_env.expect_counter(C_NOT_FOR_US, 0, "cleared counter");
    tb_top.u_env.expect_counter(C_RX_FRAMES, 1, "counter next to a cleared one");
  endtask

  // A configuration write whose outcome, STATUS and IRQ_STATUS are compared with the model. The
  // reason names the rule the write is meant to break, so the test also fails if the model puts
  // the write under another rule.
  task automatic checked_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, int reason,
                               logic [APB_ADDR_W-1:0] check_addr, string what);
    int outcome;
    /*verilator no_inline_task*/
    tb_top.u_tests_csr.cfg_write(addr, data, outcome, what);
    tb_top.u_tests_csr.cfg_compare(what, {addr, check_addr});
    if (outcome != reason)
      tb_fail($sformatf("%s: the model gives reason %0d, the test aims at %0d", what, outcome, reason));
  endtask

  // A rejected write changes no active value
  task automatic reject(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, int reason,
                        logic [APB_ADDR_W-1:0] check_addr, logic [31:0] check_value, string what);
    /*verilator no_inline_task*/
    checked_write(addr, data, reason, check_addr, what);
    expect_reg(check_addr, check_value, {what, ", active value"});
  endtask

  task automatic accept(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, string what);
    /*verilator no_inline_task*/
    checked_write(addr, data, RSN_NONE, addr, what);
  endtask

  // A staged word, which the model must not check
  task automatic stage(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    int outcome;
    /*verilator no_inline_task*/
    tb_top.u_tests_csr.cfg_write(addr, data, outcome, "staged word");
    if (outcome != M_CFG_STAGED)
      tb_fail($sformatf("write of the staged word 0x%05h checked by the model", addr));
  endtask

  // EACH CONFIGURATION REJECT REASON
  task automatic csr_reject();
    logic [31:0] car0;
    /*verilator no_inline_task*/
    watchdog_cycles = 300_000;
    tb_top.u_env.power_on();
    car0 = tb_top.u_env.car_cfg_word(273, 4, 8, 9);

    // RANGE, from every field that has one
    reject(A_CAR_CFG0, tb_top.u_env.car_cfg_word(274, 4, 8, 9), RSN_RANGE, A_CAR_CFG0,
           32'h0908_1000, "prb 274");
    reject(A_CAR_CFG0, tb_top.u_env.car_cfg_word(10, 0, 8, 9), RSN_RANGE, A_CAR_CFG0, 32'h0908_1000,
           "layers 0");
    reject(A_CAR_CFG0, tb_top.u_env.car_cfg_word(10, 5, 8, 9), RSN_RANGE, A_CAR_CFG0, 32'h0908_1000,
           "layers 5");
    reject(A_CAR_CFG0, tb_top.u_env.car_cfg_word(10, 4, 8, 7), RSN_RANGE, A_CAR_CFG0, 32'h0908_1000,
           "mant 7");
    reject(A_CAR_CFG1, tb_top.u_env.car_cfg_word(10, 4, 8, 17), RSN_RANGE, A_CAR_CFG1,
           32'h0908_1000, "mant 17");
    stage(A_ETH_MTU, 32'd1234);
    reject(A_ETH_SA_HI, 32'h0, RSN_RANGE, A_ETH_MTU, 32'd1500, "mtu 1234");
    stage(A_ETH_MTU, 32'd1500);
    stage(A_WIN_DL_OPEN, 32'h0100_0000);
    reject(A_WIN_DL_PLAYOUT, 32'd30000, RSN_RANGE, A_WIN_DL_OPEN, 32'd125000, "window 2^24");
    stage(A_WIN_DL_OPEN, 32'd125000);
    reject(A_WIN_UL_GUARD, 32'h0100_0000, RSN_RANGE, A_WIN_UL_GUARD, 32'd2000, "guard 2^24");
    stage(A_SHAPER_RATE, 32'd0);
    reject(A_SHAPER_BUCKET, 32'd18000, RSN_RANGE, A_SHAPER_RATE, 32'd20000, "rate 0");
    stage(A_SHAPER_RATE, 32'd20000);
    reject(A_SHAPER_BUCKET, 32'd0, RSN_RANGE, A_SHAPER_BUCKET, 32'd18000, "bucket 0");
    reject(A_SHAPER_BUCKET, 32'd65536, RSN_RANGE, A_SHAPER_BUCKET, 32'd18000, "bucket 65,536");

    // ANTENNAS
    reject(A_CAR_CFG0, tb_top.u_env.car_cfg_word(10, 4, 4, 9), RSN_ANTENNAS, A_CAR_CFG0,
           32'h0908_1000, "ant 4");

    // DL_LOAD: both carriers full at width 16 on a 1,500-byte MTU, 1,528,800 bytes a slot
    accept(A_CAR_CFG0, tb_top.u_env.car_cfg_word(273, 4, 8, 16), "carrier 0 at width 16");
    reject(A_CAR_CFG1, tb_top.u_env.car_cfg_word(273, 4, 8, 16), RSN_DL_LOAD, A_CAR_CFG1,
           32'h0908_1000, "both carriers at width 16");
    accept(A_CAR_CFG0, car0, "bring-up carrier");

    // DL_OPEN, and a staged bad word that persists after its rejection
    stage(A_WIN_DL_OPEN, 32'd210000);
    reject(A_WIN_DL_PLAYOUT, 32'd30000, RSN_DL_OPEN, A_WIN_DL_OPEN, 32'd125000, "open 210 us");
    reject(A_WIN_DL_PLAYOUT, 32'd30000, RSN_DL_OPEN, A_WIN_DL_OPEN, 32'd125000,
           "staged open again");
    stage(A_WIN_DL_OPEN, 32'd125000);

    // DL_LATENCY and DL_PLAYOUT
    stage(A_WIN_DL_CLOSE, 32'd35000);
    reject(A_WIN_DL_PLAYOUT, 32'd30000, RSN_DL_LATENCY, A_WIN_DL_CLOSE, 32'd40000,
           "close - playout 5 us");
    stage(A_WIN_DL_CLOSE, 32'd40000);
    reject(A_WIN_DL_PLAYOUT, 32'd12000, RSN_DL_PLAYOUT, A_WIN_DL_PLAYOUT, 32'd30000,
           "playout 12 us");

    // UL_TXWIN
    stage(A_WIN_UL_TXWIN, 32'd64000);
    reject(A_WIN_UL_GUARD, 32'd1000, RSN_UL_TXWIN, A_WIN_UL_TXWIN, 32'd55000, "txwin 64 us");
    stage(A_WIN_UL_TXWIN, 32'd55000);

    // BUCKET, RATE_LOW, RATE_HIGH
    reject(A_SHAPER_BUCKET, 32'd1000, RSN_BUCKET, A_SHAPER_BUCKET, 32'd18000, "bucket 1,000");
    stage(A_SHAPER_RATE, 32'd5000);
    reject(A_SHAPER_BUCKET, 32'd18000, RSN_RATE_LOW, A_SHAPER_RATE, 32'd20000, "rate 5,000");
    stage(A_SHAPER_RATE, 32'd30000);
    reject(A_SHAPER_BUCKET, 32'd18000, RSN_RATE_HIGH, A_SHAPER_RATE, 32'd20000, "rate 30,000");
    stage(A_SHAPER_RATE, 32'd20000);

    // UL_OPEN, from open past the table and from close above open
    stage(A_WIN_UL_OPEN, 32'd500000);
    reject(A_WIN_UL_GUARD, 32'd1000, RSN_UL_OPEN, A_WIN_UL_OPEN, 32'd125000, "UL open 500 us");
    stage(A_WIN_UL_OPEN, 32'd50000);
    stage(A_WIN_UL_CLOSE, 32'd60000);
    reject(A_WIN_UL_GUARD, 32'd1000, RSN_UL_OPEN, A_WIN_UL_CLOSE, 32'd0, "UL close above open");

    // A CAR_CFG that the shaper cannot carry fails RATE_LOW
    stage(A_WIN_UL_OPEN, 32'd125000);
    stage(A_WIN_UL_CLOSE, 32'd0);
    accept(A_WIN_UL_GUARD, 32'd1000, "UL windows back");
    stage(A_SHAPER_RATE, 32'd7200);
    accept(A_SHAPER_BUCKET, 32'd18000, "rate 7,200 for one carrier");
    reject(A_CAR_CFG1, tb_top.u_env.car_cfg_word(273, 4, 8, 9), RSN_RATE_LOW, A_CAR_CFG1,
           32'h0908_1000, "second carrier over the shaper");
    expect_reg(A_CAR_CFG0, car0, "carrier 0 after every rejection");
  endtask

  // THE BRING-UP COMMANDS
  task automatic csr_bringup();
    logic [31:0] value;
    /*verilator no_inline_task*/
    watchdog_cycles = 100_000;
    tb_top.u_env.power_on();
    accept(A_CAR_CFG0, tb_top.u_env.car_cfg_word(273, 4, 8, 9),
           "apb w CAR_CFG[0] prb=273 layers=4 ant=8 mant=9");
    stage(A_WIN_DL_OPEN, 32'd125000);
    stage(A_WIN_DL_CLOSE, 32'd40000);
    accept(A_WIN_DL_PLAYOUT, 32'd30000,
           "apb w WIN_DL open_ns=125000 close_ns=40000 playout_ns=30000");
    stage(A_SHAPER_RATE, 32'd20000);
    accept(A_SHAPER_BUCKET, 32'd18000, "apb w SHAPER rate_mbps=20000 bucket_bytes=18000");
    expect_reg(A_CAR_CFG0, tb_top.u_env.car_cfg_word(273, 4, 8, 9), "CAR_CFG0");
    expect_reg(A_WIN_DL_OPEN, 32'd125000, "WIN_DL_OPEN");
    expect_reg(A_SHAPER_BUCKET, 32'd18000, "SHAPER_BUCKET");
    irq_status(value);
    if (value != 0) tb_fail($sformatf("IRQ_STATUS %08h after the bring-up", value));
  endtask

  // AN ACCESS IN THE FIRST CYCLE AFTER RESET
  task automatic csr_apb_after_reset();
    logic [31:0] data;
    bit err;
    /*verilator no_inline_task*/
    watchdog_cycles = 100_000;
    tb_top.u_env.power_on();
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'h3);
    tb_top.core_reset(24, 1, A_ID);
    if (tb_top.last_reset_read != ID_VALUE)
      tb_fail($sformatf("ID read in the first cycle after reset: %08h", tb_top.last_reset_read));
    expect_reg(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");

    // A write as the first access after a second reset
    @(posedge tb_top.clk);
    tb_top.rst_n <= 1'b0;
    repeat (20) @(posedge tb_top.clk);
    tb_top.rst_n <= 1'b1;
    tb_top.u_apb.access_here(1'b1, A_IRQ_ENABLE, 32'h0000_0155, 4'hF, data, err);
    if (err) tb_fail("write in the first cycle after reset ended with PSLVERR");
    expect_reg(A_IRQ_ENABLE, 32'h0000_0155, "IRQ_ENABLE written right after reset");
  endtask

  // PSTRB, UNMAPPED AND MISALIGNED ADDRESSES
  task automatic csr_apb_errors();
    /*verilator no_inline_task*/
    watchdog_cycles = 100_000;
    tb_top.u_env.power_on();
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'h0000_0003);
    for (int strb = 0; strb < 15; strb++) write_expect_error(A_IRQ_ENABLE, 32'h0000_03FF, 4'(strb));
    write_expect_error(A_CAR_CFG0, tb_top.u_env.car_cfg_word(10, 1, 8, 9), 4'h7);
    write_expect_error(tb_top.u_env.beam_addr(M_DL, 0, 5, 1), 32'h1111_2222, 4'hE);
    expect_reg(A_IRQ_ENABLE, 32'h0000_0003, "IRQ_ENABLE after partial-strobe writes");
    expect_reg(A_CAR_CFG0, 32'h0908_1000, "CAR_CFG0 after a partial-strobe write");
    expect_reg(tb_top.u_env.beam_addr(M_DL, 0, 5, 1), 32'h0, "weight after a partial-strobe write");

    foreach (unmapped[i]) begin
      read_expect_error(unmapped[i]);
      write_expect_error(unmapped[i], 32'hFFFF_FFFF);
    end
    read_expect_error(A_CAR_CFG0 + 1);
    write_expect_error(A_IRQ_ENABLE + 2, 32'hFFFF_FFFF);
    read_expect_error(tb_top.u_env.beam_addr(M_UL, 1, 7, 3) + 1);
    expect_reg(A_IRQ_ENABLE, 32'h0000_0003, "IRQ_ENABLE after unmapped writes");
    expect_reg(A_STATUS, 0, "STATUS after address errors");
  endtask

  logic [APB_ADDR_W-1:0] unmapped[$] = '{
      18'h20004,
      18'h2000C,
      18'h20018,
      18'h2002C,
      18'h20048,
      18'h2006C,
      18'h20088,
      18'h2009C,
      18'h200A8,
      18'h203FC,
      18'h20600,
      18'h21000,
      18'h30000,
      18'h3FFFC
  };

  // WEIGHT WRITE AND SECOND COMMIT WHILE A COMMIT IS PENDING
  task automatic csr_commit_pending();
    logic [31:0] value;
    int slot;
    int first;
    /*verilator no_inline_task*/
    watchdog_cycles = 900_000;
    tb_top.u_env.power_on();
    tb_top.u_env.cfg_carrier(0, 2, 1, 9);
    first = 150 * 14;
    tb_top.u_env.weight_row_random(M_DL, 0, 33);
    tb_top.u_env.commit(M_DL, 150);
    tb_top.u_env.reg_read(A_STATUS, value);
    if (!value[9]) tb_fail("STATUS.dl_pending clear after a commit");

    // Refused while pending: weight write and a second commit; reads and the other direction go on
    tb_top.u_env.weight_write(M_DL, 0, 34, 0, 32'h0100_0100);
    tb_top.u_env.expect_reason(RSN_COMMIT_PENDING, "weight write while pending");
    expect_irq_bit(IRQ_COMMIT_ERR, 1, "weight write while pending");
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << IRQ_COMMIT_ERR);
    tb_top.u_env.commit(M_DL, 151, 1);
    tb_top.u_env.expect_reason(RSN_COMMIT_PENDING, "second commit while pending");
    expect_irq_bit(IRQ_COMMIT_ERR, 1, "second commit while pending");
    expect_reg(A_BEAM_COMMIT, 32'h8000_0000 | 32'd150, "BEAM_COMMIT keeps its target");
    expect_reg(tb_top.u_env.beam_addr(M_DL, 0, 34, 0), 32'h0, "weight read while pending");
    tb_top.u_env.weight_row_random(M_UL, 1, 34);

    // The commit applies at play-out of slot 150; one aimed at a passed slot applies late
    tb_top.u_env.lock_before(first, 60000);
    tb_top.u_env.wait_now(tadd(air_of(first), 1000));
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[9] || !value[8])
      tb_fail($sformatf("STATUS %08h after the commit's slot started", value));
    expect_irq_bit(IRQ_DL_LATE_COMMIT, 0, "commit on time");
    tb_top.u_env.weight_write(M_DL, 0, 34, 0, 32'h0100_0100);
    tb_top.u_env.commit(M_DL, 150);
    tb_top.u_env.wait_now(tadd(air_of(first + 14), 1000));
    if (tb_top.u_timing.dl_boundary_result[$] != M_COMMIT_LATE)
      tb_fail("model did not apply it late");
    expect_irq_bit(IRQ_DL_LATE_COMMIT, 1, "commit aimed at a passed slot");
    tb_top.u_env.reg_read(A_STATUS, value);
    if (value[9]) tb_fail("late commit still pending a slot later");
  endtask

endmodule
