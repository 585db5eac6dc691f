// Pulse synchronizer wrapper, toggle in the source domain and edge detect in the destination.
module gfh_pulse_sync (
    input  logic i_src_clk,
    input  logic i_src_rst_n,
    input  logic i_src_pulse,
    input  logic i_dst_clk,
    input  logic i_dst_rst_n,
    output logic o_dst_pulse
);

  logic toggle_r;
  logic toggle_sync;
  logic toggle_seen_r;

  // SOURCE
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) toggle_r <= 1'b0;
    else if (i_src_pulse) toggle_r <= ~toggle_r;
  end

  // DESTINATION
  gfh_sync2 u_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (toggle_r),
      .o_q    (toggle_sync)
  );

  // A reset of either side alone can emit one spurious pulse, which callers tolerate.
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) toggle_seen_r <= 1'b0;
    else toggle_seen_r <= toggle_sync;
  end

  assign o_dst_pulse = toggle_sync ^ toggle_seen_r;

endmodule
