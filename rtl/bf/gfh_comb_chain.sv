// Uplink combiner chain, the four antenna lanes of a beat and the beat pair of one layer.
module gfh_comb_chain
  import gfh_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic                             i_first,  // antennas 0-3
    input  logic [RE_PER_BEAT-1:0][RE_W-1:0] i_x,      // samples of the four antenna lanes
    input  logic [RE_PER_BEAT-1:0][RE_W-1:0] i_w,      // weights of the four lanes for this layer
    output logic [       RE_W-1:0]           o_y
);

  localparam int unsigned CHAIN_LAT = RE_PER_BEAT - 1 + CMAC_LAT;  // skew, cell
  localparam int unsigned BIAS_LAT = CMAC_LAT - 1;  // where cell 0 adds its partial sum

  logic        [RE_PER_BEAT-1:0][RE_W-1:0] x_skew;
  logic        [RE_PER_BEAT-1:0][RE_W-1:0] w_skew;
  logic signed [      ACC_W-1:0]           chain_re   [RE_PER_BEAT];
  logic signed [      ACC_W-1:0]           chain_im   [RE_PER_BEAT];
  logic signed [      ACC_W-1:0]           bias;
  logic        [  CHAIN_LAT-1:0]           first_r;
  logic signed [      ACC_W-1:0]           first_re_r;
  logic signed [      ACC_W-1:0]           first_im_r;
  logic signed [      ACC_W-1:0]           pair_re_r;
  logic signed [      ACC_W-1:0]           pair_im_r;
  logic        [       RE_W-1:0]           y_r;

  // INPUT SKEW
  // Lane k enters its cell k cycles late so that it meets the partial sum of lane k - 1. The cell
  // of lane 0 registers its operands itself, so every input is registered in the first stage.
  for (genvar k = 0; k < RE_PER_BEAT; k++) begin : g_skew
    if (k == 0) begin : g_direct
      assign x_skew[k] = i_x[k];
      assign w_skew[k] = i_w[k];
    end else begin : g_delay
      logic [RE_W-1:0] x_line_r[k];
      logic [RE_W-1:0] w_line_r[k];

      always_ff @(posedge i_clk) begin
        x_line_r[0] <= i_x[k];
        w_line_r[0] <= i_w[k];
        for (int d = 1; d < k; d++) begin
          x_line_r[d] <= x_line_r[d-1];
          w_line_r[d] <= w_line_r[d-1];
        end
      end

      assign x_skew[k] = x_line_r[k-1];
      assign w_skew[k] = w_line_r[k-1];
    end
  end

  // FIRST BEAT FLAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) first_r <= '0;
    else first_r <= {first_r[CHAIN_LAT-2:0], i_valid && i_first};
  end

  // SYSTOLIC CHAIN
  // Only the first beat of a subcarrier carries the rounding bias, the second adds to it later.
  assign bias = first_r[BIAS_LAT-1] ? ROUND_BIAS : '0;

  for (genvar k = 0; k < RE_PER_BEAT; k++) begin : g_stage
    logic signed [ACC_W-1:0] c_re;
    logic signed [ACC_W-1:0] c_im;

    if (k == 0) begin : g_bias
      assign c_re = bias;
      assign c_im = bias;
    end else begin : g_chain
      assign c_re = chain_re[k-1];
      assign c_im = chain_im[k-1];
    end

    gfh_cmac u_cmac (
        .i_clk (i_clk),
        .i_a   (x_skew[k]),
        .i_w   (w_skew[k]),
        .i_c_re(c_re),
        .i_c_im(c_im),
        .o_c_re(chain_re[k]),
        .o_c_im(chain_im[k])
    );
  end

  // BEAT PAIR SUM
  always_ff @(posedge i_clk) begin
    if (first_r[CHAIN_LAT-1]) begin
      first_re_r <= chain_re[RE_PER_BEAT-1];
      first_im_r <= chain_im[RE_PER_BEAT-1];
    end
    pair_re_r <= first_re_r + chain_re[RE_PER_BEAT-1];
    pair_im_r <= first_im_r + chain_im[RE_PER_BEAT-1];
  end

  // ROUND AND SATURATE
  always_ff @(posedge i_clk) begin
    y_r <= {round_sample(pair_im_r), round_sample(pair_re_r)};
  end

  assign o_y = y_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (COMB_LAT != CHAIN_LAT + 2) begin : g_latency_check
    $error("gfh_comb_chain: COMB_LAT %0d does not match the chain", COMB_LAT);
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("gfh_comb_chain: i_valid unknown");

  a_first_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_first))
  else $error("gfh_comb_chain: i_first unknown on a valid beat");
`endif

endmodule
