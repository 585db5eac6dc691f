`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_phy
  import gfh_pkg::*;
  import gfh_model_pkg::*;
  import gfh_tb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Radio TX, downlink
    input  logic                    i_rtx_tvalid,
    input  logic [      BEAT_W-1:0] i_rtx_tdata,
    input  logic                    i_rtx_tlast,
    input  logic [RADIO_USER_W-1:0] i_rtx_tuser,
    output logic                    o_rtx_tready,
    // Radio RX, uplink
    output logic                    o_rrx_tvalid,
    output logic [      BEAT_W-1:0] o_rrx_tdata,
    output logic                    o_rrx_tlast,
    output logic [RADIO_USER_W-1:0] o_rrx_tuser,
    input  logic                    i_rrx_tready,
    // Radio timing
    input  logic                    i_sym_strobe,
    input  logic [      SLOT_W-1:0] i_sym_slot,
    input  logic [       SYM_W-1:0] i_sym_num
);

  // DOWNLINK SINK
  int tx_ready_mode;  // 0 always ready, 1 random low cycles, 2 low while tx_hold is set
  bit tx_hold;
  bit dl_observe_only;  // packets go to the test's own monitor and are not matched to the model
  bit dl_late_fatal = 1;
  bit dl_check = 1;
  int dl_packets;
  int dl_late_packets;
  int dl_beats;
  int dl_nonzero_packets;

  beat_t packet[$];
  int packet_carrier;
  int packet_sym;
  longint packet_first_cyc;

  initial begin
    o_rtx_tready = 1'b1;
    o_rrx_tvalid = 1'b0;
    o_rrx_tdata  = '0;
    o_rrx_tlast  = 1'b0;
    o_rrx_tuser  = '0;
  end

  initial begin
    forever begin
      @(posedge i_clk);
      case (tx_ready_mode)
        0: o_rtx_tready <= 1'b1;
        2: o_rtx_tready <= !tx_hold;
        default: o_rtx_tready <= ($urandom_range(9, 0) != 0);
      endcase
    end
  end

  initial begin
    forever begin
      @(posedge i_clk);
      if (i_rst_n !== 1'b1) begin
        packet = {};
        continue;
      end
      if (i_rtx_tvalid === 1'b1 && o_rtx_tready === 1'b1) begin
        logic [RADIO_USER_W-1:0] expected_user;
        if ($isunknown({i_rtx_tdata, i_rtx_tlast, i_rtx_tuser}))
          tb_fail("radio TX beat with unknown bits");
        if (packet.size() == 0) begin
          packet_carrier = int'(i_rtx_tuser[0]);
          packet_sym = int'(i_rtx_tuser[7:4]);
          packet_first_cyc = cyc_now() - 1;
        end
        expected_user = {4'(packet_sym), 3'((packet.size() % 2) * 4), 1'(packet_carrier)};
        if (i_rtx_tuser != expected_user)
          tb_fail($sformatf(
                  "radio TX beat %0d tuser %02h, expected %02h",
                  packet.size(),
                  i_rtx_tuser,
                  expected_user
                  ));
        packet.push_back(i_rtx_tdata);
        dl_beats++;
        if (i_rtx_tlast) begin
          if (!dl_observe_only) packet_done(cyc_now() - 1);
          packet = {};
        end
      end
    end
  end

  // Matches a finished packet to the oldest played symbol still owed for its carrier
  function automatic void packet_done(longint last_cyc);
    int sym_idx;
    int expected_beats;
    int found;
    bit [127:0] data;
    int user;
    int last;
    longint deadline;
    bit nonzero;
    /*verilator no_inline_task*/
    found = -1;
    foreach (play_list[i]) begin
      if (!play_owed[play_list[i]][packet_carrier]) continue;
      if (play_list[i] % 14 != packet_sym) continue;
      found = i;
      break;
    end
    if (found < 0)
      tb_fail($sformatf(
              "radio TX packet of carrier %0d symbol %0d that nothing played",
              packet_carrier,
              packet_sym
              ));
    sym_idx = play_list[found];

    // Carrier 0 first in every symbol period
    if (packet_carrier == 1 && play_owed[sym_idx][0])
      tb_fail($sformatf("radio TX carrier 1 of symbol %0d came before carrier 0", sym_idx));
    play_owed[sym_idx][packet_carrier] = 1'b0;
    dl_packets++;

    // Deadline, 5 us before air time
    deadline = longint'(tadd(air_of(sym_idx), P - DEADLINE_LEAD_CYC));
    if (tdiff(now_at(last_cyc), deadline) > 0) begin
      dl_late_packets++;
      if (dl_late_fatal)
        tb_fail($sformatf(
                "carrier %0d symbol %0d finished %0d cycles after its deadline",
                packet_carrier,
                sym_idx,
                tdiff(
                    now_at(last_cyc), deadline
                )
                ));
    end

    // Bit-exact against the model
    expected_beats = gfh_dpi_dl_beats(packet_carrier, sym_idx);
    if (dl_check) begin
      if (expected_beats != packet.size())
        tb_fail($sformatf(
                "carrier %0d symbol %0d: %0d beats, model %0d",
                packet_carrier,
                sym_idx,
                packet.size(),
                expected_beats
                ));
      nonzero = 0;
      foreach (packet[b]) begin
        if (gfh_dpi_dl_beat(packet_carrier, sym_idx, b, data, user, last) == 0)
          tb_fail($sformatf(
                  "model has no beat %0d of carrier %0d symbol %0d", b, packet_carrier, sym_idx));
        if (packet[b] != data) begin
          for (int k = 0; k < 4; k++) begin
            if (packet[b][32*k+:32] != data[32*k+:32])
              tb_fail($sformatf(
                      "carrier %0d symbol %0d beat %0d (PRB %0d) RE %0d: %08h, model %08h",
                      packet_carrier,
                      sym_idx,
                      b,
                      b / 24,
                      k,
                      packet[b][32*k+:32],
                      data[32*k+:32]
                      ));
          end
        end
        if (data != '0) nonzero = 1;
      end
      if (nonzero) dl_nonzero_packets++;
    end
    tb_note(
        $sformatf(
        "radio TX carrier %0d symbol %0d: %0d beats checked", packet_carrier, sym_idx, packet.size()
        ));
    if (play_owed[sym_idx] == 0) play_retire(sym_idx);
  endfunction

  // UPLINK SOURCE
  // Each uplink symbol goes out a fixed time after the strobe of the symbol that follows it.
  bit ul_active;
  int ul_latency = 200;  // cycles after the strobe, inside the 4,096-cycle window
  bit ul_gaps;
  int ul_symbols;
  int ul_last_captured = -1;
  int ul_discarded;
  bit ul_busy;
  // Per symbol, the carrier whose last PRB is held back and the idle cycles that then remain
  // before the next symbol's first beat
  int ul_stretch_car[int];
  int ul_stretch_trim[int];
  longint ul_last_beat_cyc[int];  // per captured symbol, the cycle its last beat was taken

  initial begin
    forever begin
      @(posedge i_clk);
      if (i_sym_strobe === 1'b1 && ul_active) begin
        int next_sym;
        next_sym = int'(i_sym_slot) * 14 + int'(i_sym_num);
        fork
          automatic int n = sym_wrap(next_sym - 1);
          automatic longint strobe_cyc = cyc_now() - 1;
          send_symbol(n, strobe_cyc);
        join_none
      end
    end
  end

  // Beats of no expected symbol, from the cycle that starts now; the block must discard them. With
  // idle_before set, one idle cycle comes before that beat.
  task automatic stray_here(int beats, int idle_before = -1, int sym_num = 0);
    /*verilator no_inline_task*/
    ul_busy = 1;
    for (int b = 0; b < beats; b++) begin
      if (b == idle_before) begin
        o_rrx_tvalid <= 1'b0;
        o_rrx_tlast  <= 1'b0;
        @(posedge i_clk);
      end
      o_rrx_tvalid <= 1'b1;
      o_rrx_tdata  <= {$urandom(), $urandom(), $urandom(), $urandom()};
      o_rrx_tlast  <= (b == beats - 1);
      o_rrx_tuser  <= {4'(sym_num), 3'((b % 2) * 4), 1'b0};
      @(posedge i_clk);
    end
    o_rrx_tvalid <= 1'b0;
    o_rrx_tlast  <= 1'b0;
    ul_busy = 0;
  endtask

  // With mapped_sym >= 0 the block takes the packets as that symbol, which has the same number in
  // its slot, as a packet that starts just after a time step.
  task automatic send_symbol(int sym_idx, longint strobe_cyc, int mapped_sym = -1);
    bit ahead;
    bit taken;
    bit boundary_done;
    bit [127:0] data;
    car_t cfg;
    /*verilator no_inline_task*/
    while (cyc_now() < strobe_cyc + ul_latency) @(posedge i_clk);

    // After a held symbol, start in the cycle in which it frees the port, with no idle cycle
    if (ul_stretch_car.exists(sym_wrap(sym_idx - 1))) wait (!ul_busy);
    else while (ul_busy) @(posedge i_clk);
    ul_busy = 1;
    if (mapped_sym < 0) mapped_sym = sym_idx;

    // Capture takes only symbols ahead of the last one it captured
    ahead = (ul_last_captured < 0) || (sym_wrap(mapped_sym - ul_last_captured) > 0 &&
                                       sym_wrap(mapped_sym - ul_last_captured) < NSYM / 2);
    boundary_done = 0;
    for (int c = 0; c < NCARRIER; c++) begin
      cfg = car_at(c, slot_of_sym(mapped_sym));
      if (cfg.prb == 0) continue;
      taken = 0;
      for (int b = 0; b < cfg.prb * BEATS_PER_PRB; b++) begin
        // The held PRB and the carriers after it end just before the next symbol's first beat
        if (ul_stretch_car.exists(sym_idx) && ul_stretch_car[sym_idx] == c &&
            b == (cfg.prb - 1) * BEATS_PER_PRB) begin
          longint release_cyc;
          car_t later_cfg;
          release_cyc = strobe_cyc + tdiff(air_of(sym_wrap(sym_idx + 2)),
                                           air_of(sym_wrap(sym_idx + 1))) +
              ul_latency - ul_stretch_trim[sym_idx] - BEATS_PER_PRB;
          for (int later = c + 1; later < NCARRIER; later++) begin
            later_cfg = car_at(later, slot_of_sym(mapped_sym));
            release_cyc -= later_cfg.prb * BEATS_PER_PRB;
          end
          o_rrx_tvalid <= 1'b0;
          while (cyc_now() < release_cyc) @(posedge i_clk);
        end
        while (ul_gaps && $urandom_range(
            7, 0
        ) == 0) begin
          o_rrx_tvalid <= 1'b0;
          @(posedge i_clk);
        end
        for (int k = 0; k < 4; k++) data[32*k+:32] = qam_re();
        o_rrx_tvalid <= 1'b1;
        o_rrx_tdata  <= data;
        o_rrx_tlast  <= (b == cfg.prb * BEATS_PER_PRB - 1);
        o_rrx_tuser  <= {4'(sym_idx % 14), 3'((b % 2) * 4), 1'(c)};

        // The model judges the first beat against a time step
        if (b == 0) begin
          if (!ahead) gfh_dpi_ul_rx_discard();
          else taken = gfh_dpi_ul_rx_first(c, mapped_sym, cyc_now()) != 0;
          if (taken && !boundary_done && mapped_sym % 14 == 0) begin
            void'(gfh_dpi_boundary(M_UL, slot_of_sym(mapped_sym)));
            boundary_done = 1;
          end
        end
        if (taken) gfh_dpi_ul_rx_beat(c, mapped_sym, b, data);
        @(posedge i_clk);
      end
      if (taken) begin
        ul_last_beat_cyc[mapped_sym] = cyc_now() - 1;
        ul_last_captured = mapped_sym;
      end
    end
    o_rrx_tvalid <= 1'b0;
    o_rrx_tlast  <= 1'b0;
    if (!ahead) ul_discarded++;
    ul_symbols++;
    ul_busy = 0;
  endtask

endmodule
