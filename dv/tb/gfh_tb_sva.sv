`timescale 1ps / 1ps
/* verilator lint_off IMPURE */
module gfh_tb_sva
  import gfh_pkg::*;
  import gfh_tb_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_mac_clk,
    input logic                    i_mac_rst_n,
    // MAC TX
    input logic                    i_mac_tx_tvalid,
    input logic [       MAC_W-1:0] i_mac_tx_tdata,
    input logic [  MAC_KEEP_W-1:0] i_mac_tx_tkeep,
    input logic                    i_mac_tx_tlast,
    input logic                    i_mac_tx_tuser,
    input logic                    i_mac_tx_tready,
    // Radio
    input logic                    i_rtx_tvalid,
    input logic [      BEAT_W-1:0] i_rtx_tdata,
    input logic                    i_rtx_tlast,
    input logic [RADIO_USER_W-1:0] i_rtx_tuser,
    input logic                    i_rtx_tready,
    input logic                    i_rrx_tready,
    input logic                    i_sym_strobe,
    // APB
    input logic                    i_psel,
    input logic                    i_penable,
    input logic                    i_pready,
    input logic                    i_pslverr,
    input logic                    i_irq
);

  // PACKET STATE
  logic rtx_in_packet;
  logic mac_in_frame;
  int   mac_frame_low;
  // Consecutive edges with the reset low, and with it high
  int   core_low = 0;
  int   core_high = 0;
  int   mac_low = 0;
  int   mac_high = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) rtx_in_packet <= 1'b0;
    else if (i_rtx_tvalid && i_rtx_tready) rtx_in_packet <= !i_rtx_tlast;
    core_low  <= i_rst_n ? 0 : core_low + 1;
    core_high <= i_rst_n ? core_high + 1 : 0;
  end

  always @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) begin
      mac_in_frame  <= 1'b0;
      mac_frame_low <= 0;
    end else begin
      if (i_mac_tx_tvalid && i_mac_tx_tready) mac_in_frame <= !i_mac_tx_tlast;
      if (i_mac_tx_tvalid && i_mac_tx_tready && i_mac_tx_tlast) mac_frame_low <= 0;
      else if (mac_in_frame && !i_mac_tx_tready) mac_frame_low <= mac_frame_low + 1;
    end
    mac_low  <= i_mac_rst_n ? 0 : mac_low + 1;
    mac_high <= i_mac_rst_n ? mac_high + 1 : 0;
  end

  // RADIO TX
  a_rtx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rtx_tvalid && !i_rtx_tready |=>
      i_rtx_tvalid && $stable(
      i_rtx_tdata
  ) && $stable(
      i_rtx_tlast
  ) && $stable(
      i_rtx_tuser
  ))
  else tb_fail("radio TX beat changed while tready was low");

  a_rtx_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rtx_in_packet && !i_rtx_tvalid |-> !i_rtx_tready)
  else tb_fail("radio TX tvalid dropped inside a carrier-symbol");

  a_rtx_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && core_low >= 2 |-> !i_rtx_tvalid)
  else tb_fail("radio TX presented a beat during core reset");

  // RADIO RX
  a_rrx_ready :
  assert property (@(posedge i_clk) i_rst_n && core_high >= 2 |-> i_rrx_tready === 1'b1)
  else tb_fail("radio RX tready low while the core is out of reset");

  a_rrx_not_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && core_low >= 2 |-> !i_rrx_tready)
  else tb_fail("radio RX tready high during core reset");

  // TIMING AND INTERRUPT
  a_strobe_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_strobe |=> !i_sym_strobe)
  else tb_fail("symbol strobe longer than one cycle");

  a_core_known :
  assert property (@(posedge i_clk) i_rst_n && core_high >= 2 |-> !$isunknown(
      {i_rtx_tvalid, i_sym_strobe, i_irq, i_pready}
  ))
  else tb_fail("core-domain control output unknown after reset");

  // APB
  a_apb_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable ##1 i_psel && i_penable |-> !i_pready ##1 !i_pready)
  else tb_fail("APB access completed with fewer than two wait states");

  // PREADY-low cycles of the access in progress
  int apb_low = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n || !(i_psel && i_penable) || i_pready) apb_low <= 0;
    else apb_low <= apb_low + 1;
  end

  a_apb_access_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !i_pready |-> apb_low < APB_PREADY_LOW_MAX)
  else tb_fail($sformatf("APB PREADY low for more than %0d cycles of an access", APB_PREADY_LOW_MAX));

  a_apb_reset :
  assert property (@(posedge i_clk) !i_rst_n && core_low >= 2 |-> !i_pready)
  else tb_fail("APB PREADY high during core reset");

  // MAC TX
  a_mac_stable :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    i_mac_tx_tvalid && !i_mac_tx_tready |=>
      i_mac_tx_tvalid && $stable(
      i_mac_tx_tdata
  ) && $stable(
      i_mac_tx_tkeep
  ) && $stable(
      i_mac_tx_tlast
  ) && $stable(
      i_mac_tx_tuser
  ))
  else tb_fail("MAC TX beat changed while tready was low");

  a_mac_no_gap :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    mac_in_frame && !i_mac_tx_tvalid |-> !i_mac_tx_tready)
  else tb_fail("MAC TX tvalid dropped inside a frame");

  a_mac_tuser_at_last :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    i_mac_tx_tvalid && i_mac_tx_tuser |-> i_mac_tx_tlast)
  else tb_fail("MAC TX tuser set before tlast");

  a_mac_keep :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    i_mac_tx_tvalid |-> i_mac_tx_tkeep != '0 &&
      ((i_mac_tx_tkeep & (i_mac_tx_tkeep + 1'b1)) == '0))
  else tb_fail("MAC TX tkeep empty or not contiguous from lane 0");

  a_mac_quiet_in_reset :
  assert property (@(posedge i_mac_clk) !i_mac_rst_n && mac_low >= 2 |-> !i_mac_tx_tvalid)
  else tb_fail("MAC TX presented a beat during MAC reset");

  a_mac_known :
  assert property (@(posedge i_mac_clk) i_mac_rst_n && mac_high >= 2 |-> !$isunknown(
      i_mac_tx_tvalid
  ))
  else tb_fail("MAC TX tvalid unknown after reset");

  // UPLINK INVARIANTS
  // The first 32 bytes of each frame are kept as they pass, so the header can be read at its tlast.
  localparam int unsigned HDR_KEEP = 32;
  logic   [7:0] tx_hdr        [HDR_KEEP];
  int           tx_byte;
  logic         tx_done;
  logic         tx_vlan;
  int           tx_off;
  int           tx_stream;
  int           tx_seq;
  int           tx_sym;
  longint       tx_deadline;
  int           seq_next      [ NSTREAM];
  bit           seq_seen      [ NSTREAM];
  // Cycles that bound the presentation of the first beat, and whether it still waits
  longint       tx_first_lo;
  longint       tx_first_hi;
  bit           tx_first_wait;

  assign tx_done = i_mac_tx_tvalid && i_mac_tx_tready && i_mac_tx_tlast && !i_mac_tx_tuser;

  always_comb begin
    tx_vlan = {tx_hdr[12], tx_hdr[13]} == TPID_8021Q;
    tx_off = tx_vlan ? ETH_HDR_BYTES + VLAN_TAG_BYTES : ETH_HDR_BYTES;
    tx_stream = int'(tx_hdr[tx_off+1][2:0]);
    tx_seq = int'(tx_hdr[tx_off+2]);
    tx_sym      = (int'(tx_hdr[tx_off+3]) * 20 + int'(tx_hdr[tx_off+4][7:4]) * 2 +
                   int'(tx_hdr[tx_off+4][3:0])) * 14 + int'(tx_hdr[tx_off+5][7:4]);
    tx_deadline = longint'(tadd(air_of(sym_wrap(tx_sym + 1)), ns2cyc(ul_txwin_ns)));
  end

  // The beat sampled at an edge was presented from the MAC edge before it
  always @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) begin
      tx_first_wait <= 1'b0;
    end else begin
      if (i_mac_tx_tvalid && !mac_in_frame && !tx_first_wait) begin
        tx_first_lo <= cyc_at_ps(longint'($time) - MAC_PERIOD_PS);
        tx_first_hi <= cyc_now();
      end
      tx_first_wait <= i_mac_tx_tvalid && !mac_in_frame && !i_mac_tx_tready;
    end
  end

  always @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) begin
      tx_byte <= 0;
      for (int s = 0; s < NSTREAM; s++) seq_seen[s] <= 1'b0;
    end else if (i_mac_tx_tvalid && i_mac_tx_tready) begin
      for (int k = 0; k < MAC_KEEP_W; k++)
      if (tx_byte + k < HDR_KEEP) tx_hdr[tx_byte+k] <= i_mac_tx_tdata[8*k+:8];
      tx_byte <= i_mac_tx_tlast ? 0 : tx_byte + MAC_KEEP_W;
      if (tx_done) begin
        seq_seen[tx_stream] <= 1'b1;
        seq_next[tx_stream] <= (tx_seq + 1) % 256;
      end
    end
  end

  // Sequence IDs of completed frames are consecutive per stream, modulo 256, between MAC resets.
  // The header is whole by the last beat, because every frame is longer than 32 bytes.
  a_seq_consecutive :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    tx_done && seq_seen[tx_stream] |-> tx_seq == seq_next[tx_stream])
  else
    tb_fail($sformatf(
            "stream %0d sequence ID %0d, expected %0d", tx_stream, tx_seq, seq_next[tx_stream]));

  // No frame completes at the MAC port after its window closes, in the time it was released in.
  a_window_closed :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) tx_done && tb_locked |->
    window_excess(
      tx_first_lo, tx_first_hi, cyc_now(), tx_deadline
  ) <= 0)
  else
    tb_fail($sformatf(
            "frame of symbol %0d left %0d cycles after its deadline %0d",
            tx_sym,
            window_excess(
                tx_first_lo, tx_first_hi, cyc_now(), tx_deadline
            ),
            tx_deadline
            ));

  // The testbench's own MAC keeps the stall bound inside a frame
  a_mac_model_bound :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) mac_frame_low <= 256)
  else tb_fail("MAC model stalled a frame for more than 256 cycles");

endmodule
