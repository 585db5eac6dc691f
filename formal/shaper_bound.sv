// Burst bound of the departures that the shaper of the transmit scheduler lets through.
module gfh_shaper_bound_check
  import gfh_pkg::*;
#(
    localparam int unsigned FRAC_W = SHAPER_FRAC_W,
    localparam int unsigned CALC_W = 16 + FRAC_W + 2,
    localparam int unsigned BEAT_SHIFT = FRAC_W + 3,
    localparam int unsigned ENV_W = FRAME_LEN_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // SETTINGS AND TRAFFIC
    input cfg_t                   i_cfg,
    input logic                   grant,
    input logic [FRAME_LEN_W-1:0] c6_beats_r,
    input logic [            1:0] i_departed_beats,
    input logic                   i_rel_drop,
    input logic [FRAME_LEN_W-1:0] i_rel_drop_beats,

    // DECISION
    input logic       c6_room_r,
    input logic [2:0] holdoff_r,

    // SHAPER
    input logic signed [     CALC_W-1:0] tokens_r,
    input logic        [  FRAME_LEN_W:0] inflight_r,
    input logic signed [           19:0] avail_r,
    input logic        [            1:0] departed_r,
    input logic                          rel_drop_r,
    input logic        [FRAME_LEN_W-1:0] rel_drop_beats_r,
    input logic signed [     CALC_W-1:0] cap_r,
    input logic signed [     CALC_W-1:0] step_r,
    input logic signed [     CALC_W-1:0] capped_r,
    input logic signed [     CALC_W-1:0] cap_threshold_r
);

  typedef logic signed [CALC_W-1:0] calc_t;
  typedef logic signed [CALC_W+7:0] wide_t;  // in-flight beats in token units without overflow

  // SETTINGS
  // The rate and bucket depth are fixed for the run and picked by the solver.
  logic [27:0] inc_r;
  logic [15:0] bucket_r;

  always_ff @(posedge i_clk) begin
    inc_r    <= inc_r;
    bucket_r <= bucket_r;
  end

  logic init_r = 1'b1;
  logic run_r;  // out of reset for a cycle, so the registered settings are loaded

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    run_r  <= i_rst_n;
  end

  // EGRESS
  // Granted beats wait in the store and leave at any time, up to three a cycle, or are dropped at
  // release. Neither takes more beats than are in flight. A frame cut at the MAC port shows here
  // as the departure of its discarded beats.
  logic [ENV_W-1:0] env_r;  // granted beats not yet departed or dropped
  logic [ENV_W-1:0] env_taken;

  assign env_taken = ENV_W'(i_departed_beats) + (i_rel_drop ? ENV_W'(i_rel_drop_beats) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) env_r <= '0;
    else env_r <= env_r - env_taken + (grant ? ENV_W'(c6_beats_r) : '0);
  end

  always_comb begin
    if (init_r) assume (!i_rst_n);
`ifndef GFH_FREE_SETTINGS
    assume (i_cfg.shaper_inc == inc_r);
    assume (i_cfg.bucket_bytes == bucket_r);
`else
    // Settings that the register checks can accept, and frames of at most 9,022 bytes. A
    // bucket of 60 bytes passes them while no carrier is enabled.
    assume ((i_cfg.shaper_inc >= 28'd3413) && (i_cfg.shaper_inc <= 28'd85333333));
    assume (i_cfg.bucket_bytes >= 16'd60);
    assume (c6_beats_r <= FRAME_LEN_W'(1128));
`endif
    if (!i_rst_n) begin
      assume (i_departed_beats == '0);
      assume (!i_rel_drop);
    end
    assume (env_taken <= env_r);
  end

  // GRANT RULE, ANY SETTING
  // The decision sees the tokens less the bytes in flight of two cycles before. A packet is
  // never granted when that figure was negative, whatever the setting does meanwhile.
  logic signed [19:0] avail_prev_r;

  always_ff @(posedge i_clk) avail_prev_r <= avail_r;

  always_comb begin
    if (!init_r && i_rst_n && grant) a_grant_not_in_debt : assert (avail_prev_r >= 0);
  end

`ifndef GFH_FREE_SETTINGS
  // BOUND
  // A token bucket of the configured rate and depth that starts full and pays for every
  // departed byte stays at or above zero exactly when the departures of every interval of n
  // cycles are at most rate x (n - 1) + bucket.
  calc_t cap;
  calc_t bound_r;
  logic [1:0] departed_prev_r;

  assign cap = calc_t'({bucket_r, FRAC_W'(0)});

  always_ff @(posedge i_clk) begin
    if (init_r) begin
      bound_r         <= cap;
      departed_prev_r <= '0;
    end else begin
      bound_r <= ((bound_r + calc_t'(inc_r) >= cap) ? cap : bound_r + calc_t'(inc_r)) -
          (calc_t'(departed_prev_r) <<< BEAT_SHIFT);
      departed_prev_r <= i_departed_beats;
    end
  end

  always_comb begin
    if (!init_r) a_burst_bound : assert (bound_r >= 0);
  end

  // GRANT RULE
  // A packet is granted only while the tokens less the bytes in flight cover its beats.
  wide_t margin;  // tokens less in-flight bytes

  assign margin = wide_t'(tokens_r) - (wide_t'(inflight_r) <<< BEAT_SHIFT);

  always_comb begin
    if (!init_r && grant) a_grant_covered : assert (margin >= (wide_t'(c6_beats_r) <<< BEAT_SHIFT));
  end

  // SUPPORTING INVARIANTS
  // The shaper's own bucket pays for the same departures and never holds more than the bound's.
  // The grant decision sees the margin of two cycles before, and the hold-off after a grant keeps
  // the next decision until that margin includes it.
  logic  [ENV_W-1:0] pending_beats;
  wide_t             margin_prev_r;
  logic  [      3:0] granted_r;  // grants of the last four cycles, newest in bit 0

  assign pending_beats = ENV_W'(departed_r) + (rel_drop_r ? ENV_W'(rel_drop_beats_r) : '0);

  always_ff @(posedge i_clk) begin
    margin_prev_r <= margin;
    if (!i_rst_n) granted_r <= '0;
    else granted_r <= {granted_r[2:0], grant};
  end

  always_comb begin
    if (!init_r && run_r) begin
      a_same_settings : assert (cap_r == cap);
      a_step : assert (step_r == calc_t'(inc_r) - (calc_t'(departed_r) <<< BEAT_SHIFT));
      a_capped : assert (capped_r == cap - (calc_t'(departed_r) <<< BEAT_SHIFT));
      a_threshold : assert (cap_threshold_r == cap - calc_t'(inc_r));
      a_avail : assert (wide_t'(avail_r) <<< FRAC_W <= margin_prev_r);
      a_room : assert (!c6_room_r || (wide_t'(avail_prev_r) >= wide_t'({c6_beats_r, 3'b000})));
      if (!granted_r[0]) a_cover_holds : assert (margin >= margin_prev_r);
    end
    if (!init_r) begin
      a_departed_seen : assert (departed_r == departed_prev_r);
      a_inflight : assert (ENV_W'(inflight_r) == env_r + pending_beats);
      a_below_bound : assert (tokens_r <= bound_r);
      a_below_cap : assert (tokens_r <= cap);
      a_bound_capped : assert (bound_r <= cap);
      a_covered : assert (margin >= 0);
      a_holdoff : assert ((granted_r == '0) || (holdoff_r != '0));
    end
  end
`endif

endmodule

// Transmit scheduler with its packet choice cut free
module gfh_shaper_formal
  import gfh_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input tb_state_t                    i_tb,
    input cfg_t                         i_cfg,
    input logic                         i_cap_start,
    input logic       [      CAR_W-1:0] i_cap_start_carrier,
    input sym_idx_t                     i_cap_start_sym,
    input cap_cfg_t                     i_cap_start_cfg,
    input half_prbs_t [   NCARRIER-1:0] i_progress,
    input half_syms_t [   NCARRIER-1:0] i_progress_sym,
    input logic                         i_flush,
    input ul_sect_t                     i_list_sect,
    input logic       [            6:0] i_list_count,
    input logic                         i_grant_ready,
    input logic       [            1:0] i_departed_beats,
    input logic                         i_rel_drop,
    input logic       [FRAME_LEN_W-1:0] i_rel_drop_beats,
    input logic       [  FRAME_LEN_W:0] i_store_free
);

  logic                     list_req;
  logic      [STREAM_W-1:0] list_stream;
  slot_idx_t                list_slot;
  logic      [   SYM_W-1:0] list_sym;
  logic      [         5:0] list_idx;
  logic                     grant_valid;
  ul_grant_t                grant;
  cnt_inc_t                 cnt_inc;
  logic      [   IRQ_W-1:0] irq_evt;

  gfh_tx_sched u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_tb               (i_tb),
      .i_cfg              (i_cfg),
      .i_cap_start        (i_cap_start),
      .i_cap_start_carrier(i_cap_start_carrier),
      .i_cap_start_sym    (i_cap_start_sym),
      .i_cap_start_cfg    (i_cap_start_cfg),
      .i_progress         (i_progress),
      .i_progress_sym     (i_progress_sym),
      .i_flush            (i_flush),
      .o_list_req         (list_req),
      .o_list_stream      (list_stream),
      .o_list_slot        (list_slot),
      .o_list_sym         (list_sym),
      .o_list_idx         (list_idx),
      .i_list_sect        (i_list_sect),
      .i_list_count       (i_list_count),
      .o_grant_valid      (grant_valid),
      .o_grant            (grant),
      .i_grant_ready      (i_grant_ready),
      .i_departed_beats   (i_departed_beats),
      .i_rel_drop         (i_rel_drop),
      .i_rel_drop_beats   (i_rel_drop_beats),
      .i_store_free       (i_store_free),
      .o_cnt_inc          (cnt_inc),
      .o_irq_evt          (irq_evt)
  );

endmodule

bind gfh_tx_sched gfh_shaper_bound_check u_bound_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_cfg           (i_cfg),
    .grant           (grant),
    .c6_beats_r      (c6_beats_r),
    .i_departed_beats(i_departed_beats),
    .i_rel_drop      (i_rel_drop),
    .i_rel_drop_beats(i_rel_drop_beats),
    .c6_room_r       (c6_room_r),
    .holdoff_r       (holdoff_r),
    .tokens_r        (u_shaper.tokens_r),
    .inflight_r      (u_shaper.inflight_r),
    .avail_r         (u_shaper.avail_r),
    .departed_r      (u_shaper.departed_r),
    .rel_drop_r      (u_shaper.rel_drop_r),
    .rel_drop_beats_r(u_shaper.rel_drop_beats_r),
    .cap_r           (u_shaper.cap_r),
    .step_r          (u_shaper.step_r),
    .capped_r        (u_shaper.capped_r),
    .cap_threshold_r (u_shaper.cap_threshold_r)
);
