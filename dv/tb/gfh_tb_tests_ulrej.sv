`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_tests_ulrej;
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;

  localparam int PLANE_UL_C = 2;  // sequence plane of the environment
  localparam int PRB_OLD = 80;
  localparam int PRB_NEW = 64;
  localparam int WIDTH = 9;
  localparam int BEAM = 17;
  localparam int TARGET_ID = 100;
  localparam int MARKER_ID = 99;
  localparam int AHEAD = 56;  // sections of slot x, one PRB each, in front of the marker
  localparam int BEHIND = 64;  // sections of slot x - 1, the most one layer-symbol takes
  localparam int BEHIND_FIRST = 2;  // they cover symbols 2 to 13
  localparam int LOCK_LEAD = 92160;  // 150 us before slot x - 1
  localparam int BURST_AT = 26000;  // after play-out of symbol 2 of slot x - 1 has started
  localparam int BACK_TO = -30000;  // first step, to symbol 12 of slot x - 2
  localparam int FORWARD_TO = 30000;  // second step, before play-out of symbol 3 of slot x - 1
  localparam int EDGE_LEAD = 66;  // PPS edge after the decision to step
  localparam int WRITE_AFTER = 200;  // CAR_CFG0 write after the first edge
  localparam int MARKER_WAIT = 8000;
  localparam int SETTLE = 4000;

  logic [31:0] rdata;

  // Counter of the block less the model's
  task automatic excess(input int index, output int value);
    longint count;
    /*verilator no_inline_task*/
    tb_top.u_env.counter(index, count);
    value = int'(count) - int'(gfh_dpi_counter(index));
  endtask

  // UPLINK RANGE REJECT ACROSS TWO TIME STEPS
  // The target is a UL section of slot x whose PRBs fit the carrier when it arrives. It waits in
  // the record queue of its stream behind 64 sections of slot x - 1, each over 12 symbols. Once a
  // marker in front of those is rejected by the table, a PPS steps time back into slot x - 2, where
  // a CAR_CFG0 write shrinks the carrier from slot x on, and a second PPS about 1,370 cycles later
  // steps forward into slot x - 1 again. The table then checks the target with x as the consumer's
  // next slot, and the new size rejects its range.
  task automatic ul_range_step();
    int x;
    int slot_w;
    int result;
    int range_delta;
    int slot_delta;
    int late_delta;
    int malformed_delta;
    longint s_pos;
    longint sec;
    int unsigned ns;
    longint edge1;
    longint edge2;
    longint ready_cyc;
    longint begin_cyc;
    longint marker_cyc;
    longint overlap_base;
    longint overlap_count;
    longint arrival;
    bit step;
    bit err;
    bit [127:0] hdr;
    bytes_t no_payload;
    rx_frame target;
    byte unsigned buffer[M_FRAME_BYTES];
    /*verilator no_inline_task*/
    watchdog_cycles = 700_000;
    x = 3700;
    s_pos = air_of((x - 1) * 14);

    // Carrier 0 with one layer, the widest UL window, weights committed for slot x - 1
    tb_top.u_env.ul_bringup(0, PRB_OLD, 1, WIDTH, UL_OPEN_MAX_NS, 0, 30000, 2000, '{BEAM}, x - 1);
    tb_top.u_env.reg_write(A_IRQ_ENABLE, 32'(1) << IRQ_SECT_REJECT);
    tb_top.u_phy.ul_active = 1;
    tb_top.u_timing.pps_at(tadd(s_pos, P - LOCK_LEAD), 0, step);
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);

    // Sections of slot x, an overlapping marker, sections of slot x - 1 and the target, sent back
    // to back so that they queue for the table
    tb_top.u_env.wait_now(tadd(s_pos, BURST_AT));
    tb_top.u_env.counter(C_UL_REJ_OVERLAP, overlap_base);
    tb_top.u_mac.rx_wire_pacing = 0;
    for (int i = 0; i < AHEAD; i++) tb_top.u_env.send_cplane(M_UL, 0, 0, x, 0, 14, i, i, 1, BEAM);
    tb_top.u_env.send_cplane(M_UL, 0, 0, x, 0, 1, MARKER_ID, 0, 1, BEAM);
    for (int i = 0; i < BEHIND; i++)
      tb_top.u_env.send_cplane(M_UL, 0, 0, x - 1, BEHIND_FIRST, 14 - BEHIND_FIRST, i, i, 1, BEAM);
    hdr = make_hdr(MSG_UL_C, 0, 0, tb_top.u_env.take_seq(PLANE_UL_C, 0), x, 0, 14, TARGET_ID,
                   PRB_NEW, PRB_OLD - PRB_NEW, WIDTH, BEAM);
    target = new(encode_frame(hdr, no_payload), 0, 0, 0);
    tb_top.u_mac.send(target);

    // The overlap of the marker is found in the table, so the sections of slot x are in it and
    // those of slot x - 1 still hold the queue
    begin_cyc = cyc_now();
    do begin
      if (cyc_now() - begin_cyc > MARKER_WAIT) tb_fail("the marker's overlap was never counted");
      tb_top.u_env.counter(C_UL_REJ_OVERLAP, overlap_count);
    end while (overlap_count == overlap_base);
    marker_cyc = cyc_now();
    tb_top.u_env.reg_write(A_IRQ_STATUS, 32'(1) << IRQ_SECT_REJECT);
    if (target.last_cyc == 0) tb_fail("the target had not arrived when the marker was rejected");
    tb_top.u_mac.rx_wire_pacing = 1;
    arrival = now_at(target.last_cyc);
    tb_info($sformatf("target arrived %0d cycles after air(x - 1), %0d cycles before the marker",
                      tdiff(arrival, s_pos), marker_cyc - target.last_cyc));
    tb_top.u_env.wait_cycles(2);
    if (tb_top.irq !== 1'b0) begin
      tb_top.u_env.reg_read(A_IRQ_STATUS, rdata);
      tb_fail($sformatf("o_irq high after IRQ_STATUS was cleared, which reads %08h", rdata));
    end

    // Back into slot x - 2, carrier change, forward into slot x - 1
    edge1 = cyc_now() + EDGE_LEAD;
    pos_tod(tadd(s_pos, P + BACK_TO), 0, sec, ns);
    fork
      tb_top.u_timing.pps(sec, ns, step, edge1);
      begin
        tb_top.u_env.wait_cycles(edge1 + WRITE_AFTER - cyc_now());
        gfh_dpi_ul_time(int'(now_tb()));
        tb_top.u_apb.write_err(A_CAR_CFG0, tb_top.u_env.car_cfg_word(PRB_NEW, 1, 8, WIDTH), 4'hF,
                               err);
        ready_cyc = cyc_now() - 1;
      end
    join
    if (!step) tb_fail("backward step not seen by the testbench");
    if (err) tb_fail("CAR_CFG0 write ended with PSLVERR");
    slot_w = slot_of_sym(sym_at(now_at(ready_cyc)));
    if (slot_w != x - 2)
      tb_fail($sformatf("CAR_CFG0 written in slot %0d, expected %0d", slot_w, x - 2));
    edge2 = cyc_now() + EDGE_LEAD;
    pos_tod(tadd(s_pos, FORWARD_TO), 0, sec, ns);
    tb_top.u_timing.pps(sec, ns, step, edge2);
    if (!step) tb_fail("forward step not seen by the testbench");
    tb_info($sformatf("PPS edges %0d and %0d cycles after the marker was rejected",
                      edge1 - marker_cyc, edge2 - marker_cyc));

    // Fate of the target
    tb_top.u_env.wait_cycles(SETTLE);
    excess(C_UL_REJ_RANGE, range_delta);
    excess(C_UL_REJ_SLOT, slot_delta);
    excess(C_UL_REJ_LATE, late_delta);
    excess(C_UL_STREAM + CU_MALFORMED, malformed_delta);
    tb_info($sformatf("target counted %0d range, %0d slot, %0d late, %0d malformed", range_delta,
                      slot_delta, late_delta, malformed_delta));
    if (slot_delta == 1 && range_delta == 0)
      tb_fail("the target reached the table before the second step, so its queue drained too early");
    if (range_delta != 1 || slot_delta != 0 || late_delta != 0 || malformed_delta != 0)
      tb_fail($sformatf(
              "the target was not rejected for its range in slot %0d, whose carrier has %0d PRBs",
              x,
              PRB_NEW
              ));

    // The model checks the target at the receive checks before the write, and at the table after
    // the second step
    foreach (target.data[i]) buffer[i] = target.data[i];
    gfh_dpi_hold_sections(1);
    result = gfh_dpi_rx_frame(buffer, target.data.size(), int'(arrival));
    gfh_dpi_hold_sections(0);
    if (result != M_RX_HELD) tb_fail("the target fails the model's receive checks");
    car_old[0] = car_at(0, slot_w);
    car_new[0] = '{prb: PRB_NEW, layers: 1, width: WIDTH};
    car_eff[0] = (slot_w + 2) % SLOT_PER_PERIOD;
    car_pending[0] = 1;
    gfh_dpi_cfg_carrier(0, PRB_NEW, 1, WIDTH, car_eff[0]);
    gfh_dpi_ul_time(int'(now_tb()));
    result = gfh_dpi_section_add(M_UL, 0, x, 0, 14, TARGET_ID, PRB_NEW, PRB_OLD - PRB_NEW, WIDTH,
                                 BEAM, int'(arrival));
    if (result != M_SECT_REJ_RANGE)
      tb_fail($sformatf("the model gives the target the section outcome %0d", result));
    tb_top.u_env.check_model_counters("target checked");

    // Interrupt and status
    tb_top.u_env.reg_read(A_IRQ_STATUS, rdata);
    if (!rdata[IRQ_SECT_REJECT]) tb_fail("IRQ_STATUS.SECT_REJECT clear after the range reject");
    if (tb_top.irq !== 1'b1) tb_fail("o_irq low with SECT_REJECT set and enabled");
    tb_top.u_env.reg_write(A_IRQ_STATUS, '1);
    tb_top.u_env.wait_cycles(2);
    if (tb_top.irq !== 1'b0) tb_fail("o_irq still high after IRQ_STATUS was cleared");
    tb_top.u_env.reg_read(A_STATUS, rdata);
    if (rdata[STATUS_REASON_LSB+:8] != 8'(RSN_NONE) || !rdata[STATUS_CAR_PENDING_LSB])
      tb_fail($sformatf("STATUS %08h, expected reason 0 and carrier 0 pending", rdata));

    // The fillers leave as packets, the target's PRBs never do
    tb_top.u_tests_ul.finish((x - 1) * 14 + 13);
    if (tb_top.u_mac.tx_sent[0] != BEHIND * (14 - BEHIND_FIRST))
      tb_fail($sformatf("stream 0 sent %0d frames, expected %0d", tb_top.u_mac.tx_sent[0],
                        BEHIND * (14 - BEHIND_FIRST)));
  endtask

endmodule
