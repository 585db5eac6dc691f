// MAC-domain receive side, passes whole frames into the crossing FIFO and drops cut ones.
module gfh_ing_mac_side
  import gfh_pkg::*;
  import gfh_ing_pkg::*;
(
    input logic i_mac_clk,
    input logic i_mac_rst_n,

    // MAC RX
    input logic                  i_rx_tvalid,
    input logic [     MAC_W-1:0] i_rx_tdata,
    input logic [MAC_KEEP_W-1:0] i_rx_tkeep,
    input logic                  i_rx_tlast,
    input logic                  i_rx_tuser,

    // CROSSING FIFO WRITE SIDE
    output logic      o_push,
    output ing_beat_t o_beat,
    input  logic      i_ready,
    input  logic      i_core_rst  // core side in reset, synchronized
);

  // INPUT REGISTERS
  logic      rx_valid_r;
  ing_beat_t rx_beat_r;

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) rx_valid_r <= 1'b0;
    else rx_valid_r <= i_rx_tvalid;
  end

  always_ff @(posedge i_mac_clk) begin
    rx_beat_r.data <= i_rx_tdata;
    rx_beat_r.keep <= i_rx_tkeep;
    rx_beat_r.last <= i_rx_tlast;
    rx_beat_r.err  <= i_rx_tuser;
  end

  // FRAME TRACKING
  // A frame is passed only if its first beat finds the FIFO open. The FIFO refuses beats only
  // while one side is in reset or its reset handshake, and then it loses what it holds, so the
  // rest of a frame that meets a refusal is dropped up to its tlast.
  logic in_frame_r;
  logic drop_r;
  logic drop_beat;

  assign drop_beat = !i_ready || (in_frame_r && drop_r);

  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) begin
      in_frame_r <= 1'b0;
      drop_r     <= 1'b0;
    end else if (rx_valid_r) begin
      in_frame_r <= !rx_beat_r.last;
      drop_r     <= drop_beat && !rx_beat_r.last;
    end
  end

  assign o_push = rx_valid_r && !drop_beat;
  assign o_beat = rx_beat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The core side drains faster than the line, so only a reset can close the FIFO.
  a_refused_only_in_reset :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n)
    rx_valid_r && in_frame_r && !drop_r && !i_ready |-> i_core_rst)
  else $error("gfh_ing_mac_side: crossing FIFO refused a beat outside a reset");

  a_push_ready :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) o_push |-> i_ready);
`endif

endmodule
