// Air-interface time base locked to PPS and the time-of-day bus.
module gfh_time_base
  import gfh_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_pps,
    input  logic      [      95:0] i_tod,
    output tb_state_t              o_tb,
    output logic                   o_sym_strobe,
    output logic      [SLOT_W-1:0] o_sym_slot,
    output logic      [ SYM_W-1:0] o_sym_num,
    output cnt_inc_t               o_cnt_inc,
    output logic      [ IRQ_W-1:0] o_irq_evt
);

  // Cycles from the PPS edge detect to the load decision, counted by the tracking shift register
  localparam int unsigned TRACK_LEN = PPS_SYNC_LAT - 2;
  // now is sampled for the step check this many cycles before the load edge
  localparam int unsigned CHECK_LEAD = 3;
  localparam int unsigned NS_PER_S = 1000000000;
  localparam int unsigned TOD_W = 96;
  localparam int unsigned NS_W_TOD = 30;  // ns of a valid ToD fit 30 bits
  localparam int unsigned SLOT_OFF_W = 19;  // cycle inside a slot
  localparam int unsigned SYM_CYC_W = 15;  // cycle inside a symbol
  localparam int unsigned FRAME_MUL_W = 18;  // frame * 750
  localparam logic [63:0] NS_MULT = 64'd337769972053;  // ceil(2^39 * 384 / 625)
  localparam int unsigned NS_SHIFT = 39;
  localparam logic [63:0] SLOT_MULT = 64'd447393;  // ceil(2^25 / 75)
  localparam int unsigned SLOT_SHIFT = 25;
  localparam int unsigned SLOT_IN_W = TIME_W - 12;

  // POSITION COUNTERS
  time_t now_r;
  logic [SYM_CYC_W-1:0] cyc_r;
  logic [SYM_W-1:0] sym_r;
  slot_idx_t slot_r;
  logic sym_end;
  logic slot_end;

  // PPS SYNCHRONIZER AND EDGE
  // The synchronizer and the edge flop reset high, so a PPS held high through reset is not an edge.
  logic pps_sync;
  logic pps_prev_r;
  logic pps_rise;
  logic [TRACK_LEN-1:0] track_r;
  logic busy;

  gfh_sync2 #(
      .RESET_VALUE(1'b1)
  ) u_pps_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_pps),
      .o_q    (pps_sync)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pps_prev_r <= 1'b1;
    else pps_prev_r <= pps_sync;
  end

  assign busy = |track_r;
  assign pps_rise = pps_sync && !pps_prev_r && !busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) track_r <= '0;
    else track_r <= {track_r[TRACK_LEN-2:0], pps_rise};
  end

  // TOD CAPTURE
  // Timing exception: i_tod is asynchronous and sampled one cycle after the synchronized edge.
  // It holds still from 100 ns before the PPS edge to 2 us after it, which covers the sample.
  logic [TOD_W-1:0] tod;
  logic [      7:0] tod_sec_low;
  logic [     31:0] tod_ns;

  gfh_bus_capture #(
      .WIDTH(TOD_W)
  ) u_tod_capture (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_capture(pps_rise),
      .i_bus    (i_tod),
      .o_bus    (tod)
  );

  assign tod_sec_low = tod[55:48];
  assign tod_ns = tod[47:16];

  // FRAME OF THE PPS
  logic [FRAME_W-1:0] frame_r;
  logic ns_valid_r;
  logic [FRAME_MUL_W-1:0] frame_hi_r;
  logic [FRAME_MUL_W-1:0] frame_lo_r;
  logic [FRAME_MUL_W-1:0] frame_750_r;

  // 100 = 64 + 32 + 4, 750 = 1024 - 256 - 16 - 2
  always_ff @(posedge i_clk) begin
    frame_r     <= (tod_sec_low << 6) + (tod_sec_low << 5) + (tod_sec_low << 2);
    ns_valid_r  <= tod_ns < NS_PER_S;
    frame_hi_r  <= (FRAME_MUL_W'(frame_r) << 10) - (FRAME_MUL_W'(frame_r) << 8);
    frame_lo_r  <= (FRAME_MUL_W'(frame_r) << 4) + (FRAME_MUL_W'(frame_r) << 1);
    frame_750_r <= frame_hi_r - frame_lo_r;
  end

  // NANOSECONDS TO CYCLES
  logic ns_cyc_valid;
  logic [NS_W_TOD-1:0] ns_cyc;

  gfh_const_mult #(
      .IN_W (NS_W_TOD),
      .OUT_W(NS_W_TOD),
      .SHIFT(NS_SHIFT),
      .MULT (NS_MULT)
  ) u_ns_to_cyc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(track_r[0]),
      .i_x    (tod_ns[NS_W_TOD-1:0]),
      .o_valid(ns_cyc_valid),
      .o_y    (ns_cyc)
  );

  // EXPECTED POSITION AT THE LOAD EDGE
  // frame * 6,144,000 has 13 zero low bits, so the load latency is placed there without an add.
  logic [TIME_W:0] pos_raw_r;
  time_t pos_r;

  always_ff @(posedge i_clk) begin
    pos_raw_r <= {frame_750_r, 13'(PPS_SYNC_LAT)} + (TIME_W + 1)'(ns_cyc);
    pos_r <= (pos_raw_r >= (TIME_W + 1)'(PERIOD_CYC)) ?
        time_t'(pos_raw_r - (TIME_W + 1)'(PERIOD_CYC)) : time_t'(pos_raw_r);
  end

  // SLOT, SYMBOL AND CYCLE OF THE EXPECTED POSITION
  // slot = floor(pos / 307,200) = floor(floor(pos / 4096) / 75)
  logic slot_valid;
  slot_idx_t slot_quot;
  logic [6:0] slot_75_low_r;
  logic [SLOT_OFF_W-1:0] slot_off_r;
  logic [SYM_W-1:0] sym_pos_r;
  logic [SYM_CYC_W-1:0] cyc_pos_r;

  gfh_const_mult #(
      .IN_W (SLOT_IN_W),
      .OUT_W(SLOT_W),
      .SHIFT(SLOT_SHIFT),
      .MULT (SLOT_MULT)
  ) u_slot_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(track_r[5]),
      .i_x    (pos_r[TIME_W-1:12]),
      .o_valid(slot_valid),
      .o_y    (slot_quot)
  );

  // Only bits 18:12 of slot * 307,200 reach the offset inside the slot
  always_ff @(posedge i_clk) begin
    slot_75_low_r <= 7'(slot_quot << 6) + 7'(slot_quot << 3) + 7'(slot_quot << 1) + 7'(slot_quot);
    slot_off_r <= {pos_r[18:12] - slot_75_low_r, pos_r[11:0]};
  end

  always_ff @(posedge i_clk) begin
    sym_pos_r <= '0;
    for (int k = 1; k < SYM_PER_SLOT; k++) begin
      if (slot_off_r >= SLOT_OFF_W'(sym_offset(SYM_W'(k)))) sym_pos_r <= SYM_W'(k);
    end
    cyc_pos_r <= SYM_CYC_W'(slot_off_r - SLOT_OFF_W'(sym_offset(sym_pos_r)));
  end

  // STEP CHECK
  // The difference is taken against now CHECK_LEAD cycles before the load edge and tested
  // against the tolerance band shifted by that lead, on all three images of the period.
  logic signed [DTIME_W:0] diff_r;
  logic in_tol_r;

  function automatic logic in_band(input logic signed [DTIME_W:0] diff, input longint centre);
    in_band = (longint'(diff) >= centre - longint'(STEP_TOL)) &&
        (longint'(diff) <= centre + longint'(STEP_TOL));
  endfunction

  logic band_same;
  logic band_below;
  logic band_above;

  assign band_same  = in_band(diff_r, longint'(CHECK_LEAD));
  assign band_below = in_band(diff_r, longint'(CHECK_LEAD) - longint'(PERIOD_CYC));
  assign band_above = in_band(diff_r, longint'(CHECK_LEAD) + longint'(PERIOD_CYC));

  always_ff @(posedge i_clk) begin
    diff_r   <= (DTIME_W + 1)'(pos_r) - (DTIME_W + 1)'(now_r);
    in_tol_r <= band_same || band_below || band_above;
  end

  // LOAD DECISION
  logic load;
  logic locked_r;
  logic step_r;
  logic lock_evt_r;

  assign load = track_r[TRACK_LEN-1] && ns_valid_r && (!locked_r || !in_tol_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r   <= 1'b0;
      step_r     <= 1'b0;
      lock_evt_r <= 1'b0;
    end else begin
      locked_r   <= locked_r || load;
      step_r     <= load && locked_r;
      lock_evt_r <= load && !locked_r;
    end
  end

  // CASCADED COUNTERS
  assign sym_end  = cyc_r == ((sym_r == '0) ? SYM_CYC_W'(SYM0_CYC - 1) : SYM_CYC_W'(SYM_CYC - 1));
  assign slot_end = sym_end && (sym_r == SYM_W'(SYM_PER_SLOT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r  <= '0;
      cyc_r  <= '0;
      sym_r  <= '0;
      slot_r <= '0;
    end else if (load) begin
      now_r  <= pos_r;
      cyc_r  <= cyc_pos_r;
      sym_r  <= sym_pos_r;
      slot_r <= slot_quot;
    end else if (locked_r) begin
      now_r <= (now_r == time_t'(PERIOD_CYC - 1)) ? '0 : now_r + 1'b1;
      cyc_r <= sym_end ? '0 : cyc_r + 1'b1;
      if (sym_end) sym_r <= slot_end ? '0 : sym_r + 1'b1;
      if (slot_end) slot_r <= (slot_r == SLOT_W'(SLOT_PER_PERIOD - 1)) ? '0 : slot_r + 1'b1;
    end
  end

  // OUTPUTS
  assign o_tb.locked = locked_r;
  assign o_tb.now = now_r;
  assign o_tb.slot = slot_r;
  assign o_tb.sym = sym_r;
  assign o_tb.sym_start = locked_r && (cyc_r == '0);
  assign o_tb.step = step_r;

  assign o_sym_strobe = o_tb.sym_start;
  assign o_sym_slot = slot_r;
  assign o_sym_num = sym_r;

  always_comb begin
    o_cnt_inc = '0;
    o_cnt_inc[C_TIME_STEP] = CNT_INC_W'(step_r);
    o_irq_evt = '0;
    o_irq_evt[IRQ_LOCK] = lock_evt_r;
    o_irq_evt[IRQ_TIME_STEP] = step_r;
  end

  // Seconds above bit 7 and the fraction do not affect the position
  logic unused_tod;
  assign unused_tod = ^{tod[95:56], tod[15:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (TRACK_LEN == 13)
    else $error("gfh_time_base: datapath stages do not match PPS_SYNC_LAT");
  end

  a_ns_cyc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ns_cyc_valid == track_r[3])
  else $error("gfh_time_base: ns conversion out of step with the tracker");

  a_slot_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid == track_r[8])
  else $error("gfh_time_base: slot division out of step with the tracker");

  a_ranges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      now_r < time_t'(PERIOD_CYC) && slot_r < SLOT_W'(SLOT_PER_PERIOD)
      && sym_r < SYM_W'(SYM_PER_SLOT) && cyc_r < SYM_CYC_W'(sym_len(
      sym_r
  )))
  else $error("gfh_time_base: counter out of range");

  a_cascade_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      locked_r |-> (longint'(now_r) == longint'(slot_r) * SLOT_CYC
      + longint'(sym_offset(
      sym_r
  )) + longint'(cyc_r)))
  else $error("gfh_time_base: now and slot, symbol, cycle disagree");

  a_unlocked_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !locked_r |-> (now_r == '0 && !o_tb.sym_start && !step_r))
  else $error("gfh_time_base: activity before lock");

  a_step_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r |=> !step_r)
  else $error("gfh_time_base: step longer than one cycle");

  a_lock_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked_r |=> locked_r)
  else $error("gfh_time_base: lock lost");
`endif

endmodule
