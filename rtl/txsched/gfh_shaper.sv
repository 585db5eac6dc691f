// Token bucket debited at the MAC port, with the count of granted beats still in flight.
module gfh_shaper
  import gfh_pkg::*;
#(
    localparam int unsigned FRAC_W = SHAPER_FRAC_W,
    localparam int unsigned INFLIGHT_W = FRAME_LEN_W + 1,
    localparam int unsigned AVAIL_W = 20
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONFIGURATION
    input logic [27:0] i_inc,  // bytes per cycle, 24 fraction bits
    input logic [15:0] i_bucket_bytes,

    // GRANTS AND DEPARTURES
    input logic                   i_grant,
    input logic [FRAME_LEN_W-1:0] i_grant_beats,
    input logic [            1:0] i_departed_beats,
    input logic                   i_rel_drop,
    input logic [FRAME_LEN_W-1:0] i_rel_drop_beats,

    output logic        [INFLIGHT_W-1:0] o_inflight_beats,
    output logic signed [   AVAIL_W-1:0] o_avail_bytes      // tokens less in-flight bytes
);

  localparam int unsigned TOKEN_W = 16 + FRAC_W;
  localparam int unsigned CALC_W = TOKEN_W + 2;  // signed, with room for one departure below 0
  localparam int unsigned BEAT_SHIFT = FRAC_W + 3;  // 8 bytes per beat

  typedef logic signed [CALC_W-1:0] calc_t;

  // REGISTERED INPUTS
  logic  [            1:0] departed_r;
  logic                    rel_drop_r;
  logic  [FRAME_LEN_W-1:0] rel_drop_beats_r;
  calc_t                   cap_r;
  calc_t                   step_r;  // increment less this cycle's departure
  calc_t                   capped_r;  // bucket depth less this cycle's departure
  calc_t                   cap_threshold_r;  // tokens at or above this reach the cap

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      departed_r <= '0;
      rel_drop_r <= 1'b0;
      rel_drop_beats_r <= '0;
      cap_r <= '0;
      step_r <= '0;
      capped_r <= '0;
      cap_threshold_r <= '0;
    end else begin
      departed_r <= i_departed_beats;
      rel_drop_r <= i_rel_drop;
      rel_drop_beats_r <= i_rel_drop_beats;
      cap_r <= calc_t'({i_bucket_bytes, FRAC_W'(0)});
      step_r <= calc_t'(i_inc) - (calc_t'(i_departed_beats) <<< BEAT_SHIFT);
      capped_r <= calc_t'({i_bucket_bytes, FRAC_W'(0)}) - (calc_t'(i_departed_beats) <<< BEAT_SHIFT);
      cap_threshold_r <= calc_t'({i_bucket_bytes, FRAC_W'(0)}) - calc_t'(i_inc);
    end
  end

  // TOKEN LOOP
  // tokens = min(tokens + inc, cap) - departed. The compare against the precomputed threshold
  // runs beside the add, so the loop is one add and a mux.
  calc_t tokens_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tokens_r <= '0;
    else if (tokens_r >= cap_threshold_r) tokens_r <= capped_r;
    else tokens_r <= tokens_r + step_r;
  end

  // BEATS IN FLIGHT
  // Both sums are formed ahead of the grant, which only selects between them.
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [INFLIGHT_W+1:0] inflight_less;
  logic [INFLIGHT_W+1:0] inflight_more;

  assign inflight_less = (INFLIGHT_W + 2)'(inflight_r) - (INFLIGHT_W + 2)'(departed_r) -
      (INFLIGHT_W + 2)'(rel_drop_r ? rel_drop_beats_r : '0);
  assign inflight_more = inflight_less + (INFLIGHT_W + 2)'(i_grant_beats);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inflight_r <= '0;
    else if (i_grant) inflight_r <= INFLIGHT_W'(inflight_more);
    else if (inflight_less[INFLIGHT_W+1]) inflight_r <= '0;
    else inflight_r <= INFLIGHT_W'(inflight_less);
  end

  // AVAILABLE BYTES
  logic signed [AVAIL_W-1:0] avail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) avail_r <= '0;
    else avail_r <= AVAIL_W'(tokens_r >>> FRAC_W) - AVAIL_W'({inflight_r, 3'b000});
  end

  assign o_inflight_beats = inflight_r;
  assign o_avail_bytes    = avail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The bucket depth held for two cycles
  calc_t cap_prev_r;
  logic  cap_steady_r;

  always_ff @(posedge i_clk) begin
    cap_prev_r   <= cap_r;
    cap_steady_r <= (cap_r == cap_prev_r);
  end

  // Cycles since the bucket depth last changed, saturating. Decisions made on the tokens of the old
  // depth reach the in-flight count within 4 cycles.
  localparam int unsigned CAP_SETTLE = 5;

  logic [2:0] cap_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (cap_r != cap_prev_r)) cap_age_r <= '0;
    else if (cap_age_r != 3'(CAP_SETTLE)) cap_age_r <= cap_age_r + 3'd1;
  end

  // Grants need tokens for every byte in flight, and departures debit both sides alike. Only a
  // bucket written below the bytes in flight leaves the tokens short, and they then never fall
  // further behind while those beats leave.
  calc_t surplus;  // tokens less the bytes in flight
  calc_t surplus_r;

  assign surplus = tokens_r - (calc_t'(inflight_r) <<< BEAT_SHIFT);

  always_ff @(posedge i_clk) surplus_r <= surplus;

  a_tokens_cover_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cap_age_r == 3'(CAP_SETTLE)) |-> (surplus >= 0) || (surplus >= surplus_r))
  else $error("gfh_shaper: tokens fell further below the bytes in flight");

  a_tokens_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_steady_r && (cap_r == cap_prev_r) |-> tokens_r <= cap_r)
  else $error("gfh_shaper: tokens above the bucket depth");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> inflight_more[INFLIGHT_W+1:INFLIGHT_W] == '0)
  else $error("gfh_shaper: in-flight count overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inflight_less[INFLIGHT_W+1])
  else $error("gfh_shaper: more beats departed than were in flight");
`endif

endmodule
