`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_csr;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int RANDOM_WRITES = 2000;  // checked writes of the unlocked part
  localparam int PENDING_WRITES = 48;  // CAR_CFG writes of the locked part
  localparam int REASON_MIN = 8;  // hits each reason code needs in the unlocked part
  localparam int BOUNDARY_GUARD = 40;  // cycles after a slot boundary kept free of accesses
  localparam int BATCH_CYCLES = 400;  // longest run of accesses checked against one slot
  localparam logic [31:0] MODEL_IRQ_MASK = (32'(1) << IRQ_CFG_REJECT) |
      (32'(1) << IRQ_COMMIT_ERR) | (32'(1) << IRQ_CAR_PENDING);

  logic [APB_ADDR_W-1:0] cfg_words[$] = '{
      A_CAR_CFG0,
      A_CAR_CFG1,
      A_WIN_DL_OPEN,
      A_WIN_DL_CLOSE,
      A_WIN_DL_PLAYOUT,
      A_WIN_UL_OPEN,
      A_WIN_UL_CLOSE,
      A_WIN_UL_TXWIN,
      A_WIN_UL_GUARD,
      A_SHAPER_RATE,
      A_SHAPER_BUCKET,
      A_ETH_TYPE,
      A_ETH_MTU,
      A_ETH_DA_LO,
      A_ETH_DA_HI,
      A_ETH_SA_LO,
      A_ETH_SA_HI
  };

  // Access lengths against the table; the tests that set check_lengths report them at their end
  bit check_lengths;
  int length_errors[string];

  // Accesses made and the longest of each kind
  int accesses;
  int longest_weight;
  int longest_any;

  // ACCESS LENGTH
  // Access-phase cycles, PREADY cycle included, from the register map's "Access" table
  function automatic void access_limits(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                        input bit err, output int low, output int high);
    /*verilator no_inline_task*/
    low  = 3;
    high = 3;
    if (err) return;
    if (addr < A_REG) begin
      low  = 6;
      high = 13;
    end else if (!write) begin
      if (addr == A_TIME_POS) begin
        low  = 7;
        high = 7;
      end
    end else if (addr == A_CAR_CFG0 || addr == A_CAR_CFG1 || addr == A_SHAPER_BUCKET ||
                 addr == A_ETH_SA_HI) begin
      high = 26;
    end else if (addr == A_WIN_DL_PLAYOUT || addr == A_WIN_UL_GUARD) begin
      high = 30;
    end else if (addr == A_WIN_DL_OPEN || addr == A_WIN_DL_CLOSE || addr == A_WIN_UL_OPEN ||
                 addr == A_WIN_UL_CLOSE || addr == A_WIN_UL_TXWIN || addr == A_SHAPER_RATE) begin
      low  = 9;
      high = 9;
    end
  endfunction

  task automatic report_lengths();
    int total;
    /*verilator no_inline_task*/
    total = 0;
    foreach (length_errors[text]) total += length_errors[text];
    if (total != 0)
      tb_fail($sformatf(
              "%0d accesses of %0d kinds outside their length in the register map", total,
              length_errors.num()));
  endtask

  // One APB access, with its length checked against its row of the table
  task automatic timed(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                       output logic [31:0] rdata, output bit err);
    int length;
    int low;
    int high;
    /*verilator no_inline_task*/
    tb_top.u_apb.access(write, addr, wdata, 4'hF, rdata, err);
    length = tb_top.u_apb.last_wait + 1;
    access_limits(write, addr, err, low, high);
    if (check_lengths && (length < low || length > high)) begin
      string text;
      text = $sformatf(
          "%s 0x%05h (PSLVERR %0d) took %0d access cycles, the register map allows %0d to %0d",
          write ? "write" : "read",
          addr,
          err,
          length,
          low,
          high
      );
      if (!length_errors.exists(text)) tb_info(text);
      length_errors[text]++;
    end
    accesses++;
    if (length > longest_any) longest_any = length;
    if (addr < A_REG && length > longest_weight) longest_weight = length;
  endtask

  task automatic timed_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    /*verilator no_inline_task*/
    timed(1'b0, addr, '0, data, err);
    if (err) tb_fail($sformatf("read 0x%05h ended with PSLVERR", addr));
  endtask

  task automatic timed_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    /*verilator no_inline_task*/
    timed(1'b1, addr, data, rdata, err);
    if (err) tb_fail($sformatf("write 0x%05h = %08h ended with PSLVERR", addr, data));
  endtask

  // TIME BASE SLOT
  function automatic int slot_at_cyc(longint cyc);
    /*verilator no_inline_task*/
    if (!tb_locked) return 0;
    return int'(longint'(now_at(cyc)) / SLOT_CYC);
  endfunction

  // Keeps the next accesses clear of a slot boundary, where the testbench's time may differ from
  // the block's by a cycle
  task automatic avoid_boundary();
    longint offset;
    /*verilator no_inline_task*/
    if (!tb_locked) return;
    offset = longint'(now_tb()) % SLOT_CYC;
    if (offset < BOUNDARY_GUARD) tb_top.u_env.wait_cycles(BOUNDARY_GUARD - offset);
    else if (offset > SLOT_CYC - BATCH_CYCLES)
      tb_top.u_env.wait_cycles(SLOT_CYC - offset + BOUNDARY_GUARD);
  endtask

  // A time step cuts a radio TX packet in progress, which the PHY model would then time against
  // the new time, so steps are taken only between play-outs.
  task automatic wait_quiet();
    longint start;
    longint since;
    longint until_next;
    int sym;
    /*verilator no_inline_task*/
    forever begin
      sym = sym_at(longint'(now_tb()));
      since = P;
      until_next = P;
      for (int k = -1; k <= 2; k++) begin
        start = tdiff(tadd(air_of(sym_wrap(sym + k)), P - dl_playout_cyc()), now_tb());
        if (start <= 0 && -start < since) since = -start;
        if (start > 0 && start < until_next) until_next = start;
      end
      if (play_list.size() == 0 && since > 1500 && until_next > 400) return;
      tb_top.u_env.wait_cycles(300);
    end
  endtask

  // MODEL-CHECKED CONFIGURATION ACCESS
  // A configuration word write; PSLVERR must match the model's refusal
  task automatic cfg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           output int outcome, input string what);
    logic [31:0] rdata;
    bit err;
    /*verilator no_inline_task*/
    timed(1'b1, addr, data, rdata, err);
    outcome = gfh_dpi_cfg_write(int'(addr), data, int'(tb_locked), slot_at_cyc(cyc_now() - 1));
    if (err != (outcome == int'(RSN_CAR_PENDING)))
      tb_fail($sformatf(
              "%s: write 0x%05h = %08h PSLVERR %0d, model outcome %0d", what, addr, data, err, outcome
              ));
  endtask

  // STATUS, the model's IRQ_STATUS bits (then cleared) and the read-back of some words
  task automatic cfg_compare(string what, logic [APB_ADDR_W-1:0] readback[$]);
    logic [31:0] value;
    logic [31:0] expected;
    logic [31:0] irq;
    /*verilator no_inline_task*/
    timed_read(A_STATUS, value);
    if (tb_locked) gfh_dpi_cfg_slot(slot_at_cyc(cyc_now() - 1));
    expected = gfh_dpi_cfg_status();
    if (value[7:0] != expected[7:0] || value[STATUS_LOCKED_BIT] != tb_locked ||
        value[12:11] != expected[12:11])
      tb_fail($sformatf(
              "%s: STATUS %08h, model reason %0d, car_pending %02b, locked %0d",
              what,
              value,
              expected[7:0],
              expected[12:11],
              tb_locked
              ));

    timed_read(A_IRQ_STATUS, irq);
    expected = gfh_dpi_cfg_irq();
    if ((irq & MODEL_IRQ_MASK) != (expected & MODEL_IRQ_MASK))
      tb_fail($sformatf(
              "%s: IRQ_STATUS %08h, model bits %08h", what, irq & MODEL_IRQ_MASK, expected));
    if ((irq & MODEL_IRQ_MASK) != 0) begin
      timed_write(A_IRQ_STATUS, irq & MODEL_IRQ_MASK);
      gfh_dpi_cfg_irq_clear(irq & MODEL_IRQ_MASK);
    end

    foreach (readback[i]) begin
      timed_read(readback[i], value);
      expected = gfh_dpi_cfg_read(int'(readback[i]));
      if (value !== expected)
        tb_fail($sformatf(
                "%s: 0x%05h reads %08h, model active value %08h", what, readback[i], value, expected));
    end
  endtask

  function automatic logic [APB_ADDR_W-1:0] car_addr(int c);
    /*verilator no_inline_task*/
    return c == 0 ? A_CAR_CFG0 : A_CAR_CFG1;
  endfunction

  // Testbench mirror and transaction model follow an accepted CAR_CFG write of slot slot_w
  function automatic void follow_carrier(int c, logic [31:0] word, int slot_w);
    car_t value;
    /*verilator no_inline_task*/
    value = '{prb: int'(word[8:0]), layers: int'(word[12:10]), width: int'(word[28:24])};
    if (tb_locked) begin
      car_old[c] = car_at(c, slot_w);
      car_new[c] = value;
      car_eff[c] = (slot_w + 2) % SLOT_PER_PERIOD;
      car_pending[c] = 1;
      gfh_dpi_cfg_carrier(c, value.prb, value.layers, value.width, car_eff[c]);
    end else begin
      car_new[c] = value;
      car_old[c] = value;
      car_pending[c] = 0;
      gfh_dpi_cfg_carrier(c, value.prb, value.layers, value.width, -1);
    end
  endfunction

  // A CAR_CFG write compared in full; returns the model's outcome
  task automatic car_write(input int c, input logic [31:0] word, output int outcome,
                           input string what);
    int slot_w;
    /*verilator no_inline_task*/
    avoid_boundary();
    cfg_write(car_addr(c), word, outcome, what);
    slot_w = slot_at_cyc(cyc_now() - 1);
    if (outcome == int'(RSN_NONE)) follow_carrier(c, word, slot_w);
    cfg_compare(what, {A_CAR_CFG0, A_CAR_CFG1});
  endtask

  // A group written through the model, expected to be accepted
  task automatic cfg_group(logic [APB_ADDR_W-1:0] addr[$], logic [31:0] data[$], string what);
    int outcome;
    /*verilator no_inline_task*/
    foreach (addr[i]) begin
      cfg_write(addr[i], data[i], outcome, what);
      if (i + 1 < addr.size() && outcome != M_CFG_STAGED)
        tb_fail($sformatf("%s: model outcome %0d for a staged word", what, outcome));
    end
    if (outcome != int'(RSN_NONE)) tb_fail($sformatf("%s: model rejects it with %0d", what, outcome));
    cfg_compare(what, addr);
  endtask

  // Bring-up windows, shaper and Ethernet group, with the mirror and the model following
  task automatic cfg_known(bit both_carriers_off = 1);
    int outcome;
    /*verilator no_inline_task*/
    if (both_carriers_off) begin
      for (int c = 0; c < NCARRIER; c++) begin
        car_write(c, tb_top.u_env.car_cfg_word(0, 4, 8, 9), outcome, "carrier off");
        if (outcome != int'(RSN_NONE)) tb_fail("disabling a carrier was not accepted");
      end
    end
    cfg_group({A_WIN_DL_OPEN, A_WIN_DL_CLOSE, A_WIN_DL_PLAYOUT}, {32'd125000, 32'd40000, 32'd30000},
              "WIN_DL");
    cfg_group({A_WIN_UL_OPEN, A_WIN_UL_CLOSE, A_WIN_UL_TXWIN, A_WIN_UL_GUARD},
              {32'd125000, 32'd40000, 32'd55000, 32'd2000}, "WIN_UL");
    cfg_group({A_SHAPER_RATE, A_SHAPER_BUCKET}, {32'd20000, 32'd18000}, "SHAPER");
    cfg_group({A_ETH_TYPE, A_ETH_MTU, A_ETH_DA_LO, A_ETH_DA_HI, A_ETH_SA_LO, A_ETH_SA_HI},
              {32'h88B5, 32'd1500, 32'h5e00_0001, 32'h0200, 32'h5e00_0002, 32'h0200}, "ETH");
    mirror_reset_groups();
    ul_close_ns = 40000;
    dst_mac = 64'h0200_5e00_0001;
    src_mac = 64'h0200_5e00_0002;
    model_cfg_windows();
    model_cfg_eth();
  endtask

  // STIMULUS NEAR THE LIMITS
  // Values last written to each word, staged or not
  logic [31:0] written[logic [APB_ADDR_W-1:0]];

  function automatic longint ns_for(longint cycles);
    /*verilator no_inline_task*/
    if (cycles < 0) return 0;
    return (cycles * 625 + 383) / 384;  // least ns whose cycles reach the count
  endfunction

  function automatic logic [31:0] near(longint value, int spread = 3);
    longint v;
    /*verilator no_inline_task*/
    v = value + longint'($urandom_range(2 * spread, 0)) - spread;
    return v < 0 ? 32'h0 : 32'(v);
  endfunction

  function automatic bit chance(int percent);
    /*verilator no_inline_task*/
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [31:0] range_fault();
    logic [31:0] faults[$] = '{32'h00FF_FFFF, 32'h0100_0000, 32'h0100_0001, 32'hFFFF_FFFF};
    /*verilator no_inline_task*/
    return faults[$urandom_range(faults.size() - 1, 0)];
  endfunction

  function automatic int active_prb_sum();
    /*verilator no_inline_task*/
    return int'(gfh_dpi_cfg_read(A_CAR_CFG0) & 32'h1FF) + int'(gfh_dpi_cfg_read(A_CAR_CFG1) & 32'h1FF);
  endfunction

  // PRB count next to a value at which the model's outcome of the write changes
  function automatic int prb_near_edge(int c, logic [31:0] word);
    int edges[$];
    int previous;
    int outcome;
    int prb;
    /*verilator no_inline_task*/
    word[8:0] = 0;
    previous = gfh_dpi_cfg_try(int'(car_addr(c)), word, 0, 0);
    for (int p = 1; p <= NPRB_MAX; p++) begin
      word[8:0] = 9'(p);
      outcome   = gfh_dpi_cfg_try(int'(car_addr(c)), word, 0, 0);
      if (outcome != previous) edges.push_back(p);
      previous = outcome;
    end
    if (edges.size() == 0) return $urandom_range(NPRB_MAX, 1);
    prb = edges[$urandom_range(edges.size() - 1, 0)] + $urandom_range(2, 0) - 2;
    return prb < 0 ? 0 : prb;
  endfunction

  function automatic logic [31:0] car_value(int c);
    int prb;
    int layers;
    int ant;
    int mant;
    logic [31:0] word;
    int pick;
    int bad_layers[$] = '{0, 5, 6, 7};
    int bad_mant[$] = '{0, 7, 17, 31};
    int bad_ant[$] = '{0, 4, 7, 9, 15};
    /*verilator no_inline_task*/
    layers = chance(60) ? 4 : $urandom_range(4, 1);
    mant = chance(25) ? 16 : chance(30) ? $urandom_range(15, 13) : $urandom_range(16, 8);
    ant = 8;
    prb = $urandom_range(NPRB_MAX, 1);
    pick = $urandom_range(99, 0);
    if (pick < 4) prb = $urandom_range(2, 0) == 0 ? 511 : 274 + $urandom_range(1, 0);
    else if (pick < 7) layers = bad_layers[$urandom_range(3, 0)];
    else if (pick < 10) mant = bad_mant[$urandom_range(3, 0)];
    else if (pick < 14) ant = bad_ant[$urandom_range(4, 0)];
    else if (pick < 16) begin
      ant = bad_ant[$urandom_range(4, 0)];
      prb = 274;
    end

    // Full carriers at the widest formats reach the load limit
    if (pick >= 16 && pick < 30) begin
      layers = 4;
      mant = chance(75) ? 16 : 15;
    end

    word = tb_top.u_env.car_cfg_word(prb, layers, ant, mant);
    if (pick >= 16 && pick < 30) begin
      word[8:0] = 9'(chance(70) ? prb_near_edge(c, word) : NPRB_MAX);
    end else if (pick >= 16) begin
      pick = $urandom_range(99, 0);
      if (pick < 12) prb = 0;
      else if (pick < 26) prb = chance(50) ? 1 : NPRB_MAX - $urandom_range(1, 0);
      else if (pick < 75) prb = prb_near_edge(c, word);
      word[8:0] = 9'(prb);
    end
    if (chance(20)) word |= $urandom() & ~32'h1F0F_1DFF;
    return word;
  endfunction

  // One write of a group's word through the model, staged or checked
  task automatic group_word(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                            output int outcome);
    /*verilator no_inline_task*/
    cfg_write(addr, data, outcome, "random");
    written[addr] = data;
  endtask

  // Writes a random subset of a group's staged words and then, mostly, its commit word
  task automatic random_group(input int group, output int outcome, output bit committed);
    logic [31:0] value;
    logic [APB_ADDR_W-1:0] words[$];
    int load;
    int frame_max;
    longint cycles;
    /*verilator no_inline_task*/
    outcome   = M_CFG_STAGED;
    committed = chance(95);
    case (group)
      0, 1: begin
        group_word(car_addr(group), car_value(group), outcome);
        committed = 1;
        words = {A_CAR_CFG0, A_CAR_CFG1};
      end

      2: begin
        // WIN_DL: open against the ring, close - playout, playout against the beats
        words = {A_WIN_DL_OPEN, A_WIN_DL_CLOSE, A_WIN_DL_PLAYOUT};
        value = chance(60) ? near(209064) : chance(80) ? $urandom_range(209000, 40000) :
            range_fault();
        if (chance(60)) group_word(A_WIN_DL_OPEN, value, outcome);
        if (chance(50)) value = near(ns_for(3136 + 24 * active_prb_sum()));
        else if (chance(90)) value = $urandom_range(45000, ns_for(3136 + 24 * active_prb_sum()));
        else value = range_fault();
        cycles = longint'(ns2cyc(value < 32'h0100_0000 ? value : 0));
        if (chance(70)) begin
          logic [31:0] close;
          close = chance(60) ? near(ns_for(cycles + 4915)) : chance(85) ? 32'(longint'(value) +
              $urandom_range(60000, 0)) : range_fault();
          group_word(A_WIN_DL_CLOSE, close, outcome);
        end
        if (committed) group_word(A_WIN_DL_PLAYOUT, value, outcome);
      end

      3: begin
        // WIN_UL: open against the table, close against open, txwin + guard
        logic [31:0] open;
        logic [31:0] txwin;
        words = {A_WIN_UL_OPEN, A_WIN_UL_CLOSE, A_WIN_UL_TXWIN, A_WIN_UL_GUARD};
        open  = chance(50) ? near(UL_OPEN_MAX_NS) : chance(85) ? $urandom_range(UL_OPEN_MAX_NS, 0) :
            range_fault();
        if (chance(60)) group_word(A_WIN_UL_OPEN, open, outcome);
        if (chance(60)) begin
          value = chance(50) ? near(written[A_WIN_UL_OPEN]) : chance(85) ?
              $urandom_range(written[A_WIN_UL_OPEN] < 32'h0100_0000 ? written[A_WIN_UL_OPEN] : 0, 0) :
              range_fault();
          group_word(A_WIN_UL_CLOSE, value, outcome);
        end
        txwin = chance(90) ? $urandom_range(64688, 0) : range_fault();
        if (chance(60)) group_word(A_WIN_UL_TXWIN, txwin, outcome);
        txwin = written[A_WIN_UL_TXWIN];
        cycles = 39744 - longint'(ns2cyc(txwin < 32'h0100_0000 ? txwin : 0));
        value = chance(60) ? near(ns_for(cycles)) : chance(90) ? $urandom_range(5000, 0) :
            range_fault();
        if (committed) group_word(A_WIN_UL_GUARD, value, outcome);
      end

      4: begin
        // SHAPER: rate against the load and the port, bucket against the largest frame
        logic [31:0] special[$] = '{0, 1, 25000, 25001, 65535, 65536, 32'hFFFF_FFFF};
        words = {A_SHAPER_RATE, A_SHAPER_BUCKET};
        gfh_dpi_cfg_load(load, frame_max);
        if (chance(65)) begin
          value = chance(45) ? near((2 * longint'(load) + 124) / 125) : chance(35) ? near(
              25000, 2) : chance(40) ? special[$urandom_range(special.size() - 1, 0)] :
              $urandom_range(25000, 1);
          group_word(A_SHAPER_RATE, value, outcome);
        end
        // The bound is the largest frame in whole beats, so both it and the frame length are tried
        value = chance(30) ? near(8 * ((longint'(frame_max) + 7) / 8)) : chance(20) ?
            near(frame_max) : chance(25) ? special[$urandom_range(special.size() - 1, 0)] :
            $urandom_range(65535, frame_max);
        if (committed) group_word(A_SHAPER_BUCKET, value, outcome);
      end

      default: begin
        // ETH: the tag and the MTU change the load and the largest frame
        logic [31:0] mtu_values[$] = '{0, 1499, 1501, 8999, 9001, 65535};
        words = {A_ETH_TYPE, A_ETH_MTU, A_ETH_DA_LO, A_ETH_DA_HI, A_ETH_SA_LO, A_ETH_SA_HI};
        if (chance(70)) group_word(A_ETH_TYPE, $urandom(), outcome);
        if (chance(70)) begin
          value = chance(45) ? 1500 : chance(80) ? 9000 :
              mtu_values[$urandom_range(mtu_values.size() - 1, 0)];
          group_word(A_ETH_MTU, {16'($urandom()), value[15:0]}, outcome);
        end
        if (chance(30)) group_word(A_ETH_DA_LO, $urandom(), outcome);
        if (chance(30)) group_word(A_ETH_DA_HI, $urandom(), outcome);
        if (chance(30)) group_word(A_ETH_SA_LO, $urandom(), outcome);
        if (committed) group_word(A_ETH_SA_HI, $urandom(), outcome);
      end
    endcase
    if (!committed) outcome = M_CFG_STAGED;
    cfg_compare(committed ? "random commit" : "random staged words", words);
  endtask

  // Random drift keeps the shaper and windows close to the active load, which holds the carriers
  // small, so the walk is sent back now and then to a roomy configuration with one full carrier at
  // width 16.
  task automatic roomy(ref int reasons[16], ref int checked);
    int outcome;
    int c;
    /*verilator no_inline_task*/
    group_word(A_SHAPER_RATE, 25000, outcome);
    group_word(A_SHAPER_BUCKET, 65535, outcome);
    reasons[outcome]++;
    cfg_compare("roomy shaper", {A_SHAPER_RATE, A_SHAPER_BUCKET});
    group_word(A_WIN_DL_OPEN, 100000, outcome);
    group_word(A_WIN_DL_CLOSE, 70000, outcome);
    group_word(A_WIN_DL_PLAYOUT, 40000, outcome);
    reasons[outcome]++;
    cfg_compare("roomy DL windows", {A_WIN_DL_OPEN, A_WIN_DL_CLOSE, A_WIN_DL_PLAYOUT});
    group_word(A_ETH_MTU, chance(20) ? 9000 : 1500, outcome);
    group_word(A_ETH_SA_HI, $urandom(), outcome);
    reasons[outcome]++;
    cfg_compare("roomy Ethernet group", {A_ETH_TYPE, A_ETH_MTU, A_ETH_SA_HI});
    c = $urandom_range(1, 0);
    group_word(car_addr(c), tb_top.u_env.car_cfg_word(NPRB_MAX, 4, 8, 16), outcome);
    reasons[outcome]++;
    cfg_compare("full carrier at width 16", {A_CAR_CFG0, A_CAR_CFG1});
    checked += 4;

    // The other carrier next to the load limit
    if (chance(60)) begin
      logic [31:0] word;
      word = tb_top.u_env.car_cfg_word(0, 4, 8, 16);
      word[8:0] = 9'(prb_near_edge(1 - c, word));
      group_word(car_addr(1 - c), word, outcome);
      reasons[outcome]++;
      cfg_compare("second carrier near the load limit", {A_CAR_CFG0, A_CAR_CFG1});
      checked++;
    end
  endtask

  // RANDOM CONFIGURATION WRITES NEAR EVERY LIMIT
  task automatic csr_random();
    int reasons[16];
    int outcome;
    bit committed;
    int checked;
    int staged_only;
    int refused;
    int accepted_locked;
    int edge_moves;
    int steps;
    int last_c;
    string tally;
    /*verilator no_inline_task*/
    watchdog_cycles = 3_000_000;
    check_lengths = 1;
    tb_top.u_env.power_on();
    foreach (cfg_words[i]) written[cfg_words[i]] = gfh_dpi_cfg_read(int'(cfg_words[i]));

    // Unlocked: every group and commit word, both carriers
    checked = 0;
    staged_only = 0;
    while (checked < RANDOM_WRITES) begin
      if (chance(4)) roomy(reasons, checked);
      random_group($urandom_range(5, 0), outcome, committed);
      if (!committed) staged_only++;
      else begin
        checked++;
        reasons[outcome]++;
      end
      if (checked % 200 == 0 && committed) cfg_compare("every word", cfg_words);
    end
    tally = "";
    for (int r = 0; r <= int'(RSN_UL_OPEN); r++) tally = {tally, $sformatf(" %0d:%0d", r, reasons[r])};
    tb_info($sformatf(
            "%0d checked writes, %0d groups left staged, outcomes by reason:%s",
            checked,
            staged_only,
            tally
            ));
    for (int r = 0; r <= int'(RSN_UL_OPEN); r++) begin
      if (r == 4) continue;
      if (reasons[r] < REASON_MIN)
        tb_fail($sformatf("reason %0d was reached %0d times, fewer than %0d", r, reasons[r], REASON_MIN));
    end

    // Locked: carrier changes pending across boundaries and forward steps
    cfg_known();
    for (int c = 0; c < NCARRIER; c++) begin
      car_write(c, tb_top.u_env.car_cfg_word(4, 2, 8, 9), outcome, "small carrier");
      if (outcome != int'(RSN_NONE)) tb_fail("small carrier not accepted");
    end
    tb_top.u_env.lock_before(777 * 14 + 3, 20000);
    refused = 0;
    accepted_locked = 0;
    edge_moves = 0;
    steps = 0;
    last_c = 0;
    for (int i = 0; i < PENDING_WRITES; i++) begin
      int c;
      logic [31:0] word;
      int pick;
      c = chance(60) ? last_c : 1 - last_c;
      word = tb_top.u_env.car_cfg_word($urandom_range(12, 1), $urandom_range(4, 1), 8,
                                       $urandom_range(16, 8));
      pick = $urandom_range(99, 0);
      if (pick < 8) word[8:0] = 9'd274;
      else if (pick < 12) word[19:16] = 4'd4;
      else if (pick < 20) word[8:0] = 9'd0;
      car_write(c, word, outcome, $sformatf("locked CAR_CFG%0d write %0d", c, i));
      if (outcome == int'(RSN_CAR_PENDING)) refused++;
      if (outcome == int'(RSN_NONE)) accepted_locked++;
      last_c = c;

      // Next write: soon, next to the boundary that ends a pending change, or after a step
      pick = $urandom_range(99, 0);
      if (pick < 35) begin
        tb_top.u_env.wait_cycles($urandom_range(3000, 50));
      end else if (pick < 65) begin
        int pending_c;
        logic [31:0] status;
        gfh_dpi_cfg_slot(slot_at_cyc(cyc_now()));
        status = gfh_dpi_cfg_status();
        pending_c = status[STATUS_CAR_PENDING_LSB+c] ? c : 1 - c;
        if (status[STATUS_CAR_PENDING_LSB+pending_c]) begin
          longint boundary;
          longint target;
          // the change of slot s_w ends at the boundary into s_w + 3
          boundary = longint'(car_eff[pending_c] + 1) * SLOT_CYC;
          target = boundary + (chance(50) ? -longint'($urandom_range(1500, 500)) :
                               longint'($urandom_range(1500, 60)));
          if (tdiff(target, now_tb()) > 6000) begin
            bit step;
            wait_quiet();
            tb_top.u_timing.pps_at(pmod(target - 1400), 0, step);
            steps++;
          end
          if (tdiff(target, now_tb()) > 0) tb_top.u_env.wait_now(pmod(target));
          edge_moves++;
          last_c = pending_c;
        end
      end else if (pick < 92) begin
        bit step;
        wait_quiet();
        tb_top.u_timing.pps_at(tadd(now_tb(), 2000 + $urandom_range(3 * SLOT_CYC - 2000, 0)), 0,
                               step);
        steps++;
      end else begin
        tb_top.u_env.wait_cycles($urandom_range(60000, 20000));
      end
    end
    tb_info($sformatf(
            "locked: %0d CAR_CFG writes, %0d refused as pending, %0d accepted, %0d moves to a clearing boundary, %0d steps",
            PENDING_WRITES,
            refused,
            accepted_locked,
            edge_moves,
            steps
            ));
    if (refused < 5 || accepted_locked < 5 || edge_moves < 5)
      tb_fail("the locked part reached too few pending cases");
    tb_info($sformatf("%0d accesses, the longest %0d cycles", accesses, longest_any));
    report_lengths();
  endtask

  // A CAR_CFG WRITE WHILE THAT CARRIER'S CHANGE IS PENDING
  task automatic csr_car_pending();
    int outcome;
    int slot_w;
    longint boundary;
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] value;
    bit step;
    /*verilator no_inline_task*/
    watchdog_cycles = 400_000;
    tb_top.u_env.power_on();
    cfg_known(0);
    first  = tb_top.u_env.car_cfg_word(8, 2, 8, 10);
    second = tb_top.u_env.car_cfg_word(12, 4, 8, 11);

    // Unlocked writes apply at once and are never pending
    car_write(0, tb_top.u_env.car_cfg_word(8, 2, 8, 9), outcome, "unlocked CAR_CFG0");
    car_write(0, tb_top.u_env.car_cfg_word(8, 2, 8, 9), outcome, "unlocked CAR_CFG0 again");
    if (outcome != int'(RSN_NONE)) tb_fail("an unlocked CAR_CFG write was refused");

    // Lock at the end of slot 700 so that the first change is written in slot 701
    tb_top.u_env.lock_before(701 * 14, 1500);
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'hFFFF_FFFF);
    car_write(0, first, outcome, "first change");
    if (outcome != int'(RSN_NONE)) tb_fail("first change not accepted");
    slot_w = car_eff[0] - 2;
    if (slot_w != 701) tb_fail($sformatf("first change written in slot %0d, not 701", slot_w));

    // Refused while pending, checked or not, and nothing changes
    car_write(0, second, outcome, "second change while pending");
    if (outcome != int'(RSN_CAR_PENDING)) tb_fail("second change not refused by the model");
    car_write(0, tb_top.u_env.car_cfg_word(300, 0, 4, 3), outcome, "bad change while pending");
    if (outcome != int'(RSN_CAR_PENDING)) tb_fail("bad change checked while pending");
    tb_top.u_env.reg_read(A_CAR_CFG0, value);
    if (value != first) tb_fail($sformatf("CAR_CFG0 %08h after refused writes", value));

    // The interrupt line follows CAR_PENDING
    car_write(0, second, outcome, "refusal for the interrupt");
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_CAR_PENDING);
    repeat (2) @(posedge tb_top.clk);
    if (tb_top.irq !== 1'b0) tb_fail("o_irq high after CAR_PENDING was cleared");
    cfg_write(A_CAR_CFG0, second, outcome, "refusal with the interrupt enabled");
    repeat (2) @(posedge tb_top.clk);
    if (tb_top.irq !== 1'b1) tb_fail("o_irq low with CAR_PENDING set and enabled");
    cfg_compare("refusal with the interrupt enabled", {A_CAR_CFG0, A_CAR_CFG1});
    repeat (2) @(posedge tb_top.clk);
    if (tb_top.irq !== 1'b0) tb_fail("o_irq high after CAR_PENDING was cleared");
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'h0);

    // Carrier 1 is written meanwhile
    car_write(1, tb_top.u_env.car_cfg_word(4, 1, 8, 9), outcome, "carrier 1 while carrier 0 pends");
    if (outcome != int'(RSN_NONE)) tb_fail("carrier 1 refused while carrier 0 pends");

    // A step into slot s_w + 2 does not pass it; the boundary into s_w + 3 does
    boundary = longint'(slot_w + 3) * SLOT_CYC;
    wait_quiet();
    tb_top.u_timing.pps_at(boundary - 6000, 0, step);
    if (!step) tb_fail("the step into slot s_w + 2 was not a step");
    tb_top.u_env.wait_now(boundary - 800);
    car_write(0, second, outcome, "just before the boundary into s_w + 3");
    if (outcome != int'(RSN_CAR_PENDING)) tb_fail("model cleared the change before s_w + 3");
    tb_top.u_env.wait_now(boundary + 60);
    cfg_compare("after the boundary into s_w + 3", {A_CAR_CFG0, A_CAR_CFG1});
    car_write(0, second, outcome, "the same write once the change applied");
    if (outcome != int'(RSN_NONE)) tb_fail("the write after the change applied was not accepted");

    // A forward step past s_w + 2 ends the change at once
    wait_quiet();
    tb_top.u_timing.pps_at(tadd(now_tb(), 3 * SLOT_CYC + 20000), 0, step);
    cfg_compare("after a step past s_w + 2", {A_CAR_CFG0, A_CAR_CFG1});
    car_write(0, first, outcome, "after the step");
    if (outcome != int'(RSN_NONE)) tb_fail("the write after the step was not accepted");
  endtask

  // EVERY REGISTER GROUP AGAINST THE ACCESS BOUND UNDER FULL-SIZE TRAFFIC
  task automatic access_round(int round, int dl_beam, int ul_beam);
    logic [31:0] value;
    int outcome;
    int refused;
    /*verilator no_inline_task*/
    // Configuration groups, written with their active values
    cfg_write(A_CAR_CFG0, tb_top.u_env.car_cfg_word(273, 4, 8, 10), outcome, "CAR_CFG0 pending");
    if (outcome != int'(RSN_CAR_PENDING)) tb_fail("CAR_CFG0 not pending during the round");
    cfg_write(A_CAR_CFG1, gfh_dpi_cfg_read(A_CAR_CFG1), outcome, "CAR_CFG1");
    if (outcome == int'(RSN_NONE))
      follow_carrier(1, gfh_dpi_cfg_read(A_CAR_CFG1), slot_at_cyc(cyc_now() - 1));
    foreach (cfg_words[i]) begin
      if (i < 2) continue;
      cfg_write(cfg_words[i], gfh_dpi_cfg_read(int'(cfg_words[i])), outcome, "group word");
    end
    cfg_compare("configuration groups", cfg_words);

    // Weights of both directions
    for (int d = 0; d < 2; d++) begin
      int c;
      int beam;
      int ant;
      logic [31:0] weight;
      c = round % 2;
      beam = d == M_DL ? dl_beam : ul_beam;
      ant = round % NANT;
      weight = random_weight();
      refused = gfh_dpi_weight_write(d, c, beam, ant, weight);
      if (refused != 0) tb_fail("model refused a weight write");
      timed_write(tb_top.u_env.beam_addr(d, c, beam, ant), weight);
      timed_read(tb_top.u_env.beam_addr(d, c, beam, ant), value);
      if (value != gfh_dpi_weight_read(d, c, beam, ant))
        tb_fail($sformatf("weight read %08h, model %08h", value, gfh_dpi_weight_read(d, c, beam, ant)));
      timed_read(tb_top.u_env.beam_addr(d, 1 - c, 17, NANT - 1 - ant), value);
    end

    // Commit registers
    timed_read(A_BEAM_COMMIT, value);
    timed_read(A_UL_BEAM_COMMIT, value);

    // Status, interrupts, counters and time
    timed_read(A_ID, value);
    timed_read(A_STATUS, value);
    timed_read(A_IRQ_STATUS, value);
    timed_write(A_IRQ_ENABLE, 32'h0);
    timed_read(A_IRQ_ENABLE, value);
    timed_write(A_IRQ_STATUS, 32'(1) << IRQ_CAR_PENDING);
    gfh_dpi_cfg_irq_clear(32'(1) << IRQ_CAR_PENDING);
    timed_read(tb_top.u_env.counter_addr(C_DL_STREAM + 8 * (round % NSTREAM) + CD_MISSING), value);
    timed_read(tb_top.u_env.counter_addr(C_UL_SYM_DISCARD), value);
    timed_write(tb_top.u_env.counter_addr(30), 32'h0);
    timed_read(A_TIME_CYCLE, value);
    timed_read(A_TIME_POS, value);
  endtask

  task automatic csr_access_bound();
    int n;
    int m;
    int slot;
    int outcome;
    int rounds;
    int dl_beam[NCARRIER][NLAYER];
    int ul_beam[NCARRIER][NLAYER];
    longint end_cyc;
    longint last_access;
    int setup_accesses;
    /*verilator no_inline_task*/
    watchdog_cycles = 500_000;
    check_lengths = 1;
    slot = 1900;
    n = slot * 14 + 3;  // UL symbol captured during the accesses
    m = n + 2;  // DL symbol played during them
    tb_top.u_env.power_on();
    cfg_known(0);
    for (int c = 0; c < NCARRIER; c++) begin
      car_write(c, tb_top.u_env.car_cfg_word(273, 4, 8, 9), outcome, "full-size carrier");
      if (outcome != int'(RSN_NONE)) tb_fail("full-size carrier not accepted");
    end
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < NLAYER; l++) begin
        dl_beam[c][l] = 40 + 8 * c + l;
        ul_beam[c][l] = 600 + 8 * c + l;
        tb_top.u_env.weight_row_random(M_DL, c, dl_beam[c][l]);
        tb_top.u_env.weight_row_random(M_UL, c, ul_beam[c][l]);
      end
    end
    tb_top.u_env.commit(M_DL, slot);
    tb_top.u_env.commit(M_UL, slot);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_env.lock_before(n, 92160);

    // Sections while both windows are open: UL of symbol n, DL of symbol n + 2
    tb_top.u_env.wait_now(tadd(air_of(m), P - dl_open_cyc() + 1229));
    for (int c = 0; c < NCARRIER; c++) begin
      for (int l = 0; l < NLAYER; l++) begin
        tb_top.u_env.send_cplane(M_UL, c, l, slot, n % 14, 1, 16 * (c * NLAYER + l), 0, 273,
                                 ul_beam[c][l]);
        tb_top.u_env.send_cplane(M_DL, c, l, slot, m % 14, 1, 5 + l, 0, 273, dl_beam[c][l]);
      end
    end

    // Play-out of m and capture of n overlap from 3,488 cycles after air(n + 1)
    tb_top.u_env.wait_now(tadd(air_of(n + 1), 3700));
    setup_accesses = accesses;
    longest_any = 0;
    longest_weight = 0;
    cfg_write(A_CAR_CFG0, tb_top.u_env.car_cfg_word(273, 4, 8, 10), outcome, "carrier change");
    if (outcome != int'(RSN_NONE)) tb_fail("carrier change not accepted");
    follow_carrier(0, tb_top.u_env.car_cfg_word(273, 4, 8, 10), slot_at_cyc(cyc_now() - 1));
    end_cyc = cyc_of(tadd(air_of(n + 1), 12000), cyc_now());
    rounds = 0;
    while (cyc_now() < end_cyc) begin
      access_round(rounds, 900 + rounds, 950 + rounds);
      rounds++;
    end
    last_access = cyc_now() - 1;
    tb_info($sformatf(
            "%0d rounds, %0d accesses under full-size play-out and capture, longest %0d cycles (weights %0d), PREADY low at most %0d",
            rounds,
            accesses - setup_accesses,
            longest_any,
            longest_weight,
            APB_PREADY_LOW_MAX
            ));

    tb_top.u_env.wait_played(m);
    tb_top.u_tests_ul.finish(n);

    // Capture of n ran past the last access; play-out of m did by its length
    if (!tb_top.u_phy.ul_last_beat_cyc.exists(n) || tb_top.u_phy.ul_last_beat_cyc[n] < last_access)
      tb_fail("uplink capture of the symbol ended before the accesses did");
    report_lengths();
  endtask

endmodule
