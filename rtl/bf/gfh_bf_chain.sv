// Downlink beamformer chain, the four layers of one antenna lane.
module gfh_bf_chain
  import gfh_pkg::*;
(
    input  logic                        i_clk,
    input  logic [NLAYER-1:0][RE_W-1:0] i_x,    // samples of the four layers
    input  logic [NLAYER-1:0][RE_W-1:0] i_w,    // weights of the four layers for this lane
    output logic [  RE_W-1:0]           o_y
);

  logic        [NLAYER-1:0][RE_W-1:0] x_skew;
  logic        [NLAYER-1:0][RE_W-1:0] w_skew;
  logic signed [ ACC_W-1:0]           chain_re[NLAYER];
  logic signed [ ACC_W-1:0]           chain_im[NLAYER];
  logic        [  RE_W-1:0]           y_r;

  // INPUT SKEW
  // Layer l enters its cell l cycles late so that it meets the partial sum of layer l - 1. The
  // cell of layer 0 registers its operands itself, so every input is registered in the first stage.
  for (genvar l = 0; l < NLAYER; l++) begin : g_skew
    if (l == 0) begin : g_direct
      assign x_skew[l] = i_x[l];
      assign w_skew[l] = i_w[l];
    end else begin : g_delay
      logic [RE_W-1:0] x_line_r[l];
      logic [RE_W-1:0] w_line_r[l];

      always_ff @(posedge i_clk) begin
        x_line_r[0] <= i_x[l];
        w_line_r[0] <= i_w[l];
        for (int d = 1; d < l; d++) begin
          x_line_r[d] <= x_line_r[d-1];
          w_line_r[d] <= w_line_r[d-1];
        end
      end

      assign x_skew[l] = x_line_r[l-1];
      assign w_skew[l] = w_line_r[l-1];
    end
  end

  // SYSTOLIC CHAIN
  for (genvar l = 0; l < NLAYER; l++) begin : g_stage
    logic signed [ACC_W-1:0] c_re;
    logic signed [ACC_W-1:0] c_im;

    if (l == 0) begin : g_bias
      assign c_re = ROUND_BIAS;
      assign c_im = ROUND_BIAS;
    end else begin : g_chain
      assign c_re = chain_re[l-1];
      assign c_im = chain_im[l-1];
    end

    gfh_cmac u_cmac (
        .i_clk (i_clk),
        .i_a   (x_skew[l]),
        .i_w   (w_skew[l]),
        .i_c_re(c_re),
        .i_c_im(c_im),
        .o_c_re(chain_re[l]),
        .o_c_im(chain_im[l])
    );
  end

  // ROUND AND SATURATE
  always_ff @(posedge i_clk) begin
    y_r <= {round_sample(chain_im[NLAYER-1]), round_sample(chain_re[NLAYER-1])};
  end

  assign o_y = y_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (BF_LAT != NLAYER - 1 + CMAC_LAT + 1) begin : g_latency_check
    $error("gfh_bf_chain: BF_LAT %0d does not match the chain", BF_LAT);
  end
`endif

endmodule
