// Uplink combiner, eight antennas of a subcarrier over two beats onto four layers.
module gfh_ul_combiner
  import gfh_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_valid,
    input  logic                                         i_first,  // antennas 0-3
    input  logic [RE_PER_BEAT-1:0][  RE_W-1:0]           i_x,
    input  logic [RE_PER_BEAT-1:0][NLAYER-1:0][RE_W-1:0] i_w,
    input  logic [ RADIO_USER_W:0]                       i_user,
    output logic                                         o_valid,
    output logic [     NLAYER-1:0][  RE_W-1:0]           o_y,
    output logic [ RADIO_USER_W:0]                       o_user
);

  localparam int unsigned USER_W = RADIO_USER_W + 1;
  localparam int unsigned CHAIN_LAT = RE_PER_BEAT - 1 + CMAC_LAT;  // skew, cell

  logic [ COMB_LAT-1:0] valid_r;
  logic [CHAIN_LAT-1:0] first_r;
  logic [   USER_W-1:0] user_r      [COMB_LAT];
  logic                 chain_valid;
  logic                 chain_first;

  // LAYER CHAINS
  // Every chain registers its operands and the first-beat flag on entry and its output at the end,
  // so no flop of the unit sits between a port and a chain.
  for (genvar l = 0; l < NLAYER; l++) begin : g_layer
    logic [RE_PER_BEAT-1:0][RE_W-1:0] w_layer;

    for (genvar k = 0; k < RE_PER_BEAT; k++) begin : g_weight
      assign w_layer[k] = i_w[k][l];
    end

    gfh_comb_chain u_chain (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_first(i_first),
        .i_x    (i_x),
        .i_w    (w_layer),
        .o_y    (o_y[l])
    );
  end

  // VALID AND SIDEBAND
  assign chain_valid = valid_r[CHAIN_LAT-1];
  assign chain_first = first_r[CHAIN_LAT-1];

  // valid_r carries second beats only past the pair sum, first beats stop at the chain end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      first_r <= '0;
    end else begin
      for (int d = 0; d < COMB_LAT; d++) begin
        if (d == 0) valid_r[d] <= i_valid;
        else if (d == CHAIN_LAT) valid_r[d] <= chain_valid && !chain_first;
        else valid_r[d] <= valid_r[d-1];
      end
      first_r <= {first_r[CHAIN_LAT-2:0], i_valid && i_first};
    end
  end

  always_ff @(posedge i_clk) begin
    user_r[0] <= i_user;
    for (int d = 1; d < COMB_LAT; d++) user_r[d] <= user_r[d-1];
  end

  assign o_valid = valid_r[COMB_LAT-1];
  assign o_user  = user_r[COMB_LAT-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic half_seen_r;  // first beat taken, second due

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) half_seen_r <= 1'b0;
    else if (i_valid) half_seen_r <= i_first;
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("gfh_ul_combiner: i_valid unknown");

  a_first_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first |-> !half_seen_r)
  else $error("gfh_ul_combiner: first beat without its second beat");

  a_second_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_first |-> half_seen_r)
  else $error("gfh_ul_combiner: second beat without a first beat");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_first |-> ##COMB_LAT o_valid)
  else $error("gfh_ul_combiner: subcarrier lost");
`endif

endmodule
