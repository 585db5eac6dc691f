// Two-flop synchronizer wrapper for a level signal.
module gfh_sync2 #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  logic meta_r;
  logic sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= i_d;
      sync_r <= meta_r;
    end
  end

  assign o_q = sync_r;

endmodule
