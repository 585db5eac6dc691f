// Configuration check of a candidate register set, returning the lowest failing reason.
module gfh_csr_validate
  import gfh_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_start,
    input  car_cfg_t [NCARRIER-1:0]                i_car,
    input  logic     [NCARRIER-1:0][CAR_ANT_W-1:0] i_ant,
    input  logic     [        15:0]                i_mtu,
    input  logic                                   i_vlan_en,
    input  logic                                   i_ns_over,     // a window of 2^24 ns or more
    input  logic     [  CYCW_W-1:0]                i_dl_open,
    input  logic     [  CYCW_W-1:0]                i_dl_close,
    input  logic     [  CYCW_W-1:0]                i_dl_playout,
    input  logic     [  CYCW_W-1:0]                i_ul_open,
    input  logic     [  CYCW_W-1:0]                i_ul_close,
    input  logic     [  CYCW_W-1:0]                i_ul_txwin,
    input  logic     [  CYCW_W-1:0]                i_ul_guard,
    input  logic     [        15:0]                i_rate_mbps,   // saturated at 65,535
    input  logic     [        16:0]                i_bucket,      // saturated at 65,536
    output logic                                   o_done,
    output reason_e                                o_reason
);

  // LIMITS
  localparam int unsigned LOAD_MAX = 1500000;  // bytes per slot, 96% of 25 Gb/s
  localparam int unsigned DL_OPEN_MAX = 6 * SYM_CYC + DEADLINE_LEAD_CYC - 6144;  // 10 us margin
  localparam int unsigned DL_LATENCY_MIN = 4915;  // store drain 2,048, section writes 2,867
  localparam int unsigned PLAYOUT_FIXED = DEADLINE_LEAD_CYC + 64;  // deadline lead and pipeline
  localparam int unsigned UL_TXWIN_MAX = 2 * SYM_CYC - 4096;
  // The UL table holds the slot of the last ended symbol and the next, so a window of slot s must
  // open after symbol 0 of slot s - 1 has ended. That long symbol sets the limit.
  localparam int unsigned UL_OPEN_MAX = SLOT_CYC - SYM0_CYC;
  localparam int unsigned RATE_MAX = 25000;
  localparam int unsigned CPLANE_WIRE_BYTES = MIN_FRAME_BYTES + WIRE_EXTRA_BYTES;
  localparam int unsigned FRAME_WIRE_BYTES = ETH_HDR_BYTES + MSG_HDR_BYTES + WIRE_EXTRA_BYTES;
  localparam int unsigned BUCKET_MIN = MIN_FRAME_BYTES;

  // Ten steps cover ceil(273 / 30) packets and the six bits of the PRB size
  localparam int unsigned LOOP_STEPS = 10;

  // WIDTHS
  localparam int unsigned PB_W = 6;  // PRB bytes
  localparam int unsigned BYTES_W = 15;  // bytes of one symbol-layer or one frame
  localparam int unsigned PKT_W = 10;
  localparam int unsigned FRAME_WIRE_W = 6;  // per-frame bytes besides PRBs
  localparam int unsigned SCALED_W = 20;  // one carrier over a slot, per layer
  localparam int unsigned LOAD_W = 22;
  localparam int unsigned RATE_W = 23;

  typedef enum logic [3:0] {
    V_IDLE,
    V_PREP,
    V_LOOP,
    V_SUM,
    V_SCALE,
    V_OFFSET,
    V_LAYER,
    V_TOTAL,
    V_CHECK,
    V_PICK
  } vstate_e;

  vstate_e state_r;
  logic [3:0] step_r;
  logic range_fail;
  logic ant_fail;
  logic range_fail_r;
  logic ant_fail_r;
  logic jumbo;

  // SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= V_IDLE;
      step_r  <= '0;
    end else begin
      unique case (state_r)
        V_IDLE:   if (i_start) state_r <= V_PREP;
        V_PREP: begin
          step_r  <= '0;
          state_r <= (range_fail || ant_fail) ? V_PICK : V_LOOP;
        end
        V_LOOP: begin
          step_r <= step_r + 1'b1;
          if (step_r == 4'(LOOP_STEPS - 1)) state_r <= V_SUM;
        end
        V_SUM:    state_r <= V_SCALE;
        V_SCALE:  state_r <= V_OFFSET;
        V_OFFSET: state_r <= V_LAYER;
        V_LAYER:  state_r <= V_TOTAL;
        V_TOTAL:  state_r <= V_CHECK;
        V_CHECK:  state_r <= V_PICK;
        V_PICK:   state_r <= V_IDLE;
        default:  state_r <= V_IDLE;
      endcase
    end
  end

  // RANGE AND ANTENNAS
  assign jumbo = i_mtu == 16'(MTU_JUMBO);

  always_comb begin
    range_fail = i_ns_over || (i_mtu != 16'(MTU_STD) && !jumbo) || (i_rate_mbps == '0) ||
        (i_bucket == '0) || i_bucket[16];
    ant_fail = 1'b0;
    for (int c = 0; c < NCARRIER; c++) begin
      if (i_car[c].prb > NPRB_W'(NPRB_MAX)) range_fail = 1'b1;
      if (i_car[c].layers == '0 || i_car[c].layers > 3'(NLAYER)) range_fail = 1'b1;
      if (i_car[c].width < WIDTH_W'(WIDTH_MIN) || i_car[c].width > WIDTH_W'(WIDTH_MAX)) begin
        range_fail = 1'b1;
      end
      if (i_ant[c] != CAR_ANT_W'(NANT)) ant_fail = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == V_PREP) begin
      range_fail_r <= range_fail;
      ant_fail_r   <= ant_fail;
    end
  end

  // PER-CARRIER BYTES
  // The loop counts packets by adding k until it reaches prb, and forms prb * prb_bytes and
  // k * prb_bytes by shift and add over the six bits of prb_bytes.
  logic [FRAME_WIRE_W-1:0] frame_wire_r;
  logic [NCARRIER-1:0][PB_W-1:0] pb_shift_r;
  logic [NCARRIER-1:0][BYTES_W-1:0] prb_shift_r;
  logic [NCARRIER-1:0][BYTES_W-1:0] k_shift_r;
  logic [NCARRIER-1:0][PRB_W-1:0] k_r;
  logic [NCARRIER-1:0][PKT_W-1:0] packet_prbs_r;
  logic [NCARRIER-1:0][PKT_W-1:0] overhead_r;
  logic [NCARRIER-1:0][BYTES_W-1:0] prb_bytes_r;
  logic [NCARRIER-1:0][BYTES_W-1:0] packet_bytes_r;

  always_ff @(posedge i_clk) begin
    if (state_r == V_PREP) begin
      frame_wire_r <= i_vlan_en ? FRAME_WIRE_W'(FRAME_WIRE_BYTES + VLAN_TAG_BYTES) :
            FRAME_WIRE_W'(FRAME_WIRE_BYTES);
    end

    for (int c = 0; c < NCARRIER; c++) begin
      if (state_r == V_PREP) begin
        pb_shift_r[c] <= prb_bytes(i_car[c].width);
        prb_shift_r[c] <= BYTES_W'(i_car[c].prb);
        k_shift_r[c] <= BYTES_W'(prbs_per_packet(jumbo, i_car[c].width));
        k_r[c] <= prbs_per_packet(jumbo, i_car[c].width);
        packet_prbs_r[c] <= '0;
        overhead_r[c] <= '0;
        prb_bytes_r[c] <= '0;
        packet_bytes_r[c] <= '0;
      end else if (state_r == V_LOOP) begin
        if (packet_prbs_r[c] < PKT_W'(i_car[c].prb)) begin
          packet_prbs_r[c] <= packet_prbs_r[c] + PKT_W'(k_r[c]);
          overhead_r[c] <= overhead_r[c] + PKT_W'(frame_wire_r);
        end
        if (pb_shift_r[c][0]) begin
          prb_bytes_r[c] <= prb_bytes_r[c] + prb_shift_r[c];
          packet_bytes_r[c] <= packet_bytes_r[c] + k_shift_r[c];
        end
        pb_shift_r[c]  <= pb_shift_r[c] >> 1;
        prb_shift_r[c] <= prb_shift_r[c] << 1;
        k_shift_r[c]   <= k_shift_r[c] << 1;
      end
    end
  end

  // SLOT LOAD AND DERIVED FIGURES
  logic [NCARRIER-1:0][BYTES_W-1:0] symbol_bytes_r;
  logic [NCARRIER-1:0][SCALED_W-1:0] scaled_r;
  logic [NCARRIER-1:0][SCALED_W-1:0] carrier_load_r;
  logic [NCARRIER-1:0][BYTES_W-1:0] largest_frame_r;
  logic [PRB_W:0] prb_sum_r;
  logic [PRB_W+5:0] playout_need_r;
  logic [RATE_W-1:0] rate_scaled_r;
  logic signed [CYCW_W+1:0] latency_r;
  logic [CYCW_W:0] txwin_sum_r;
  logic [BYTES_W-1:0] bucket_need_r;
  logic [LOAD_W-1:0] load_r;

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      V_SUM: begin
        for (int c = 0; c < NCARRIER; c++) begin
          symbol_bytes_r[c] <= prb_bytes_r[c] + BYTES_W'(overhead_r[c]);
          largest_frame_r[c] <= (i_car[c].prb == '0) ? '0 :
              packet_bytes_r[c] + BYTES_W'(frame_wire_r) - BYTES_W'(WIRE_EXTRA_BYTES);
        end
        prb_sum_r <= (PRB_W + 1)'(i_car[0].prb) + (PRB_W + 1)'(i_car[1].prb);
        rate_scaled_r <= (RATE_W'(i_rate_mbps) << 7) - (RATE_W'(i_rate_mbps) << 1);
        latency_r <= (CYCW_W + 2)'(i_dl_close) - (CYCW_W + 2)'(i_dl_playout);
        txwin_sum_r <= (CYCW_W + 1)'(i_ul_txwin) + (CYCW_W + 1)'(i_ul_guard);
      end
      V_SCALE: begin
        for (int c = 0; c < NCARRIER; c++) begin
          scaled_r[c] <= (SCALED_W'(symbol_bytes_r[c]) << 4) - (SCALED_W'(symbol_bytes_r[c]) << 1);
        end
        playout_need_r <= ((PRB_W + 6)'(prb_sum_r) << 4) + ((PRB_W + 6)'(prb_sum_r) << 3);
        rate_scaled_r <= rate_scaled_r - RATE_W'(i_rate_mbps);
        bucket_need_r <= (largest_frame_r[0] > largest_frame_r[1]) ? largest_frame_r[0] :
            largest_frame_r[1];
      end
      V_OFFSET: begin
        for (int c = 0; c < NCARRIER; c++) begin
          scaled_r[c] <= scaled_r[c] + SCALED_W'(CPLANE_WIRE_BYTES);
        end
        playout_need_r <= playout_need_r + (PRB_W + 6)'(PLAYOUT_FIXED);
        if (bucket_need_r < BYTES_W'(BUCKET_MIN)) bucket_need_r <= BYTES_W'(BUCKET_MIN);
      end
      V_LAYER: begin
        // The shaper spends whole beats, so the bucket must hold the largest frame rounded up
        bucket_need_r <= (bucket_need_r + BYTES_W'(7)) & ~BYTES_W'(7);
        for (int c = 0; c < NCARRIER; c++) begin
          if (i_car[c].prb == '0) carrier_load_r[c] <= '0;
          else begin
            unique case (i_car[c].layers)
              3'd1: carrier_load_r[c] <= scaled_r[c];
              3'd2: carrier_load_r[c] <= scaled_r[c] << 1;
              3'd3: carrier_load_r[c] <= scaled_r[c] + (scaled_r[c] << 1);
              default: carrier_load_r[c] <= scaled_r[c] << 2;
            endcase
          end
        end
      end
      V_TOTAL: load_r <= LOAD_W'(carrier_load_r[0]) + LOAD_W'(carrier_load_r[1]);
      default: ;
    endcase
  end

  // RULES
  logic dl_load_fail_r;
  logic dl_open_fail_r;
  logic dl_latency_fail_r;
  logic dl_playout_fail_r;
  logic ul_txwin_fail_r;
  logic bucket_fail_r;
  logic rate_low_fail_r;
  logic rate_high_fail_r;
  logic ul_open_fail_r;

  always_ff @(posedge i_clk) begin
    if (state_r == V_CHECK) begin
      dl_load_fail_r <= load_r > LOAD_W'(LOAD_MAX);
      dl_open_fail_r <= i_dl_open > CYCW_W'(DL_OPEN_MAX);
      dl_latency_fail_r <= latency_r < $signed((CYCW_W + 2)'(DL_LATENCY_MIN));
      dl_playout_fail_r <= i_dl_playout < CYCW_W'(playout_need_r);
      ul_txwin_fail_r <= txwin_sum_r > (CYCW_W + 1)'(UL_TXWIN_MAX);
      bucket_fail_r <= i_bucket < 17'(bucket_need_r);
      rate_low_fail_r <= rate_scaled_r < RATE_W'({load_r, 1'b0});
      rate_high_fail_r <= i_rate_mbps > 16'(RATE_MAX);
      ul_open_fail_r <= (i_ul_open > CYCW_W'(UL_OPEN_MAX)) || (i_ul_close > i_ul_open);
    end
  end

  // LOWEST REASON
  reason_e reason_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r   <= 1'b0;
      reason_r <= RSN_NONE;
    end else begin
      done_r <= state_r == V_PICK;
      if (state_r == V_PICK) begin
        if (range_fail_r) reason_r <= RSN_RANGE;
        else if (ant_fail_r) reason_r <= RSN_ANTENNAS;
        else if (dl_load_fail_r) reason_r <= RSN_DL_LOAD;
        else if (dl_open_fail_r) reason_r <= RSN_DL_OPEN;
        else if (dl_latency_fail_r) reason_r <= RSN_DL_LATENCY;
        else if (dl_playout_fail_r) reason_r <= RSN_DL_PLAYOUT;
        else if (ul_txwin_fail_r) reason_r <= RSN_UL_TXWIN;
        else if (bucket_fail_r) reason_r <= RSN_BUCKET;
        else if (rate_low_fail_r) reason_r <= RSN_RATE_LOW;
        else if (rate_high_fail_r) reason_r <= RSN_RATE_HIGH;
        else if (ul_open_fail_r) reason_r <= RSN_UL_OPEN;
        else reason_r <= RSN_NONE;
      end
    end
  end

  assign o_done   = done_r;
  assign o_reason = reason_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == V_IDLE)
  else $error("gfh_csr_validate: start while busy");

  a_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != V_IDLE) |-> $stable(
      {
        i_car,
        i_ant,
        i_mtu,
        i_vlan_en,
        i_ns_over,
        i_dl_open,
        i_dl_close,
        i_dl_playout,
        i_ul_open,
        i_ul_close,
        i_ul_txwin,
        i_ul_guard,
        i_rate_mbps,
        i_bucket
      }
  ))
  else $error("gfh_csr_validate: candidate changed during the check");

  a_packets_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == V_SUM) |-> (packet_prbs_r[0] >= PKT_W'(i_car[0].prb)
      && packet_prbs_r[1] >= PKT_W'(i_car[1].prb) && pb_shift_r == '0))
  else $error("gfh_csr_validate: loop too short");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("gfh_csr_validate: done longer than one cycle");
`endif

endmodule
