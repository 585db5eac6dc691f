// Downlink beamformer, four layers onto the four antenna lanes of a radio beat.
module gfh_dl_beamformer
  import gfh_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_valid,
    input  logic [     NLAYER-1:0][       RE_W-1:0]           i_x,
    input  logic [     NLAYER-1:0][RE_PER_BEAT-1:0][RE_W-1:0] i_w,
    input  logic [ RADIO_USER_W:0]                            i_user,
    output logic                                              o_valid,
    output logic [RE_PER_BEAT-1:0][       RE_W-1:0]           o_y,
    output logic [ RADIO_USER_W:0]                            o_user
);

  localparam int unsigned USER_W = RADIO_USER_W + 1;

  logic [BF_LAT-1:0] valid_r;
  logic [USER_W-1:0] user_r  [BF_LAT];

  // LANE CHAINS
  // Every chain registers its operands on entry and its output at the end, so no flop of the unit
  // sits between a port and a chain.
  for (genvar k = 0; k < RE_PER_BEAT; k++) begin : g_lane
    logic [NLAYER-1:0][RE_W-1:0] w_lane;

    for (genvar l = 0; l < NLAYER; l++) begin : g_weight
      assign w_lane[l] = i_w[l][k];
    end

    gfh_bf_chain u_chain (
        .i_clk(i_clk),
        .i_x  (i_x),
        .i_w  (w_lane),
        .o_y  (o_y[k])
    );
  end

  // VALID AND SIDEBAND
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[BF_LAT-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    user_r[0] <= i_user;
    for (int d = 1; d < BF_LAT; d++) user_r[d] <= user_r[d-1];
  end

  assign o_valid = valid_r[BF_LAT-1];
  assign o_user  = user_r[BF_LAT-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("gfh_dl_beamformer: i_valid unknown");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##BF_LAT o_valid)
  else $error("gfh_dl_beamformer: beat lost");
`endif

endmodule
