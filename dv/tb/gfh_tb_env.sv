`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_env;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int PLANE_DL_C = 0;
  localparam int PLANE_DL_U = 1;
  localparam int PLANE_UL_C = 2;

  // Next sequence ID we send, per plane and stream
  int seq_next[3][NSTREAM];

  // Counters the testbench predicts from its own stimulus
  int expected_mac_errors;

  // START
  task automatic power_on();
    /*verilator no_inline_task*/
    while (tb_top.rst_n !== 1'b1 || tb_top.mac_rst_n !== 1'b1) @(posedge tb_top.clk);
    repeat (4) @(posedge tb_top.clk);
    model_cfg_windows();
    model_cfg_eth();
  endtask

  task automatic wait_cycles(longint cycles);
    /*verilator no_inline_task*/
    tb_top.u_timing.wait_cycles(cycles);
  endtask

  task automatic wait_now(longint pos);
    /*verilator no_inline_task*/
    tb_top.u_timing.wait_now(pos);
  endtask

  // REGISTER ENCODINGS
  function automatic logic [31:0] car_cfg_word(int prb, int layers, int ant, int mant);
    logic [31:0] word;
    /*verilator no_inline_task*/
    word = '0;
    word[8:0] = 9'(prb);
    word[12:10] = 3'(layers);
    word[19:16] = 4'(ant);
    word[28:24] = 5'(mant);
    return word;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] beam_addr(int dir, int c, int beam, int ant);
    /*verilator no_inline_task*/
    return (dir == M_DL ? A_BEAM_DL : A_BEAM_UL) | APB_ADDR_W'(c << 15) | APB_ADDR_W'(beam << 5) |
        APB_ADDR_W'(ant << 2);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] counter_addr(int index);
    /*verilator no_inline_task*/
    return A_COUNTER + APB_ADDR_W'(4 * index);
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    /*verilator no_inline_task*/
    tb_top.u_apb.write(addr, data);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    /*verilator no_inline_task*/
    tb_top.u_apb.read(addr, data);
  endtask

  task automatic status_reason(output int reason);
    logic [31:0] data;
    /*verilator no_inline_task*/
    reg_read(A_STATUS, data);
    reason = int'(data[7:0]);
  endtask

  task automatic expect_reason(int expected, string what);
    int reason;
    /*verilator no_inline_task*/
    status_reason(reason);
    if (reason != expected)
      tb_fail($sformatf("%s: STATUS reason %0d, expected %0d", what, reason, expected));
  endtask

  task automatic counter(input int index, output longint value);
    logic [31:0] data;
    /*verilator no_inline_task*/
    reg_read(counter_addr(index), data);
    value = longint'(data);
  endtask

  // CONFIGURATION
  // Carrier configuration, with the mirror and the model following an accepted write
  task automatic cfg_carrier(int c, int prb, int layers, int mant, int ant = 8);
    int slot_w;
    /*verilator no_inline_task*/
    reg_write(c == 0 ? A_CAR_CFG0 : A_CAR_CFG1, car_cfg_word(prb, layers, ant, mant));
    expect_reason(RSN_NONE, $sformatf(
                  "CAR_CFG[%0d] prb %0d layers %0d mant %0d", c, prb, layers, mant));
    if (tb_locked) begin
      slot_w = slot_of_sym(sym_at(now_tb()));
      car_old[c] = car_at(c, slot_w);
      car_new[c] = '{prb: prb, layers: layers, width: mant};
      car_eff[c] = (slot_w + 2) % SLOT_PER_PERIOD;
      car_pending[c] = 1;
      gfh_dpi_cfg_carrier(c, prb, layers, mant, car_eff[c]);
    end else begin
      car_new[c] = '{prb: prb, layers: layers, width: mant};
      car_old[c] = car_new[c];
      car_pending[c] = 0;
      gfh_dpi_cfg_carrier(c, prb, layers, mant, -1);
    end
  endtask

  task automatic cfg_win_dl(int unsigned open_ns, int unsigned close_ns, int unsigned playout_ns);
    /*verilator no_inline_task*/
    reg_write(A_WIN_DL_OPEN, open_ns);
    reg_write(A_WIN_DL_CLOSE, close_ns);
    reg_write(A_WIN_DL_PLAYOUT, playout_ns);
    expect_reason(RSN_NONE, "WIN_DL");
    dl_open_ns = open_ns;
    dl_close_ns = close_ns;
    dl_playout_ns = playout_ns;
    model_cfg_windows();
  endtask

  task automatic cfg_win_ul(int unsigned open_ns, int unsigned close_ns, int unsigned txwin_ns,
                            int unsigned guard_ns);
    /*verilator no_inline_task*/
    reg_write(A_WIN_UL_OPEN, open_ns);
    reg_write(A_WIN_UL_CLOSE, close_ns);
    reg_write(A_WIN_UL_TXWIN, txwin_ns);
    reg_write(A_WIN_UL_GUARD, guard_ns);
    expect_reason(RSN_NONE, "WIN_UL");
    ul_open_ns  = open_ns;
    ul_close_ns = close_ns;
    ul_txwin_ns = txwin_ns;
    ul_guard_ns = guard_ns;
    model_cfg_windows();
  endtask

  task automatic cfg_shaper(int unsigned rate, int unsigned bucket);
    /*verilator no_inline_task*/
    reg_write(A_SHAPER_RATE, rate);
    reg_write(A_SHAPER_BUCKET, bucket);
    expect_reason(RSN_NONE, "SHAPER");
    rate_mbps = rate;
    bucket_bytes = bucket;
    gfh_dpi_cfg_bucket(bucket);
  endtask

  // Ethernet group; the commit word is ETH_SA_HI
  task automatic cfg_eth(
      bit jumbo_mtu, bit vlan_tag = 0, int unsigned tci = 0, int unsigned type_value = 32'h88B5,
      longint unsigned da = 64'h0200_5e00_0001, longint unsigned sa = 64'h0200_5e00_0002);
    /*verilator no_inline_task*/
    reg_write(A_ETH_TYPE, {vlan_tag, 15'h0, 16'(type_value)});
    reg_write(A_ETH_MTU, {16'(tci), jumbo_mtu ? 16'd9000 : 16'd1500});
    reg_write(A_ETH_DA_LO, da[31:0]);
    reg_write(A_ETH_DA_HI, {16'h0, da[47:32]});
    reg_write(A_ETH_SA_LO, sa[31:0]);
    reg_write(A_ETH_SA_HI, {16'h0, sa[47:32]});
    expect_reason(RSN_NONE, "ETH_CFG");
    jumbo = jumbo_mtu;
    vlan_en = vlan_tag;
    vlan_tci = tci;
    ethertype = type_value;
    dst_mac = da;
    src_mac = sa;
    model_cfg_eth();
  endtask

  task automatic cfg_mtu(bit jumbo_mtu);
    /*verilator no_inline_task*/
    cfg_eth(jumbo_mtu);
  endtask

  // Bring-up of one carrier with the windows and shaper of the bring-up scripts
  task automatic bringup(int c, int prb, int layers, int mant);
    /*verilator no_inline_task*/
    cfg_carrier(c, prb, layers, mant);
    cfg_win_dl(125000, 40000, 30000);
    cfg_shaper(20000, 18000);
  endtask

  // UL bring-up of one carrier: the DL window of the bring-up scripts, the UL window given, a
  // 20 Gb/s shaper, MTU 1,500 or 9,000, and random UL rows of the beams committed for a slot.
  // Capture and lock are left to the test.
  task automatic ul_bringup(int c, int prb, int layers, int width, int unsigned open_ns,
                            int unsigned close_ns, int unsigned txwin_ns, int unsigned guard_ns,
                            int beams[$], int slot, bit jumbo_mtu = 0);
    /*verilator no_inline_task*/
    power_on();
    cfg_carrier(c, prb, layers, width);
    cfg_win_dl(125000, 40000, 30000);
    cfg_win_ul(open_ns, close_ns, txwin_ns, guard_ns);
    cfg_shaper(20000, 18000);
    cfg_mtu(jumbo_mtu);
    foreach (beams[i]) weight_row_random(M_UL, c, beams[i]);
    commit(M_UL, slot);
  endtask

  // BEAM WEIGHTS
  task automatic weight_write(int dir, int c, int beam, int ant, logic [31:0] value);
    bit err;
    int refused;
    /*verilator no_inline_task*/
    tb_top.u_apb.write_err(beam_addr(dir, c, beam, ant), value, 4'hF, err);
    refused = gfh_dpi_weight_write(dir, c, beam, ant, value);
    if (err != (refused != 0))
      tb_fail($sformatf(
              "weight write dir %0d beam %0d ant %0d: PSLVERR %0d, model refusal %0d",
              dir,
              beam,
              ant,
              err,
              refused
              ));
  endtask

  task automatic weight_row(int dir, int c, int beam, int unsigned row[NANT]);
    /*verilator no_inline_task*/
    for (int a = 0; a < NANT; a++) weight_write(dir, c, beam, a, row[a]);
  endtask

  task automatic weight_row_random(int dir, int c, int beam);
    int unsigned row[NANT];
    /*verilator no_inline_task*/
    for (int a = 0; a < NANT; a++) row[a] = random_weight();
    weight_row(dir, c, beam, row);
  endtask

  // Commit aimed at a slot; the model sees it when the APB write completes
  task automatic commit(int dir, int slot, bit expect_error = 0);
    bit err;
    int refused;
    /*verilator no_inline_task*/
    tb_top.u_apb.write_err(dir == M_DL ? A_BEAM_COMMIT : A_UL_BEAM_COMMIT, 32'(slot), 4'hF, err);
    refused = gfh_dpi_weight_commit(dir, slot);
    if (err != (refused != 0))
      tb_fail($sformatf(
              "commit dir %0d slot %0d: PSLVERR %0d, model refusal %0d", dir, slot, err, refused));
    if (err != expect_error)
      tb_fail(
          $sformatf(
          "commit dir %0d slot %0d: PSLVERR %0d, test expected %0d", dir, slot, err, expect_error));
  endtask

  // MESSAGES
  function automatic int take_seq(int plane, int stream);
    int seq;
    /*verilator no_inline_task*/
    seq = seq_next[plane][stream];
    seq_next[plane][stream] = (seq + 1) % 256;
    return seq;
  endfunction

  // C-plane frame of one section, not yet sent; width follows the carrier's width for the slot
  // unless given
  function automatic rx_frame cplane_frame(int dir, int c, int layer, int slot, int start_sym,
                                           int num_sym, int section_id, int start_prb,
                                           int num_prb, int beam, int gap = 0, int width = -1,
                                           bit to_model = 1);
    bit [127:0] hdr;
    int stream;
    bytes_t no_payload;
    /*verilator no_inline_task*/
    stream = c * NLAYER + layer;
    if (width < 0) width = car_at(c, slot).width;
    hdr = make_hdr(
        dir == M_DL ? MSG_DL_C : MSG_UL_C,
        c,
        layer,
        take_seq(
            dir == M_DL ? PLANE_DL_C : PLANE_UL_C, stream
        ),
        slot,
        start_sym,
        num_sym,
        section_id,
        start_prb,
        num_prb,
        width,
        beam
    );
    cplane_frame = new(encode_frame(hdr, no_payload), gap, 0, to_model);
  endfunction

  // C-plane section
  task automatic send_cplane(int dir, int c, int layer, int slot, int start_sym, int num_sym,
                             int section_id, int start_prb, int num_prb, int beam, int gap = 0,
                             int width = -1);
    /*verilator no_inline_task*/
    tb_top.u_mac.send(cplane_frame(dir, c, layer, slot, start_sym, num_sym, section_id, start_prb,
                                   num_prb, beam, gap, width));
  endtask

  // DL U-plane message with fresh samples for a PRB range of one symbol
  task automatic send_uplane(int c, int layer, int sym_idx, int start_prb, int num_prb, int gap = 0,
                             int width = -1, bit full_range = 0);
    bytes_t payload;
    int unsigned re[M_PRB_RE];
    /*verilator no_inline_task*/
    if (width < 0) width = car_at(c, slot_of_sym(sym_idx)).width;
    for (int p = 0; p < num_prb; p++) begin
      for (int k = 0; k < M_PRB_RE; k++) re[k] = full_range ? random_re() : qam_re();
      payload = {payload, encode_prb(width, re)};
    end
    send_uplane_payload(c, layer, sym_idx, start_prb, num_prb, width, payload, gap);
  endtask

  // DL U-plane message of a given payload, with the next sequence ID of its stream
  task automatic send_uplane_payload(int c, int layer, int sym_idx, int start_prb, int num_prb,
                                     int width, bytes_t payload, int gap = 0);
    bit [127:0] hdr;
    rx_frame frame;
    int seq;
    int slot;
    /*verilator no_inline_task*/
    seq = take_seq(PLANE_DL_U, c * NLAYER + layer);
    slot = slot_of_sym(sym_idx);
    hdr = make_hdr(MSG_DL_U, c, layer, seq, slot, sym_idx % 14, 1, 0, start_prb, num_prb, width, 0);
    frame = new(encode_frame(hdr, payload), gap);
    tb_top.u_mac.send(frame);
  endtask

  function automatic bytes_t zero_bytes(int count);
    bytes_t data;
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) data.push_back(8'h00);
    return data;
  endfunction

  task automatic send_raw(bytes_t data, int gap = 0, bit mac_error = 0, bit to_model = 1);
    rx_frame frame;
    /*verilator no_inline_task*/
    frame = new(data, gap, mac_error, to_model);
    if (mac_error) expected_mac_errors++;
    tb_top.u_mac.send(frame);
  endtask

  task automatic wait_rx_idle();
    /*verilator no_inline_task*/
    tb_top.u_mac.wait_rx_idle();
    // crossing, store and parser
    wait_cycles(200);
  endtask

  // LOCK
  // Locks so that now is lead cycles before the air time of a symbol
  task automatic lock_before(int sym_idx, int lead, longint base_sec = 0);
    bit step;
    /*verilator no_inline_task*/
    tb_top.u_timing.pps_at(tadd(air_of(sym_idx), P - lead), base_sec, step);
  endtask

  // Waits until every symbol up to sym_idx has been played and checked
  task automatic wait_played(int sym_idx);
    /*verilator no_inline_task*/
    wait_now(tadd(air_of(sym_idx), 64));
    if (play_owed.exists(sym_idx))
      tb_fail($sformatf("symbol %0d not complete at its air time", sym_idx));
  endtask

  // COUNTER CHECKS
  // Every counter the model predicts, read through APB and compared
  task automatic model_counters_wrong(output string wrong);
    longint value;
    /*verilator no_inline_task*/
    wrong = "";
    for (int i = 0; i < NCNT; i++) begin
      if (gfh_dpi_counter_known(i) == 0) continue;
      counter(i, value);
      if (value != longint'(gfh_dpi_counter(i)))
        wrong = {wrong, $sformatf(" counter %0d is %0d, model %0d;", i, value, gfh_dpi_counter(i))};
    end
  endtask

  task automatic check_model_counters(string where);
    string wrong;
    /*verilator no_inline_task*/
    model_counters_wrong(wrong);
    if (wrong != "") tb_fail({where, ":", wrong});
  endtask

  task automatic expect_counter(int index, longint expected, string what);
    longint value;
    /*verilator no_inline_task*/
    counter(index, value);
    if (value != expected)
      tb_fail($sformatf("%s: counter %0d is %0d, expected %0d", what, index, value, expected));
  endtask

  // Counters that must stay zero in a clean downlink run, on top of the model's
  task automatic check_dl_clean(int c);
    /*verilator no_inline_task*/
    expect_counter(C_UNDERRUN, 0, "underrun");
    expect_counter(C_ING_DROP, 0, "ingress drop");
    for (int l = 0; l < NLAYER; l++) begin
      int base;
      base = C_DL_STREAM + 8 * (c * NLAYER + l);
      expect_counter(base + CD_EARLY, 0, "early");
      expect_counter(base + CD_LATE, 0, "late");
      expect_counter(base + CD_MISSING, 0, "missing");
      expect_counter(base + CD_DUPLICATE, 0, "duplicate");
      expect_counter(base + CD_UNSCHEDULED, 0, "unscheduled");
    end
  endtask

  // Counters of a DL stream and the DL section-table rejections
  task automatic read_dl_counts(int stream, output dl_counts_t counts);
    int base;
    /*verilator no_inline_task*/
    base = C_DL_STREAM + 8 * stream;
    counter(base + CD_MISSING, counts.missing);
    counter(base + CD_UNSCHEDULED, counts.unscheduled);
    counter(base + CD_EARLY, counts.early);
    counter(base + CD_LATE, counts.late);
    counter(base + CD_DUPLICATE, counts.duplicate);
    counter(C_DL_REJ_LATE, counts.rej_late);
    counter(C_DL_REJ_OVERLAP, counts.rej_overlap);
    counter(C_DL_REJ_SLOT, counts.rej_slot);
    counter(C_UNDERRUN, counts.underrun);
  endtask

  task automatic check_time_steps();
    /*verilator no_inline_task*/
    expect_counter(C_TIME_STEP, expected_steps, "time steps");
  endtask

endmodule
